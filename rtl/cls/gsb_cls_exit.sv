// ============================================================================
// gsb_cls_exit.sv : descriptor queues, verdict lane and flush hold
// ============================================================================

module gsb_cls_exit
  import gsb_pkg::*;
  import gsb_cls_pkg::*;
#(
    parameter  int unsigned NP         = 8,
    parameter  int unsigned DESC_DEPTH = 16,
    localparam int unsigned DESC_CW    = $clog2(DESC_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    // Windows taken and descriptors leaving the pipeline
    input logic                   take_window,
    input logic      [PORT_W-1:0] take_port,
    input logic      [ TAG_W-1:0] take_tag,
    input logic      [ GEN_W-1:0] take_gen,
    input logic                   exit_valid,
    input gsb_desc_t              exit_desc,

    // Port verdicts
    input  logic                  vrd_valid    [NP],
    input  gsb_verdict_t          vrd          [NP],
    output logic                  vrd_ready    [NP],
    input  logic         [NP-1:0] port_in_reset,

    // Tick and order frames
    output logic         cdesc_valid,
    output gsb_desc_t    cdesc,
    input  logic         cdesc_ready,
    output logic         cvrd_valid,
    output gsb_verdict_t cvrd,
    input  logic         cvrd_ready,

    // Probe frames
    output logic         pdesc_valid,
    output gsb_desc_t    pdesc,
    input  logic         pdesc_ready,
    output logic         pvrd_valid,
    output gsb_verdict_t pvrd,
    input  logic         pvrd_ready,

    // Queue levels, held ports and busy slots
    output logic [  DESC_CW-1:0] c_count,
    output logic [  DESC_CW-1:0] p_count,
    output logic [       NP-1:0] flush_block,
    output logic [NUM_SLOTS-1:0] busy_slot
);

  localparam int unsigned HELD_W = 6;  // pipeline plus both descriptor queues
  localparam int unsigned FLUSH_CNT_W = 3;  // flush tokens inside the verdict lane

  // --------------------------------------------------------------------------
  // Descriptor queues
  // --------------------------------------------------------------------------
  logic push_c;
  logic push_p;
  logic c_full;
  logic p_full;
  logic exit_ignore;

  assign push_c      = exit_valid && (exit_desc.role == ROLE_TICK || exit_desc.role == ROLE_ORDER);
  assign push_p      = exit_valid && (exit_desc.role == ROLE_PROBE);
  assign exit_ignore = exit_valid && (exit_desc.role == ROLE_IGNORE);

  gsb_cls_desc_queue #(
      .T    (gsb_desc_t),
      .DEPTH(DESC_DEPTH)
  ) u_cdesc (
      .clk  (clk),
      .rst_n(rst_n),
      .push (push_c),
      .wdata(exit_desc),
      .full (c_full),
      .pop  (cdesc_ready),
      .valid(cdesc_valid),
      .rdata(cdesc),
      .count(c_count)
  );

  gsb_cls_desc_queue #(
      .T    (gsb_desc_t),
      .DEPTH(DESC_DEPTH)
  ) u_pdesc (
      .clk  (clk),
      .rst_n(rst_n),
      .push (push_p),
      .wdata(exit_desc),
      .full (p_full),
      .pop  (pdesc_ready),
      .valid(pdesc_valid),
      .rdata(pdesc),
      .count(p_count)
  );

  // --------------------------------------------------------------------------
  // In-flight counts by port and by generation slot
  // --------------------------------------------------------------------------
  logic              c_taken;
  logic              p_taken;
  logic [HELD_W-1:0] port_held_q[       NP];
  logic [HELD_W-1:0] slot_held_q[NUM_SLOTS];
  logic [    NP-1:0] port_idle;

  assign c_taken = cdesc_valid && cdesc_ready;
  assign p_taken = pdesc_valid && pdesc_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < NP; p++) port_held_q[p] <= '0;
      for (int s = 0; s < NUM_SLOTS; s++) slot_held_q[s] <= '0;
    end else begin
      for (int p = 0; p < NP; p++) begin
        port_held_q[p] <= port_held_q[p]
            + HELD_W'(take_window && int'(take_port) == p)
            - HELD_W'(exit_ignore && int'(exit_desc.port) == p)
            - HELD_W'(c_taken && int'(cdesc.port) == p)
            - HELD_W'(p_taken && int'(pdesc.port) == p);
      end
      for (int s = 0; s < NUM_SLOTS; s++) begin
        slot_held_q[s] <= slot_held_q[s] + HELD_W'(take_window && int'(gen_slot(take_gen)) == s) -
            HELD_W'(exit_ignore && int'(gen_slot(exit_desc.gen)) == s) -
            HELD_W'(c_taken && int'(gen_slot(cdesc.gen)) == s) -
            HELD_W'(p_taken && int'(gen_slot(pdesc.gen)) == s);
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NP; p++) port_idle[p] = (port_held_q[p] == '0);
    for (int s = 0; s < NUM_SLOTS; s++) busy_slot[s] = (slot_held_q[s] != '0);
  end

  // --------------------------------------------------------------------------
  // Verdict lane
  // --------------------------------------------------------------------------
  gsb_cls_verdict #(
      .NP(NP)
  ) u_verdict (
      .clk          (clk),
      .rst_n        (rst_n),
      .vrd_valid    (vrd_valid),
      .vrd          (vrd),
      .vrd_ready    (vrd_ready),
      .port_in_reset(port_in_reset),
      .accept_valid (take_window),
      .accept_port  (take_port),
      .accept_tag   (take_tag),
      .exit_valid   (exit_valid),
      .exit_port    (exit_desc.port),
      .exit_tag     (exit_desc.tag),
      .exit_role    (exit_desc.role),
      .cdesc_done   (c_taken),
      .cdesc_port   (cdesc.port),
      .cdesc_tag    (cdesc.tag),
      .pdesc_done   (p_taken),
      .pdesc_port   (pdesc.port),
      .pdesc_tag    (pdesc.tag),
      .port_idle    (port_idle),
      .cvrd_valid   (cvrd_valid),
      .cvrd         (cvrd),
      .cvrd_ready   (cvrd_ready),
      .pvrd_valid   (pvrd_valid),
      .pvrd         (pvrd),
      .pvrd_ready   (pvrd_ready)
  );

  // --------------------------------------------------------------------------
  // Flush hold
  // --------------------------------------------------------------------------
  // A port that went into reset owes a flush token. Its later windows wait
  // until a token taken after the reset, and every token before it, has left
  // on both verdict outputs, because a consumer retracts every frame of the
  // port it holds when a token arrives. A second reset can drop a token that
  // the port had not yet delivered, so tokens are not counted against resets.
  logic [         NP-1:0] in_reset_q;
  logic [         NP-1:0] flush_block_q;
  logic [         NP-1:0] flush_new_q;
  logic [FLUSH_CNT_W-1:0] flush_inside_c_q[NP];
  logic [FLUSH_CNT_W-1:0] flush_inside_p_q[NP];
  logic [         NP-1:0] flush_in;
  logic [         NP-1:0] flush_left_c;
  logic [         NP-1:0] flush_left_p;

  always_comb begin
    for (int p = 0; p < NP; p++) begin
      flush_in[p] = vrd_valid[p] && vrd_ready[p] && vrd[p].kind == VERDICT_FLUSH;
      flush_left_c[p] = cvrd_valid && cvrd_ready && cvrd.kind == VERDICT_FLUSH &&
          int'(cvrd.port) == p;
      flush_left_p[p] = pvrd_valid && pvrd_ready && pvrd.kind == VERDICT_FLUSH &&
          int'(pvrd.port) == p;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_reset_q    <= '1;
      flush_block_q <= '0;
      flush_new_q   <= '0;
      for (int p = 0; p < NP; p++) begin
        flush_inside_c_q[p] <= '0;
        flush_inside_p_q[p] <= '0;
      end
    end else begin
      in_reset_q <= port_in_reset;
      for (int p = 0; p < NP; p++) begin
        flush_inside_c_q[p] <= flush_inside_c_q[p] + FLUSH_CNT_W'(flush_in[p]) -
            FLUSH_CNT_W'(flush_left_c[p]);
        flush_inside_p_q[p] <= flush_inside_p_q[p] + FLUSH_CNT_W'(flush_in[p]) -
            FLUSH_CNT_W'(flush_left_p[p]);
        if (port_in_reset[p] && !in_reset_q[p]) begin
          flush_block_q[p] <= 1'b1;
          flush_new_q[p]   <= 1'b0;
        end else if (flush_block_q[p]) begin
          if (flush_in[p]) begin
            flush_new_q[p] <= 1'b1;
          end else if (flush_new_q[p] && flush_inside_c_q[p] == '0 &&
                       flush_inside_p_q[p] == '0) begin
            flush_block_q[p] <= 1'b0;
          end
        end
      end
    end
  end

  assign flush_block = flush_block_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_cdesc_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push_c |-> !c_full);

  a_pdesc_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push_p |-> !p_full);

  a_cdesc_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      cdesc_valid && !cdesc_ready |=> cdesc_valid && $stable(
      cdesc
  ));

  a_pdesc_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      pdesc_valid && !pdesc_ready |=> pdesc_valid && $stable(
      pdesc
  ));

  a_held_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      take_window |-> port_held_q[take_port] != '1 && slot_held_q[gen_slot(
      take_gen
  )] != '1);

  // Probe frames of each port out of the pipeline, and taken by the checker,
  // up to their verdict. A port has at most one frame in flight per tag.
  localparam int unsigned PROBE_OPEN_W = TAG_W + 1;

  logic [PROBE_OPEN_W-1:0] probe_open_q [NP];
  logic [PROBE_OPEN_W-1:0] probe_taken_q[NP];
  logic                    pvrd_end;
  logic                    pvrd_flush;

  assign pvrd_end   = pvrd_valid && pvrd_ready && pvrd.kind == VERDICT_END;
  assign pvrd_flush = pvrd_valid && pvrd_ready && pvrd.kind == VERDICT_FLUSH;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < NP; p++) begin
        probe_open_q[p]  <= '0;
        probe_taken_q[p] <= '0;
      end
    end else begin
      for (int p = 0; p < NP; p++) begin
        // A flush token retracts every frame of its port that the checker holds
        probe_open_q[p] <= ((pvrd_flush && int'(pvrd.port) == p) ? '0 : probe_open_q[p]) +
            PROBE_OPEN_W'(push_p && int'(exit_desc.port) == p) -
            PROBE_OPEN_W'(pvrd_end && int'(pvrd.port) == p);
        probe_taken_q[p] <= ((pvrd_flush && int'(pvrd.port) == p) ? '0 : probe_taken_q[p]) +
            PROBE_OPEN_W'(p_taken && int'(pdesc.port) == p) -
            PROBE_OPEN_W'(pvrd_end && int'(pvrd.port) == p);
      end
    end
  end

  for (genvar p = 0; p < NP; p++) begin : g_probe_open
    a_probe_verdict_after_descriptor :
    assert property (@(posedge clk) disable iff (!rst_n)
        pvrd_end && int'(pvrd.port) == p |-> probe_taken_q[p] != '0);

    a_probe_flush_port_idle :
    assert property (@(posedge clk) disable iff (!rst_n)
        pvrd_flush && int'(pvrd.port) == p |-> probe_open_q[p] == probe_taken_q[p]);
  end
`endif

endmodule
