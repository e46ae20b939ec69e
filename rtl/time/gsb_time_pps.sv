// ============================================================================
// gsb_time_pps.sv : PPS output pulse and PPS input capture
// ============================================================================

module gsb_time_pps
  import gsb_pkg::*;
#(
    parameter  logic        [TIME_NS_W-1:0] PERIOD_NS  = 64'd1_000_000_000,
    localparam int unsigned                 NUM_EPOCHS = 2 ** EPOCH_W
) (
    input logic clk,
    input logic rst_n,

    // Time
    input gsb_time_t                 now_u,
    input logic      [  EPOCH_W-1:0] now_epoch,
    input logic      [TIME_NS_W-1:0] wall_ns,
    input gsb_time_t                 offsets     [NUM_EPOCHS],
    input logic                      step_applied,

    // Settings
    input logic        out_enable,
    input logic        in_enable,
    input logic [31:0] width,

    // Pins
    input  logic pps_in,
    output logic pps_out,

    // Status
    output logic                    searching,
    output logic                    pulse_started,
    output logic                    capture_valid,
    output gsb_time_t               capture_u,
    output gsb_time_t               capture_w,
    output logic      [EPOCH_W-1:0] capture_epoch
);

  localparam int unsigned HALF_W = TIME_NS_W / 2;
  localparam int unsigned REM_W = 32;
  localparam int unsigned BIT_W = $clog2(TIME_NS_W);
  localparam int unsigned WALL_SETTLE = 8;
  localparam int unsigned ADD_LAT = 3;
  localparam int unsigned SYNC_CYCLES = 2;
  localparam int unsigned EPOCH_DEPTH = 2 * ADD_LAT + SYNC_CYCLES + 1;
  localparam int unsigned BACK_DEPTH = SYNC_CYCLES + 1 + ADD_LAT;

  typedef logic [HALF_W-1:0] half_t;

  typedef enum logic [2:0] {
    PPS_RUN,
    PPS_WAIT,
    PPS_DIVIDE,
    PPS_SUB_LO,
    PPS_SUB_HI,
    PPS_ADD_LO,
    PPS_ADD_HI
  } pps_state_e;

  // --------------------------------------------------------------------------
  // Next whole second
  // --------------------------------------------------------------------------
  // After a step the next second is found from a snapshot of W with a
  // restoring divide by PERIOD_NS, one bit a cycle. Normal seconds and the
  // final steps of the search use the same split 64-bit add.
  //
  // W is signed, so its sign bit weighs -2^63. The remainder of a negative W
  // starts at PERIOD_NS - 1, which the first step turns into -1 mod PERIOD_NS,
  // and the divide then ends with the floor remainder in 0 to PERIOD_NS - 1.
  pps_state_e                 state_q;
  logic       [          3:0] wait_q;
  logic       [    BIT_W-1:0] bit_q;
  logic       [TIME_NS_W-1:0] snap_q;
  logic       [    REM_W-1:0] rem_q;
  half_t                      lo_q;
  half_t                      hi_q;
  logic                       carry_q;
  logic       [TIME_NS_W-1:0] next_q;
  logic       [          1:0] holdoff_q;

  logic       [      REM_W:0] rem_shift;
  logic       [      REM_W:0] rem_sub;
  logic       [     HALF_W:0] lo_sum;
  logic       [     HALF_W:0] lo_diff;

  logic                       cmp_hi_gt_q;
  logic                       cmp_hi_eq_q;
  logic                       cmp_lo_ge_q;
  logic                       reached;
  logic                       fire;

  assign rem_shift = {rem_q, snap_q[bit_q]};
  assign rem_sub   = rem_shift - (REM_W + 1)'(PERIOD_NS);
  assign lo_sum    = (HALF_W + 1)'(lo_q) + (HALF_W + 1)'(PERIOD_NS[HALF_W-1:0]);
  assign lo_diff   = (HALF_W + 1)'(snap_q[HALF_W-1:0]) - (HALF_W + 1)'(rem_q);

  assign reached   = cmp_hi_gt_q || (cmp_hi_eq_q && cmp_lo_ge_q);
  assign fire      = (state_q == PPS_RUN) && (holdoff_q == '0) && reached && !step_applied;
  assign searching = (state_q != PPS_RUN) && (state_q != PPS_ADD_LO) && (state_q != PPS_ADD_HI);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmp_hi_gt_q <= 1'b0;
      cmp_hi_eq_q <= 1'b0;
      cmp_lo_ge_q <= 1'b0;
    end else begin
      cmp_hi_gt_q <= $signed(wall_ns[TIME_NS_W-1:HALF_W]) > $signed(next_q[TIME_NS_W-1:HALF_W]);
      cmp_hi_eq_q <= wall_ns[TIME_NS_W-1:HALF_W] == next_q[TIME_NS_W-1:HALF_W];
      cmp_lo_ge_q <= wall_ns[HALF_W-1:0] >= next_q[HALF_W-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q   <= PPS_RUN;
      wait_q    <= '0;
      bit_q     <= '0;
      snap_q    <= '0;
      rem_q     <= '0;
      lo_q      <= '0;
      hi_q      <= '0;
      carry_q   <= 1'b0;
      next_q    <= PERIOD_NS;
      holdoff_q <= '0;
    end else if (step_applied) begin
      state_q <= PPS_WAIT;
      wait_q  <= 4'(WALL_SETTLE);
    end else begin
      if (holdoff_q != '0) holdoff_q <= holdoff_q - 1'b1;

      unique case (state_q)
        PPS_RUN: begin
          if (fire) begin
            lo_q    <= next_q[HALF_W-1:0];
            hi_q    <= next_q[TIME_NS_W-1:HALF_W];
            state_q <= PPS_ADD_LO;
          end
        end
        PPS_WAIT: begin
          wait_q <= wait_q - 1'b1;
          if (wait_q == '0) begin
            snap_q  <= wall_ns;
            rem_q   <= wall_ns[TIME_NS_W-1] ? REM_W'(PERIOD_NS - 1) : '0;
            bit_q   <= BIT_W'(TIME_NS_W - 1);
            state_q <= PPS_DIVIDE;
          end
        end
        PPS_DIVIDE: begin
          rem_q <= rem_sub[REM_W] ? rem_shift[REM_W-1:0] : rem_sub[REM_W-1:0];
          bit_q <= bit_q - 1'b1;
          if (bit_q == '0) state_q <= PPS_SUB_LO;
        end
        PPS_SUB_LO: begin
          lo_q    <= lo_diff[HALF_W-1:0];
          carry_q <= lo_diff[HALF_W];
          state_q <= PPS_SUB_HI;
        end
        PPS_SUB_HI: begin
          hi_q    <= snap_q[TIME_NS_W-1:HALF_W] - half_t'(carry_q);
          state_q <= PPS_ADD_LO;
        end
        PPS_ADD_LO: begin
          lo_q    <= lo_sum[HALF_W-1:0];
          carry_q <= lo_sum[HALF_W];
          state_q <= PPS_ADD_HI;
        end
        PPS_ADD_HI: begin
          next_q    <= {hi_q + PERIOD_NS[TIME_NS_W-1:HALF_W] + half_t'(carry_q), lo_q};
          holdoff_q <= 2'd2;
          state_q   <= PPS_RUN;
        end
        default: state_q <= PPS_RUN;
      endcase
    end
  end

  // --------------------------------------------------------------------------
  // Output pulse
  // --------------------------------------------------------------------------
  logic        active_q;
  logic [31:0] remain_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      remain_q <= '0;
      pps_out  <= 1'b0;
    end else begin
      if (fire) begin
        active_q <= 1'b1;
        remain_q <= (width == '0) ? 32'd1 : width;
      end else if (active_q) begin
        remain_q <= remain_q - 1'b1;
        if (remain_q == 32'd1) active_q <= 1'b0;
      end
      pps_out <= out_enable && (fire || (active_q && remain_q != 32'd1));
    end
  end

  assign pulse_started = fire;

  // --------------------------------------------------------------------------
  // Input capture
  // --------------------------------------------------------------------------
  // The edge is seen SYNC_CYCLES cycles after the core edge that first
  // sampled it, so the captured U and epoch are those of that many cycles
  // back. U comes from a delay line because subtracting increments from the
  // truncated U would round it up by one fraction bit. A step applied between
  // the edge and its detection then does not move the captured W.
  logic                    pps_sync;
  logic                    pps_prev_q;
  logic                    edge_seen;
  gsb_time_t               u_delay_q    [ BACK_DEPTH];
  logic      [EPOCH_W-1:0] epoch_pipe_q [EPOCH_DEPTH];
  logic      [2*ADD_LAT:0] valid_pipe_q;
  gsb_time_t               back_u;
  gsb_time_t               back_u_q     [    ADD_LAT];
  gsb_time_t               back_w;

  gsb_sync #(
      .WIDTH      (1),
      .STAGES     (SYNC_CYCLES),
      .RESET_VALUE(1'b0)
  ) u_pps_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (pps_in),
      .q    (pps_sync)
  );

  assign edge_seen = pps_sync && !pps_prev_q && in_enable;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pps_prev_q   <= 1'b0;
      valid_pipe_q <= '0;
      for (int i = 0; i < EPOCH_DEPTH; i++) epoch_pipe_q[i] <= '0;
    end else begin
      pps_prev_q      <= pps_sync;
      valid_pipe_q    <= {valid_pipe_q[2*ADD_LAT-1:0], edge_seen};
      epoch_pipe_q[0] <= now_epoch;
      for (int i = 1; i < EPOCH_DEPTH; i++) epoch_pipe_q[i] <= epoch_pipe_q[i-1];
    end
  end

  always_ff @(posedge clk) begin
    u_delay_q[0] <= now_u;
    for (int i = 1; i < BACK_DEPTH; i++) u_delay_q[i] <= u_delay_q[i-1];
    back_u_q[0] <= back_u;
    for (int i = 1; i < ADD_LAT; i++) back_u_q[i] <= back_u_q[i-1];
  end

  assign back_u = u_delay_q[BACK_DEPTH-1];

  gsb_time_add #(
      .WIDTH   (TIME_W),
      .SEGMENTS(ADD_LAT)
  ) u_wall_add (
      .clk     (clk),
      .rst_n   (rst_n),
      .a       (back_u),
      .b       (offsets[epoch_pipe_q[ADD_LAT+SYNC_CYCLES]]),
      .carry_in(1'b0),
      .sum     (back_w)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_valid <= 1'b0;
      capture_u     <= '0;
      capture_w     <= '0;
      capture_epoch <= '0;
    end else begin
      capture_valid <= valid_pipe_q[2*ADD_LAT];
      if (valid_pipe_q[2*ADD_LAT]) begin
        capture_u     <= back_u_q[ADD_LAT-1];
        capture_w     <= back_w;
        capture_epoch <= epoch_pipe_q[EPOCH_DEPTH-1];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert (PERIOD_NS < (64'd1 << (REM_W - 1)) && SYNC_CYCLES == 2)
    else $fatal(1, "gsb_time_pps: PERIOD_NS too large for the divide");
  end

  a_remainder_below_period :
  assert property (@(posedge clk) disable iff (!rst_n) state_q == PPS_DIVIDE |-> rem_q < REM_W'(PERIOD_NS));

  a_no_fire_while_searching :
  assert property (@(posedge clk) disable iff (!rst_n) searching |-> !fire);
`endif

endmodule
