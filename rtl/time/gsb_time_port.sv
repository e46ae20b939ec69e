// ============================================================================
// gsb_time_port.sv : time and control message channel to one port
// ============================================================================

module gsb_time_port
  import gsb_pkg::*;
#(
    parameter int unsigned COMMIT_DEPTH = 4,
    parameter int unsigned QUIET_CYCLES = 16
) (
    input logic clk,
    input logic rst_n,

    // Core state
    input gsb_time_t                   now_u,
    input logic      [    EPOCH_W-1:0] now_epoch,
    input logic      [INCR_FRAC_W+1:0] incr,
    input logic      [      GEN_W-1:0] generation,
    input logic                        barrier_pending,
    input logic                        commit_busy,
    input logic                        port_in_reset,
    input logic                        sample_tick,

    // Commit announcement with T_c
    input logic                  commit_valid,
    input logic      [GEN_W-1:0] commit_gen,
    input gsb_time_t             commit_time,

    // Armed step and rate change
    input logic                        step_armed,
    input logic                        step_announce,
    input logic      [    EPOCH_W-1:0] step_epoch,
    input gsb_time_t                   step_time,
    input logic                        rate_armed,
    input logic                        rate_announce,
    input logic      [INCR_FRAC_W+1:0] rate_incr,
    input gsb_time_t                   rate_time,

    // Port channel
    output logic        tc_valid,
    output gsb_tc_msg_t tc_msg,
    input  logic        tc_ready,
    output logic        sync_need
);

  localparam int unsigned QW = $clog2(COMMIT_DEPTH);
  localparam int unsigned CW = $clog2(COMMIT_DEPTH + 1);
  localparam int unsigned COMMIT_QUIET = QUIET_CYCLES + COMMIT_LEAD;
  localparam int unsigned TW = $clog2(COMMIT_QUIET + 1);

  typedef struct packed {
    logic [GEN_W-1:0] gen;
    gsb_time_t        u;
  } commit_entry_t;

  // --------------------------------------------------------------------------
  // Commit queue
  // --------------------------------------------------------------------------
  // Commits are the only messages that can pile up, so they get a queue.
  // A port reset or a SYNC empties it because SYNC carries the generation.
  commit_entry_t          queue_q      [COMMIT_DEPTH];
  logic          [QW-1:0] head_q;
  logic          [QW-1:0] tail_q;
  logic          [CW-1:0] count_q;
  logic                   queue_push;
  logic                   queue_pop;
  logic                   queue_flush;
  logic                   queue_empty;

  // --------------------------------------------------------------------------
  // Pending flags and output register
  // --------------------------------------------------------------------------
  logic                   sync_need_q;
  logic                   step_pend_q;
  logic                   rate_pend_q;
  logic                   out_valid_q;
  gsb_tc_msg_t            out_msg_q;
  logic          [TW-1:0] quiet_q;

  logic                   out_free;
  logic                   sync_ready;
  logic                   load_sync;
  logic                   load_step;
  logic                   load_rate;
  logic                   load_commit;
  logic                   control_sent;
  logic                   sample_fire;
  gsb_tc_msg_t            sample_msg;
  gsb_tc_msg_t            base_msg;

  assign queue_empty = (count_q == '0);
  assign out_free = !out_valid_q || tc_ready;
  assign sync_ready   = sync_need_q && !port_in_reset && !barrier_pending && !commit_busy
                      && !commit_valid;

  assign load_sync = out_free && sync_ready;
  assign load_step = out_free && !sync_need_q && step_pend_q;
  assign load_rate = out_free && !sync_need_q && !step_pend_q && rate_pend_q;
  assign load_commit = out_free && !sync_need_q && !step_pend_q && !rate_pend_q && !queue_empty;
  assign control_sent = out_valid_q && tc_ready;

  assign queue_flush = port_in_reset || load_sync;
  assign queue_push = commit_valid && !sync_need_q && !port_in_reset;
  assign queue_pop = load_commit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else if (queue_flush) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      if (queue_push) tail_q <= tail_q + 1'b1;
      if (queue_pop) head_q <= head_q + 1'b1;
      count_q <= count_q + CW'(queue_push) - CW'(queue_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (queue_push) queue_q[tail_q] <= '{gen: commit_gen, u: commit_time};
  end

  // message fields that every kind carries
  always_comb begin
    base_msg                 = '0;
    base_msg.u               = now_u;
    base_msg.gen             = generation;
    base_msg.epoch           = now_epoch;
    base_msg.barrier_pending = 1'b0;
    base_msg.incr            = incr;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_need_q <= 1'b1;
      step_pend_q <= 1'b0;
      rate_pend_q <= 1'b0;
      out_valid_q <= 1'b0;
      out_msg_q   <= '0;
    end else if (port_in_reset) begin
      sync_need_q <= 1'b1;
      step_pend_q <= 1'b0;
      rate_pend_q <= 1'b0;
      out_valid_q <= 1'b0;
    end else begin
      if (load_sync) begin
        sync_need_q    <= 1'b0;
        out_valid_q    <= 1'b1;
        out_msg_q      <= base_msg;
        out_msg_q.kind <= TC_SYNC;
      end else if (load_step) begin
        out_valid_q     <= 1'b1;
        out_msg_q       <= base_msg;
        out_msg_q.kind  <= TC_STEP;
        out_msg_q.epoch <= step_epoch;
        out_msg_q.u     <= step_time;
      end else if (load_rate) begin
        out_valid_q    <= 1'b1;
        out_msg_q      <= base_msg;
        out_msg_q.kind <= TC_RATE;
        out_msg_q.incr <= rate_incr;
        out_msg_q.u    <= rate_time;
      end else if (load_commit) begin
        out_valid_q    <= 1'b1;
        out_msg_q      <= base_msg;
        out_msg_q.kind <= TC_COMMIT;
        out_msg_q.gen  <= queue_q[head_q].gen;
        out_msg_q.u    <= queue_q[head_q].u;
      end else if (control_sent) begin
        out_valid_q <= 1'b0;
      end

      // An armed change is sent again after SYNC. One announced in the SYNC
      // cycle is not armed yet, so the announce counts as armed.
      if (load_sync) begin
        step_pend_q <= step_armed || step_announce;
      end else if (step_announce && !sync_need_q) begin
        step_pend_q <= 1'b1;
      end else if (load_step) begin
        step_pend_q <= 1'b0;
      end

      if (load_sync) begin
        rate_pend_q <= rate_armed || rate_announce;
      end else if (rate_announce && !sync_need_q) begin
        rate_pend_q <= 1'b1;
      end else if (load_rate) begin
        rate_pend_q <= 1'b0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Time samples
  // --------------------------------------------------------------------------
  // A sample goes straight to the FIFO in the cycle it is taken, and only
  // when the FIFO has been idle long enough to be empty, so its crossing delay
  // is the bare FIFO latency the replica assumes. A port holds a COMMIT at the
  // FIFO head only while four are pending there, and then at most until the
  // oldest T_c, which comes before the held one's. The idle time after a
  // COMMIT covers COMMIT_LEAD, so the FIFO is empty again by then.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiet_q <= '0;
    end else if (control_sent) begin
      quiet_q <= (out_msg_q.kind == TC_COMMIT) ? TW'(COMMIT_QUIET) : TW'(QUIET_CYCLES);
    end else if (quiet_q != '0) begin
      quiet_q <= quiet_q - 1'b1;
    end
  end

  assign sample_fire = sample_tick && tc_ready && !out_valid_q && !sync_need_q && !step_pend_q
                     && !rate_pend_q && queue_empty && (quiet_q == '0) && !port_in_reset;

  always_comb begin
    sample_msg      = base_msg;
    sample_msg.kind = TC_SAMPLE;
  end

  assign tc_valid  = out_valid_q || sample_fire;
  assign tc_msg    = out_valid_q ? out_msg_q : sample_msg;
  assign sync_need = sync_need_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert (COMMIT_DEPTH >= 2 && (COMMIT_DEPTH & (COMMIT_DEPTH - 1)) == 0)
    else $fatal(1, "gsb_time_port: COMMIT_DEPTH must be a power of two");
  end

  a_tc_stable :
  assert property (@(posedge clk) disable iff (!rst_n || port_in_reset)
      tc_valid && !tc_ready |=> tc_valid && $stable(
      tc_msg
  ));

  a_sample_accepted :
  assert property (@(posedge clk) disable iff (!rst_n) sample_fire |-> tc_ready);

  a_commit_not_dropped :
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_push && !queue_pop |-> count_q < CW'(COMMIT_DEPTH));

  a_queue_count :
  assert property (@(posedge clk) disable iff (!rst_n) int'(count_q) <= COMMIT_DEPTH);
`endif

endmodule
