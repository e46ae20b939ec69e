// ============================================================================
// gsb_cls_verdict.sv : verdict lane, merge and routing by role
// ============================================================================

module gsb_cls_verdict
  import gsb_pkg::*;
  import gsb_cls_pkg::*;
#(
    parameter int unsigned NP = 8
) (
    input logic clk,
    input logic rst_n,

    // Port verdicts
    input  logic                  vrd_valid    [NP],
    input  gsb_verdict_t          vrd          [NP],
    output logic                  vrd_ready    [NP],
    input  logic         [NP-1:0] port_in_reset,

    // Frame events
    input logic                   accept_valid,
    input logic      [PORT_W-1:0] accept_port,
    input logic      [ TAG_W-1:0] accept_tag,
    input logic                   exit_valid,
    input logic      [PORT_W-1:0] exit_port,
    input logic      [ TAG_W-1:0] exit_tag,
    input gsb_role_e              exit_role,
    input logic                   cdesc_done,
    input logic      [PORT_W-1:0] cdesc_port,
    input logic      [ TAG_W-1:0] cdesc_tag,
    input logic                   pdesc_done,
    input logic      [PORT_W-1:0] pdesc_port,
    input logic      [ TAG_W-1:0] pdesc_tag,
    input logic      [    NP-1:0] port_idle,

    // Consumers
    output logic         cvrd_valid,
    output gsb_verdict_t cvrd,
    input  logic         cvrd_ready,
    output logic         pvrd_valid,
    output gsb_verdict_t pvrd,
    input  logic         pvrd_ready
);

  localparam int unsigned NUM_TAGS = 1 << TAG_W;
  localparam int unsigned IN_DEPTH = 2;
  localparam int unsigned OUT_DEPTH = 2;
  localparam int unsigned IW = (NP > 1) ? $clog2(NP) : 1;

  // --------------------------------------------------------------------------
  // Frame state by port and tag
  // --------------------------------------------------------------------------
  // done is set once the frame's descriptor has been taken by its consumer,
  // or at the end of the pipeline for an ignored frame.
  gsb_role_e role_q[NP][NUM_TAGS];
  logic      done_q[NP][NUM_TAGS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < NP; p++) begin
        for (int t = 0; t < NUM_TAGS; t++) begin
          role_q[p][t] <= ROLE_IGNORE;
          done_q[p][t] <= 1'b0;
        end
      end
    end else begin
      for (int p = 0; p < NP; p++) begin
        for (int t = 0; t < NUM_TAGS; t++) begin
          if ((cdesc_done && int'(cdesc_port) == p && int'(cdesc_tag) == t) ||
              (pdesc_done && int'(pdesc_port) == p && int'(pdesc_tag) == t)) begin
            done_q[p][t] <= 1'b1;
          end else if (exit_valid && int'(exit_port) == p && int'(exit_tag) == t) begin
            done_q[p][t] <= (exit_role == ROLE_IGNORE);
          end else if (accept_valid && int'(accept_port) == p && int'(accept_tag) == t) begin
            done_q[p][t] <= 1'b0;
          end
          if (exit_valid && int'(exit_port) == p && int'(exit_tag) == t) begin
            role_q[p][t] <= exit_role;
          end
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Input queues and state lookup
  // --------------------------------------------------------------------------
  logic                  in_full     [NP];
  logic                  in_empty    [NP];
  gsb_verdict_t          head        [NP];
  logic         [NP-1:0] pop;
  logic         [NP-1:0] flush_held;
  logic         [NP-1:0] look_ok_q;
  logic         [NP-1:0] look_done_q;
  gsb_role_e             look_role_q [NP];

  for (genvar p = 0; p < NP; p++) begin : g_in
    logic [$clog2(IN_DEPTH+1)-1:0] unused_count;

    // A flush token that is still offered when a new reset of its port
    // begins is taken only after that reset. The port then owes no second
    // token, so the token taken is the one the flush hold waits for.
    assign flush_held[p] = port_in_reset[p] && (vrd[p].kind == VERDICT_FLUSH);

    gsb_fifo #(
        .T    (gsb_verdict_t),
        .DEPTH(IN_DEPTH)
    ) u_in (
        .clk  (clk),
        .rst_n(rst_n),
        .push (vrd_valid[p] && !flush_held[p]),
        .wdata(vrd[p]),
        .full (in_full[p]),
        .pop  (pop[p]),
        .rdata(head[p]),
        .empty(in_empty[p]),
        .count(unused_count)
    );

    assign vrd_ready[p] = !in_full[p] && !flush_held[p];

    // The lookup for a new head lands one cycle after it appears
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        look_ok_q[p]   <= 1'b0;
        look_done_q[p] <= 1'b0;
        look_role_q[p] <= ROLE_IGNORE;
      end else begin
        look_ok_q[p]   <= !in_empty[p] && !pop[p];
        look_done_q[p] <= done_q[p][head[p].tag];
        look_role_q[p] <= role_q[p][head[p].tag];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Merge
  // --------------------------------------------------------------------------
  logic          c_full;
  logic          p_full;
  logic [NP-1:0] eligible;
  logic [NP-1:0] grant;
  logic [IW-1:0] grant_index;
  logic          grant_valid;

  always_comb begin
    for (int p = 0; p < NP; p++) begin
      eligible[p] = 1'b0;
      if (!in_empty[p] && look_ok_q[p]) begin
        if (head[p].kind == VERDICT_FLUSH) begin
          eligible[p] = port_idle[p] && !c_full && !p_full;
        end else if (look_done_q[p]) begin
          unique case (look_role_q[p])
            ROLE_TICK, ROLE_ORDER: eligible[p] = !c_full;
            ROLE_PROBE:            eligible[p] = !p_full;
            default:               eligible[p] = 1'b1;
          endcase
        end
      end
    end
  end

  gsb_rr_arbiter #(
      .N(NP)
  ) u_arbiter (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (eligible),
      .accept     (grant_valid),
      .grant      (grant),
      .grant_index(grant_index),
      .grant_valid(grant_valid)
  );

  gsb_verdict_t chosen;
  gsb_role_e    chosen_role;
  logic         chosen_flush;
  logic         push_c;
  logic         push_p;

  always_comb begin
    for (int p = 0; p < NP; p++) begin
      pop[p] = grant[p];
    end
    chosen = head[grant_index];
    chosen.port = PORT_W'(grant_index);
    chosen_role = look_role_q[grant_index];
    chosen_flush = (chosen.kind == VERDICT_FLUSH);
    push_c = grant_valid && (chosen_flush || chosen_role == ROLE_TICK || chosen_role == ROLE_ORDER);
    push_p = grant_valid && (chosen_flush || chosen_role == ROLE_PROBE);
  end

  // --------------------------------------------------------------------------
  // Output queues
  // --------------------------------------------------------------------------
  logic c_empty;
  logic p_empty;
  logic [$clog2(OUT_DEPTH+1)-1:0] unused_c_count;
  logic [$clog2(OUT_DEPTH+1)-1:0] unused_p_count;

  gsb_fifo #(
      .T    (gsb_verdict_t),
      .DEPTH(OUT_DEPTH)
  ) u_cvrd (
      .clk  (clk),
      .rst_n(rst_n),
      .push (push_c),
      .wdata(chosen),
      .full (c_full),
      .pop  (cvrd_ready),
      .rdata(cvrd),
      .empty(c_empty),
      .count(unused_c_count)
  );

  gsb_fifo #(
      .T    (gsb_verdict_t),
      .DEPTH(OUT_DEPTH)
  ) u_pvrd (
      .clk  (clk),
      .rst_n(rst_n),
      .push (push_p),
      .wdata(chosen),
      .full (p_full),
      .pop  (pvrd_ready),
      .rdata(pvrd),
      .empty(p_empty),
      .count(unused_p_count)
  );

  assign cvrd_valid = !c_empty;
  assign pvrd_valid = !p_empty;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_cvrd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      cvrd_valid && !cvrd_ready |=> cvrd_valid && $stable(
      cvrd
  ));

  a_pvrd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      pvrd_valid && !pvrd_ready |=> pvrd_valid && $stable(
      pvrd
  ));

  a_no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) !(push_c && c_full) && !(push_p && p_full));

  for (genvar p = 0; p < NP; p++) begin : g_port_checks
    a_verdict_port :
    assert property (@(posedge clk) disable iff (!rst_n)
        vrd_valid[p] && vrd_ready[p] |-> int'(vrd[p].port) == p);

    logic         held_q;
    gsb_verdict_t offered_q;

    always_ff @(posedge clk) begin
      held_q    <= vrd_valid[p] && !vrd_ready[p];
      offered_q <= vrd[p];
    end

    a_vrd_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        held_q |-> vrd_valid[p] && vrd[p] == offered_q);
  end
`endif

endmodule
