// ============================================================================
// gsb_time_replica.sv : behavioral time replica for port unit tests
// ============================================================================

// Counts a fixed 2.56 ns per port cycle from the time of the last TC_SYNC, so
// the testbench can predict every timestamp exactly. Steps take effect at
// their U_apply. Locked from the first SYNC on.
module gsb_time_replica
  import gsb_pkg::*;
#(
    parameter gsb_cfg_t CFG = GSB_CFG_FULL
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               tc_valid,
    input  gsb_tc_msg_t        tc_msg,
    output logic               tc_ready,
    output gsb_ts_t            now,
    output logic               synced,
    output logic        [15:0] lock_error
);

  localparam gsb_time_t PERIOD_U = TIME_W'(167772);

  logic                    step_pending_q;
  gsb_time_t               step_time_q;
  logic      [EPOCH_W-1:0] step_epoch_q;

  assign tc_ready   = 1'b1;
  assign lock_error = '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now            <= '0;
      synced         <= 1'b0;
      step_pending_q <= 1'b0;
      step_time_q    <= '0;
      step_epoch_q   <= '0;
    end else begin
      now.u <= now.u + PERIOD_U;
      if (step_pending_q && now.u >= step_time_q) begin
        now.epoch      <= step_epoch_q;
        step_pending_q <= 1'b0;
      end
      if (tc_valid && tc_msg.kind == TC_SYNC) begin
        now.u      <= tc_msg.u;
        now.epoch  <= tc_msg.epoch;
        now.locked <= 1'b1;
        synced     <= 1'b1;
      end
      if (tc_valid && tc_msg.kind == TC_STEP) begin
        step_pending_q <= 1'b1;
        step_time_q    <= tc_msg.u;
        step_epoch_q   <= tc_msg.epoch;
      end
    end
  end

  wire unused = ^{CFG, tc_msg.gen, tc_msg.barrier_pending, tc_msg.incr};

endmodule
