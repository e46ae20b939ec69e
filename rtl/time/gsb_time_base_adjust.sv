// ============================================================================
// gsb_time_base_adjust.sv : time counter with rate and step scheduling
// ============================================================================

module gsb_time_base_adjust
  import gsb_pkg::*;
#(
    parameter  logic        [INCR_FRAC_W+1:0] INCR_NOMINAL = 42'h215_5555_5555,
    parameter  int unsigned                   ADD_LAT      = 3,
    localparam int unsigned                   INCR_W       = INCR_FRAC_W + 2,
    localparam int unsigned                   NUM_EPOCHS   = 2 ** EPOCH_W
) (
    input logic clk,
    input logic rst_n,

    // Arming, from the register block
    input logic                      arm_busy,
    input logic                      arm_done,
    input logic                      arm_is_step,
    input logic      [   INCR_W-1:0] rate_incr_reg,
    input logic      [TIME_NS_W-1:0] rate_time_reg,
    input gsb_time_t                 step_delta_reg,
    input logic      [TIME_NS_W-1:0] step_time_reg,

    // Time and increment
    output gsb_ts_t                 now,
    output logic      [ INCR_W-1:0] incr,
    output logic      [EPOCH_W-1:0] epoch,
    output gsb_time_t               offsets[NUM_EPOCHS],

    // Armed changes
    output logic                    step_armed,
    output logic                    step_announce,
    output logic      [EPOCH_W-1:0] step_epoch,
    output gsb_time_t               step_time,
    output logic                    step_hit,
    output logic                    rate_armed,
    output logic                    rate_announce,
    output logic      [ INCR_W-1:0] rate_incr,
    output gsb_time_t               rate_time,
    output logic                    rate_hit,

    // Re-arm guard
    output logic step_guard_busy,
    output logic step_near,
    output logic rate_guard_busy,
    output logic rate_near
);

  localparam int unsigned ACC_W = TIME_NS_W + INCR_FRAC_W;

  typedef logic [INCR_W-1:0] incr_t;

  // U after a number of cycles at the nominal increment
  function automatic gsb_time_t start_time(int unsigned cycles);
    return TIME_W'((ACC_W'(INCR_NOMINAL) * ACC_W'(cycles)) >> (INCR_FRAC_W - TIME_FRAC_W));
  endfunction

  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------
  incr_t                   incr_q;
  logic      [EPOCH_W-1:0] epoch_q;
  gsb_time_t               offsets_q         [NUM_EPOCHS];
  gsb_ts_t                 now_q;

  logic                    step_armed_q;
  logic                    step_applied_q;
  logic                    step_hit_q;
  logic      [EPOCH_W-1:0] step_epoch_q;
  gsb_time_t               step_time_q;
  gsb_time_t               step_ref_q;
  logic                    rate_armed_q;
  logic                    rate_applied_q;
  logic                    rate_hit_q;
  incr_t                   rate_incr_armed_q;
  gsb_time_t               rate_time_q;
  gsb_time_t               rate_ref_q;

  // --------------------------------------------------------------------------
  // Time counter
  // --------------------------------------------------------------------------
  // U is zero at reset and advances by the increment from the first cycle
  // after it, so the ADD_LAT + 1 stages from the counter to now_q reset to
  // the multiples of the increment that lead zero.
  localparam int unsigned START_LEAD = ADD_LAT + 1;

  gsb_time_t u_resolved;

  gsb_time_counter #(
      .START_INCR(INCR_NOMINAL),
      .START_LEAD(START_LEAD)
  ) u_counter (
      .clk         (clk),
      .rst_n       (rst_n),
      .incr        (incr_q),
      .adjust_valid(1'b0),
      .adjust      (ACC_W'(0)),
      .time_out    (u_resolved)
  );

  // --------------------------------------------------------------------------
  // Apply compares
  // --------------------------------------------------------------------------
  // U - U_apply is formed over ADD_LAT cycles and U is delayed to match, so the
  // epoch changes in exactly the first cycle whose now.u reaches U_apply.
  // The reference is U_apply while the change is armed and the now.u of the
  // apply cycle after that, so the same difference also times the guard that
  // follows an apply. That now.u is loaded one cycle after the hit to keep
  // the wide load off the compare path.
  gsb_time_t               u_delay_q     [ADD_LAT];
  gsb_time_t               step_diff;
  gsb_time_t               rate_diff;
  logic      [ADD_LAT-1:0] step_cmp_ok_q;
  logic      [ADD_LAT-1:0] rate_cmp_ok_q;

  gsb_time_add #(
      .WIDTH   (TIME_W),
      .SEGMENTS(ADD_LAT)
  ) u_step_cmp (
      .clk     (clk),
      .rst_n   (rst_n),
      .a       (u_resolved),
      .b       (~step_ref_q),
      .carry_in(1'b1),
      .sum     (step_diff)
  );

  gsb_time_add #(
      .WIDTH   (TIME_W),
      .SEGMENTS(ADD_LAT)
  ) u_rate_cmp (
      .clk     (clk),
      .rst_n   (rst_n),
      .a       (u_resolved),
      .b       (~rate_ref_q),
      .carry_in(1'b1),
      .sum     (rate_diff)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < ADD_LAT; i++) u_delay_q[i] <= start_time(START_LEAD - 1 - i);
    end else begin
      u_delay_q[0] <= u_resolved;
      for (int i = 1; i < ADD_LAT; i++) u_delay_q[i] <= u_delay_q[i-1];
    end
  end

  // Only the compare of the kind being armed is held, so a change of the
  // other kind that falls due during the arming still applies on time.
  logic step_arming;
  logic rate_arming;

  assign step_arming = arm_busy && arm_is_step;
  assign rate_arming = arm_busy && !arm_is_step;

  assign step_hit = step_armed_q && step_cmp_ok_q[ADD_LAT-1] && !step_diff[TIME_W-1] && !step_arming;
  assign rate_hit = rate_armed_q && rate_cmp_ok_q[ADD_LAT-1] && !rate_diff[TIME_W-1] && !rate_arming;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_cmp_ok_q <= '0;
      rate_cmp_ok_q <= '0;
    end else begin
      step_cmp_ok_q <= (step_hit || step_arming) ? '0 : {step_cmp_ok_q[ADD_LAT-2:0], step_armed_q};
      rate_cmp_ok_q <= (rate_hit || rate_arming) ? '0 : {rate_cmp_ok_q[ADD_LAT-2:0], rate_armed_q};
    end
  end

  // --------------------------------------------------------------------------
  // Re-arm guard
  // --------------------------------------------------------------------------
  // A change of one kind that is armed and due within ARM_GUARD_NS of now.u,
  // or that applied in the core less than ARM_GUARD_NS before now.u, is near,
  // and an ARM write of that kind is then refused. The compare gives U minus
  // its reference, so near is a test of its upper bits. The flags follow now.u
  // of their own cycle and settle ADD_LAT + 1 cycles after an announce or an
  // apply, and an applied change counts as near until they have settled.
  localparam int unsigned GUARD_BIT = TIME_FRAC_W + $clog2(ARM_GUARD_NS);

  logic [ADD_LAT-1:0] step_guard_ok_q;
  logic [ADD_LAT-1:0] rate_guard_ok_q;
  logic               step_guard_valid_q;
  logic               rate_guard_valid_q;
  logic               step_near_q;
  logic               rate_near_q;
  logic               step_within;
  logic               rate_within;
  logic               step_recent;
  logic               rate_recent;
  logic               step_restart;
  logic               rate_restart;

  assign step_within  = !step_diff[TIME_W-1] || (&step_diff[TIME_W-1:GUARD_BIT]);
  assign rate_within  = !rate_diff[TIME_W-1] || (&rate_diff[TIME_W-1:GUARD_BIT]);
  assign step_recent  = !step_guard_valid_q || !(|step_diff[TIME_W-1:GUARD_BIT]);
  assign rate_recent  = !rate_guard_valid_q || !(|rate_diff[TIME_W-1:GUARD_BIT]);
  assign step_restart = step_announce || step_hit || step_hit_q;
  assign rate_restart = rate_announce || rate_hit || rate_hit_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_guard_ok_q    <= '0;
      rate_guard_ok_q    <= '0;
      step_guard_valid_q <= 1'b0;
      rate_guard_valid_q <= 1'b0;
      step_near_q        <= 1'b0;
      rate_near_q        <= 1'b0;
    end else begin
      step_guard_ok_q    <= step_restart ? '0 : {step_guard_ok_q[ADD_LAT-2:0], 1'b1};
      rate_guard_ok_q    <= rate_restart ? '0 : {rate_guard_ok_q[ADD_LAT-2:0], 1'b1};
      step_guard_valid_q <= step_guard_ok_q[ADD_LAT-1] && !step_restart;
      rate_guard_valid_q <= rate_guard_ok_q[ADD_LAT-1] && !rate_restart;
      step_near_q        <= !step_announce && (step_hit
                          || (step_armed_q && step_within) || (step_applied_q && step_recent));
      rate_near_q        <= !rate_announce && (rate_hit
                          || (rate_armed_q && rate_within) || (rate_applied_q && rate_recent));
    end
  end

  assign step_guard_busy = step_armed_q && !step_guard_valid_q;
  assign rate_guard_busy = rate_armed_q && !rate_guard_valid_q;
  assign step_near       = step_near_q;
  assign rate_near       = rate_near_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_q   <= '{u: '0, epoch: '0, locked: 1'b1};
      epoch_q <= '0;
      incr_q  <= INCR_NOMINAL;
    end else begin
      now_q.u      <= u_delay_q[ADD_LAT-1];
      now_q.epoch  <= step_hit ? step_epoch_q : epoch_q;
      now_q.locked <= 1'b1;
      if (step_hit) epoch_q <= step_epoch_q;
      if (rate_hit) incr_q <= rate_incr_armed_q;
    end
  end

  // --------------------------------------------------------------------------
  // Arming
  // --------------------------------------------------------------------------
  // A programmed wall time becomes U_apply = TIME - OFFSET[epoch]. The step
  // also forms the offset of the next epoch. Both adds run while the arming
  // write waits for its response, and the compare of that kind is held
  // meanwhile.
  gsb_time_t               arm_wall;
  gsb_time_t               arm_time;
  gsb_time_t               arm_offset;
  logic      [EPOCH_W-1:0] next_epoch;

  assign next_epoch = epoch_q + 1'b1;
  assign arm_wall   = {arm_is_step ? step_time_reg : rate_time_reg, TIME_FRAC_W'(0)};

  gsb_time_add #(
      .WIDTH   (TIME_W),
      .SEGMENTS(ADD_LAT)
  ) u_arm_add (
      .clk     (clk),
      .rst_n   (rst_n),
      .a       (arm_wall),
      .b       (~offsets_q[epoch_q]),
      .carry_in(1'b1),
      .sum     (arm_time)
  );

  gsb_time_add #(
      .WIDTH   (TIME_W),
      .SEGMENTS(ADD_LAT)
  ) u_offset_add (
      .clk     (clk),
      .rst_n   (rst_n),
      .a       (offsets_q[epoch_q]),
      .b       (step_delta_reg),
      .carry_in(1'b0),
      .sum     (arm_offset)
  );

  assign step_announce = arm_done && arm_is_step;
  assign rate_announce = arm_done && !arm_is_step;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_armed_q      <= 1'b0;
      step_applied_q    <= 1'b0;
      step_hit_q        <= 1'b0;
      step_epoch_q      <= '0;
      step_time_q       <= '0;
      step_ref_q        <= '0;
      rate_armed_q      <= 1'b0;
      rate_applied_q    <= 1'b0;
      rate_hit_q        <= 1'b0;
      rate_incr_armed_q <= INCR_NOMINAL;
      rate_time_q       <= '0;
      rate_ref_q        <= '0;
      for (int e = 0; e < NUM_EPOCHS; e++) offsets_q[e] <= '0;
    end else begin
      step_hit_q <= step_hit;
      rate_hit_q <= rate_hit;

      if (step_announce) begin
        step_armed_q          <= 1'b1;
        step_applied_q        <= 1'b0;
        step_epoch_q          <= next_epoch;
        step_time_q           <= arm_time;
        step_ref_q            <= arm_time;
        offsets_q[next_epoch] <= arm_offset;
      end else if (step_hit) begin
        step_armed_q   <= 1'b0;
        step_applied_q <= 1'b1;
      end else if (step_hit_q) begin
        step_ref_q <= now_q.u;
      end

      if (rate_announce) begin
        rate_armed_q      <= 1'b1;
        rate_applied_q    <= 1'b0;
        rate_incr_armed_q <= rate_incr_reg;
        rate_time_q       <= arm_time;
        rate_ref_q        <= arm_time;
      end else if (rate_hit) begin
        rate_armed_q   <= 1'b0;
        rate_applied_q <= 1'b1;
      end else if (rate_hit_q) begin
        rate_ref_q <= now_q.u;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  assign now        = now_q;
  assign incr       = incr_q;
  assign epoch      = epoch_q;
  assign offsets    = offsets_q;
  assign step_armed = step_armed_q;
  assign step_epoch = step_epoch_q;
  assign step_time  = step_time_q;
  assign rate_armed = rate_armed_q;
  assign rate_incr  = rate_incr_armed_q;
  assign rate_time  = rate_time_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_epoch_moves_by_one :
  assert property (@(posedge clk) disable iff (!rst_n) now_q.epoch != $past(
      now_q.epoch
  ) |-> now_q.epoch == EPOCH_W'($past(
      now_q.epoch
  ) + 1'b1));

  a_now_monotonic :
  assert property (@(posedge clk) disable iff (!rst_n) now_q.u >= $past(now_q.u));

  a_step_at_time :
  assert property (@(posedge clk) disable iff (!rst_n) step_hit |=> now_q.u >= $past(step_time_q));

  a_step_not_while_arming :
  assert property (@(posedge clk) disable iff (!rst_n) step_arming |-> !step_hit);

  a_rate_not_while_arming :
  assert property (@(posedge clk) disable iff (!rst_n) rate_arming |-> !rate_hit);

  // a replaced change never falls due while its replacement is armed
  a_step_replaced_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
      step_arming && step_armed_q |-> step_diff[TIME_W-1]);

  a_rate_replaced_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
      rate_arming && rate_armed_q |-> rate_diff[TIME_W-1]);

  // an ARM of a kind is never taken while its last apply is inside the guard
  a_step_apply_guarded :
  assert property (@(posedge clk) disable iff (!rst_n)
      step_arming && step_applied_q |-> step_guard_valid_q && (|step_diff[TIME_W-1:GUARD_BIT]));

  a_rate_apply_guarded :
  assert property (@(posedge clk) disable iff (!rst_n)
      rate_arming && rate_applied_q |-> rate_guard_valid_q && (|rate_diff[TIME_W-1:GUARD_BIT]));
`endif

endmodule
