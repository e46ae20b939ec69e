// ============================================================================
// gsb_time_replica.sv : servo-locked copy of the time base in a port
// ============================================================================

module gsb_time_replica
  import gsb_pkg::*;
#(
    /* verilator lint_off UNUSEDPARAM */  // CFG kept for the common unit parameter list
    parameter gsb_cfg_t CFG = GSB_CFG_FULL
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               tc_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // tc_msg.gen and barrier_pending are read by the port
    input  gsb_tc_msg_t        tc_msg,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic               tc_ready,
    output gsb_ts_t            now,
    output logic               synced,
    output logic        [15:0] lock_error
);

  localparam int unsigned INCR_W = INCR_FRAC_W + 2;
  localparam int unsigned ACC_W = TIME_NS_W + INCR_FRAC_W;
  localparam int unsigned DROP_W = INCR_FRAC_W - TIME_FRAC_W;
  localparam int unsigned ADD_LAT = 3;
  localparam int unsigned ERR_W = 25;  // 2^-16 ns, +/-256 ns
  localparam int unsigned LOOP_W = 21;  // 2^-16 ns, +/-16 ns
  localparam int unsigned INT_W = 40;
  localparam int unsigned WIDE_W = INCR_W + 2;
  localparam int unsigned RUN_W = 7;
  localparam int unsigned SETTLE_W = 4;
  localparam int unsigned MEAS_LAT = 2 * ADD_LAT;

  localparam logic [INCR_W-1:0] CORE_INCR_NOMINAL = 42'h215_5555_5555;
  localparam logic [INCR_W-1:0] PORT_INCR_NOMINAL = 42'h28F_5C28_F5C3;

  // Crossing delay: one core cycle, half a port cycle and one port cycle
  localparam gsb_time_t CROSSING_DELAY = TIME_W'(388_192);

  // Thresholds in 2^-16 ns
  localparam logic [ERR_W-1:0] LOCK_THRESHOLD = ERR_W'(98_304);  // 1.5 ns
  localparam logic [ERR_W-1:0] UNLOCK_THRESHOLD = ERR_W'(524_288);  // 8 ns
  localparam int unsigned LOCK_RUN = 64;
  localparam logic signed [ERR_W-1:0] LOOP_LIMIT = ERR_W'((1 << (LOOP_W - 1)) - 1);
  localparam logic signed [INT_W:0] INT_LIMIT = (INT_W + 1)'(64'd1 << 36);

  // Loop gain shifts per gear (increment in 2^-40 ns per error in 2^-16 ns).
  // Each gear halves the proportional gain and quarters the integral gain,
  // which keeps the damping, and is left after GEAR_RUN[gear] good samples.
  localparam int unsigned GEARS = 3;
  localparam int unsigned P_SHIFT[GEARS] = '{15, 14, 13};
  localparam int unsigned I_SHIFT[GEARS] = '{11, 9, 7};
  localparam int unsigned GEAR_RUN[GEARS] = '{32, 64, LOCK_RUN};

  localparam int unsigned SETTLE_CYCLES = 2 * ADD_LAT + 4;

  typedef logic [INCR_W-1:0] incr_t;

  assign tc_ready = 1'b1;

  // --------------------------------------------------------------------------
  // Time counter and apply compares
  // --------------------------------------------------------------------------
  incr_t                   incr_q;
  logic                    jump_q;
  logic      [  ACC_W-1:0] jump_value_q;
  gsb_time_t               u_resolved;
  gsb_time_t               u_delay_q     [ADD_LAT];
  gsb_time_t               step_diff;
  gsb_time_t               rate_diff;
  gsb_ts_t                 now_q;

  logic                    step_pend_q;
  logic      [EPOCH_W-1:0] step_epoch_q;
  gsb_time_t               step_time_q;
  logic                    rate_pend_q;
  incr_t                   rate_ff_q;
  gsb_time_t               rate_time_q;
  logic      [ADD_LAT-1:0] step_cmp_ok_q;
  logic      [ADD_LAT-1:0] rate_cmp_ok_q;
  logic                    step_hit;
  logic                    rate_hit;
  logic      [EPOCH_W-1:0] epoch_q;
  logic                    locked_q;

  gsb_time_counter u_counter (
      .clk         (clk),
      .rst_n       (rst_n),
      .incr        (incr_q),
      .adjust_valid(jump_q),
      .adjust      (jump_value_q),
      .time_out    (u_resolved)
  );

  gsb_time_add #(
      .WIDTH   (TIME_W),
      .SEGMENTS(ADD_LAT)
  ) u_step_cmp (
      .clk     (clk),
      .rst_n   (rst_n),
      .a       (u_resolved),
      .b       (~step_time_q),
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
      .b       (~rate_time_q),
      .carry_in(1'b1),
      .sum     (rate_diff)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < ADD_LAT; i++) u_delay_q[i] <= '0;
    end else begin
      u_delay_q[0] <= u_resolved;
      for (int i = 1; i < ADD_LAT; i++) u_delay_q[i] <= u_delay_q[i-1];
    end
  end

  assign step_hit = step_pend_q && step_cmp_ok_q[ADD_LAT-1] && !step_diff[TIME_W-1];
  assign rate_hit = rate_pend_q && rate_cmp_ok_q[ADD_LAT-1] && !rate_diff[TIME_W-1];

  // --------------------------------------------------------------------------
  // Message intake
  // --------------------------------------------------------------------------
  logic                       msg_valid_q;
  gsb_tc_kind_e               msg_kind_q;
  gsb_time_t                  msg_u_q;
  logic         [EPOCH_W-1:0] msg_epoch_q;
  incr_t                      msg_incr_q;
  gsb_time_t                  pop_u_q;
  logic                       is_sample;
  logic                       is_sync;
  logic                       is_step;
  logic                       is_rate;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      msg_valid_q <= 1'b0;
      msg_kind_q  <= TC_SAMPLE;
      msg_u_q     <= '0;
      msg_epoch_q <= '0;
      msg_incr_q  <= '0;
      pop_u_q     <= '0;
    end else begin
      msg_valid_q <= tc_valid;
      if (tc_valid) begin
        msg_kind_q  <= tc_msg.kind;
        msg_u_q     <= tc_msg.u;
        msg_epoch_q <= tc_msg.epoch;
        msg_incr_q  <= tc_msg.incr;
        pop_u_q     <= now_q.u;
      end
    end
  end

  assign is_sample = msg_valid_q && (msg_kind_q == TC_SAMPLE);
  assign is_sync   = msg_valid_q && (msg_kind_q == TC_SYNC);
  assign is_step   = msg_valid_q && (msg_kind_q == TC_STEP);
  assign is_rate   = msg_valid_q && (msg_kind_q == TC_RATE);

  // --------------------------------------------------------------------------
  // Feed-forward increment
  // --------------------------------------------------------------------------
  // Port increment = PORT_INCR_NOMINAL + (core increment - CORE_INCR_NOMINAL)
  // x 1.2288, with 1.2288 taken as 1 + 2^-2 - 2^-6 - 2^-8 - 2^-9 + 2^-12
  // + 2^-15 + 2^-17 (relative error 1.7e-6 on the difference only).
  typedef logic signed [WIDE_W-1:0] wide_t;

  wide_t           ff_delta_q;
  wide_t           ff_part_q   [4];
  wide_t           ff_pair_q   [2];
  wide_t           ff_sum_q;
  incr_t           ff_result_q;
  logic      [4:0] ff_valid_q;
  logic      [4:0] ff_sync_q;
  gsb_time_t       ff_time_q   [5];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ff_valid_q <= '0;
      ff_sync_q  <= '0;
    end else begin
      ff_valid_q <= {ff_valid_q[3:0], is_sync || is_rate};
      ff_sync_q  <= {ff_sync_q[3:0], is_sync};
    end
  end

  always_ff @(posedge clk) begin
    ff_delta_q   <= wide_t'({2'b0, msg_incr_q}) - wide_t'({2'b0, CORE_INCR_NOMINAL});
    ff_time_q[0] <= msg_u_q;
    ff_part_q[0] <= ff_delta_q + (ff_delta_q >>> 2);
    ff_part_q[1] <= -(ff_delta_q >>> 6) - (ff_delta_q >>> 8);
    ff_part_q[2] <= (ff_delta_q >>> 12) - (ff_delta_q >>> 9);
    ff_part_q[3] <= (ff_delta_q >>> 15) + (ff_delta_q >>> 17);
    ff_pair_q[0] <= ff_part_q[0] + ff_part_q[1];
    ff_pair_q[1] <= ff_part_q[2] + ff_part_q[3];
    ff_sum_q     <= ff_pair_q[0] + ff_pair_q[1];
    ff_result_q  <= incr_t'(ff_sum_q + wide_t'({2'b0, PORT_INCR_NOMINAL}));
    for (int i = 1; i < 5; i++) ff_time_q[i] <= ff_time_q[i-1];
  end

  // --------------------------------------------------------------------------
  // Sample error
  // --------------------------------------------------------------------------
  // error = U at the pop - (sample U + CROSSING_DELAY), over two adds. A
  // sample popped while an earlier measurement or its coarse set is still in
  // the pipeline is dropped, because it would be measured on a stale U.
  gsb_time_t                target;
  gsb_time_t                pop_u_delay_q  [ADD_LAT];
  gsb_time_t                error_full;
  logic      [MEAS_LAT-1:0] meas_valid_q;
  logic      [MEAS_LAT-1:0] meas_sync_q;
  logic                     meas_busy_q;
  logic      [SETTLE_W-1:0] settle_q;
  logic                     meas_start;
  logic                     meas_done;
  logic                     meas_from_sync;

  gsb_time_add #(
      .WIDTH   (TIME_W),
      .SEGMENTS(ADD_LAT)
  ) u_target_add (
      .clk     (clk),
      .rst_n   (rst_n),
      .a       (msg_u_q),
      .b       (CROSSING_DELAY),
      .carry_in(1'b0),
      .sum     (target)
  );

  gsb_time_add #(
      .WIDTH   (TIME_W),
      .SEGMENTS(ADD_LAT)
  ) u_error_add (
      .clk     (clk),
      .rst_n   (rst_n),
      .a       (pop_u_delay_q[ADD_LAT-1]),
      .b       (~target),
      .carry_in(1'b1),
      .sum     (error_full)
  );

  always_ff @(posedge clk) begin
    pop_u_delay_q[0] <= pop_u_q;
    for (int i = 1; i < ADD_LAT; i++) pop_u_delay_q[i] <= pop_u_delay_q[i-1];
  end

  assign meas_start     = (is_sample || is_sync) && !meas_busy_q;
  assign meas_done      = meas_valid_q[MEAS_LAT-1];
  assign meas_from_sync = meas_sync_q[MEAS_LAT-1];

  // --------------------------------------------------------------------------
  // Error evaluation
  // --------------------------------------------------------------------------
  logic                     coarse_pend_q;
  logic                     in_range;
  logic                     in_range_q;
  logic                     eval_valid_q;
  logic                     eval_sync_q;
  gsb_time_t                error_full_q;
  logic signed [ ERR_W-1:0] error_short_q;
  logic        [ ERR_W-1:0] error_abs_q;
  logic                     coarse;
  logic signed [ ERR_W-1:0] error_short;
  logic        [ ERR_W-1:0] error_abs;
  logic signed [LOOP_W-1:0] error_loop;
  logic        [ RUN_W-1:0] run_q;
  logic        [       1:0] gear_q;
  logic                     gear_done;
  logic signed [ INT_W-1:0] integral_q;
  logic signed [ INT_W-1:0] prop_q;
  logic signed [   INT_W:0] integral_sum;
  logic signed [ INT_W-1:0] integral_step;
  logic signed [ INT_W-1:0] prop_next;
  logic                     within_lock;
  logic                     past_unlock;

  assign in_range    = (&error_full[TIME_W-1:ERR_W-1]) || !(|error_full[TIME_W-1:ERR_W-1]);
  assign error_short = error_full[ERR_W-1:0];
  assign error_abs   = error_short[ERR_W-1] ? ERR_W'(-error_short) : ERR_W'(error_short);

  // evaluation register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eval_valid_q <= 1'b0;
      eval_sync_q  <= 1'b0;
    end else begin
      eval_valid_q <= meas_done;
      eval_sync_q  <= meas_from_sync;
    end
  end

  always_ff @(posedge clk) begin
    in_range_q    <= in_range;
    error_full_q  <= error_full;
    error_short_q <= error_short;
    error_abs_q   <= error_abs;
  end

  assign coarse      = eval_sync_q || coarse_pend_q || !in_range_q;
  assign within_lock = (error_abs_q <= LOCK_THRESHOLD);
  assign past_unlock = (error_abs_q > UNLOCK_THRESHOLD);

  always_comb begin
    if (error_short_q > LOOP_LIMIT) begin
      error_loop = LOOP_W'(LOOP_LIMIT);
    end else if (error_short_q < -LOOP_LIMIT) begin
      error_loop = -LOOP_W'(LOOP_LIMIT);
    end else begin
      error_loop = error_short_q[LOOP_W-1:0];
    end
  end

  always_comb begin
    unique case (gear_q)
      2'd0: begin
        prop_next     = INT_W'(error_loop) <<< P_SHIFT[0];
        integral_step = INT_W'(error_loop) <<< I_SHIFT[0];
      end
      2'd1: begin
        prop_next     = INT_W'(error_loop) <<< P_SHIFT[1];
        integral_step = INT_W'(error_loop) <<< I_SHIFT[1];
      end
      default: begin
        prop_next     = INT_W'(error_loop) <<< P_SHIFT[2];
        integral_step = INT_W'(error_loop) <<< I_SHIFT[2];
      end
    endcase
    integral_sum = (INT_W + 1)'(integral_q) + (INT_W + 1)'(integral_step);
  end

  // --------------------------------------------------------------------------
  // Loop state
  // --------------------------------------------------------------------------
  logic        synced_q;
  logic [15:0] lock_error_q;
  logic        loop_update;

  assign loop_update = eval_valid_q && !coarse;
  assign gear_done   = (run_q == RUN_W'(GEAR_RUN[gear_q] - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meas_valid_q  <= '0;
      meas_sync_q   <= '0;
      meas_busy_q   <= 1'b0;
      settle_q      <= '0;
      coarse_pend_q <= 1'b1;
      run_q         <= '0;
      gear_q        <= '0;
      locked_q      <= 1'b0;
      integral_q    <= '0;
      prop_q        <= '0;
      jump_q        <= 1'b0;
      jump_value_q  <= '0;
      synced_q      <= 1'b0;
      lock_error_q  <= '0;
    end else begin
      meas_valid_q <= {meas_valid_q[MEAS_LAT-2:0], meas_start};
      meas_sync_q  <= {meas_sync_q[MEAS_LAT-2:0], meas_start && is_sync};
      jump_q       <= 1'b0;

      // busy from the pop until the result and any jump have settled
      if (meas_start) begin
        meas_busy_q <= 1'b1;
      end else if (eval_valid_q) begin
        settle_q <= coarse ? SETTLE_W'(SETTLE_CYCLES) : '0;
        if (!coarse) meas_busy_q <= 1'b0;
      end else if (settle_q != '0) begin
        settle_q <= settle_q - 1'b1;
        if (settle_q == SETTLE_W'(1)) meas_busy_q <= 1'b0;
      end

      if (is_sync) begin
        synced_q      <= 1'b1;
        coarse_pend_q <= 1'b1;
        locked_q      <= 1'b0;
        run_q         <= '0;
        gear_q        <= '0;
      end else if (eval_valid_q && coarse) begin
        // Subtract the error: {~e, all ones} is -(e << 24) less one LSB of
        // the 40-bit fraction, which saves a wide negate.
        jump_q       <= 1'b1;
        jump_value_q <= {~error_full_q, {DROP_W{1'b1}}};
        prop_q       <= '0;
        locked_q     <= 1'b0;
        run_q        <= '0;
        gear_q       <= '0;
        if (!eval_sync_q) coarse_pend_q <= 1'b0;
      end else if (loop_update) begin
        prop_q <= prop_next;
        if (integral_sum > INT_LIMIT) begin
          integral_q <= INT_W'(INT_LIMIT);
        end else if (integral_sum < -INT_LIMIT) begin
          integral_q <= INT_W'(-INT_LIMIT);
        end else begin
          integral_q <= integral_sum[INT_W-1:0];
        end

        if (past_unlock) begin
          locked_q <= 1'b0;
          run_q    <= '0;
          gear_q   <= '0;
        end else if (within_lock && !locked_q) begin
          run_q <= gear_done ? '0 : run_q + 1'b1;
          if (gear_done && gear_q == 2'(GEARS - 1)) locked_q <= 1'b1;
          if (gear_done && gear_q != 2'(GEARS - 1)) gear_q <= gear_q + 1'b1;
        end else if (!locked_q) begin
          run_q <= '0;
        end
      end

      if (eval_valid_q) begin
        lock_error_q <= in_range_q ? 16'(error_abs_q >> (TIME_FRAC_W - 4)) : 16'hFFFF;
      end
    end
  end

  assign synced     = synced_q;
  assign lock_error = lock_error_q;

  // --------------------------------------------------------------------------
  // Increment
  // --------------------------------------------------------------------------
  incr_t ff_q;
  wide_t steer_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ff_q    <= PORT_INCR_NOMINAL;
      steer_q <= wide_t'({2'b0, PORT_INCR_NOMINAL});
      incr_q  <= PORT_INCR_NOMINAL;
    end else begin
      if (ff_valid_q[4] && ff_sync_q[4]) begin
        ff_q <= ff_result_q;
      end else if (rate_hit) begin
        ff_q <= rate_ff_q;
      end
      steer_q <= wide_t'({2'b0, ff_q}) - wide_t'(integral_q);
      incr_q  <= incr_t'(steer_q - wide_t'(prop_q));
    end
  end

  // --------------------------------------------------------------------------
  // Steps and rate changes
  // --------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_pend_q   <= 1'b0;
      step_epoch_q  <= '0;
      step_time_q   <= '0;
      rate_pend_q   <= 1'b0;
      rate_ff_q     <= PORT_INCR_NOMINAL;
      rate_time_q   <= '0;
      step_cmp_ok_q <= '0;
      rate_cmp_ok_q <= '0;
      epoch_q       <= '0;
      now_q         <= '0;
    end else begin
      if (is_sync) begin
        step_pend_q <= 1'b0;
      end else if (is_step) begin
        step_pend_q  <= 1'b1;
        step_epoch_q <= msg_epoch_q;
        step_time_q  <= msg_u_q;
      end else if (step_hit) begin
        step_pend_q <= 1'b0;
      end

      if (is_sync) begin
        rate_pend_q <= 1'b0;
      end else if (ff_valid_q[4] && !ff_sync_q[4]) begin
        rate_pend_q <= 1'b1;
        rate_ff_q   <= ff_result_q;
        rate_time_q <= ff_time_q[4];
      end else if (rate_hit) begin
        rate_pend_q <= 1'b0;
      end

      step_cmp_ok_q <= (step_hit || is_step || is_sync) ? '0
                     : {step_cmp_ok_q[ADD_LAT-2:0], step_pend_q};
      rate_cmp_ok_q <= (rate_hit || ff_valid_q[4] || is_sync) ? '0
                     : {rate_cmp_ok_q[ADD_LAT-2:0], rate_pend_q};

      if (is_sync) begin
        epoch_q <= msg_epoch_q;
      end else if (step_hit) begin
        epoch_q <= step_epoch_q;
      end

      now_q.u      <= u_delay_q[ADD_LAT-1];
      now_q.epoch  <= is_sync ? msg_epoch_q : step_hit ? step_epoch_q : epoch_q;
      now_q.locked <= locked_q && !is_sync;
    end
  end

  assign now = now_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_ready_always :
  assert property (@(posedge clk) disable iff (!rst_n) tc_ready);

  a_locked_needs_sync :
  assert property (@(posedge clk) disable iff (!rst_n) now_q.locked |-> synced_q);

  a_integral_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      (INT_W + 1)'(integral_q) <= INT_LIMIT && (INT_W + 1)'(integral_q) >= -INT_LIMIT);

  a_step_at_time :
  assert property (@(posedge clk) disable iff (!rst_n) step_hit |=> now_q.u >= $past(step_time_q));

  a_no_jump_when_locked :
  assert property (@(posedge clk) disable iff (!rst_n) jump_q |-> !locked_q);
`endif

endmodule
