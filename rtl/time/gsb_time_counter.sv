// ============================================================================
// gsb_time_counter.sv : carry-save time accumulator with resolve pipeline
// ============================================================================

module gsb_time_counter
  import gsb_pkg::*;
#(
    parameter  logic        [INCR_FRAC_W+1:0] START_INCR = '0,
    parameter  int unsigned                   START_LEAD = 0,
    localparam int unsigned                   ACC_W      = TIME_NS_W + INCR_FRAC_W
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic      [INCR_FRAC_W+1:0] incr,
    input  logic                        adjust_valid,
    input  logic      [      ACC_W-1:0] adjust,
    output gsb_time_t                   time_out
);

  localparam int unsigned SEGMENTS = 4;
  localparam int unsigned SEG_W = ACC_W / SEGMENTS;
  localparam int unsigned DROP_W = INCR_FRAC_W - TIME_FRAC_W;
  localparam int unsigned KEEP0_W = SEG_W - DROP_W;

  typedef logic [SEG_W-1:0] segment_t;
  typedef logic [1:0] carry_t;

  // --------------------------------------------------------------------------
  // Reset values
  // --------------------------------------------------------------------------
  // Each stage resets to the value it would hold had the count run at
  // START_INCR from zero, with time_out START_LEAD increments ahead of zero.
  // A user that delays time_out by START_LEAD cycles then sees the time
  // advance in the first cycle after the reset ends. The values are constants,
  // so the reset costs no logic.
  localparam logic [ACC_W-1:0] START_OUT = ACC_W'(START_INCR) * ACC_W'(START_LEAD);
  localparam logic [ACC_W-1:0] START_R2 = START_OUT + ACC_W'(START_INCR);
  localparam logic [ACC_W-1:0] START_R1 = START_R2 + ACC_W'(START_INCR);
  localparam logic [ACC_W-1:0] START_ACC = START_R1 + ACC_W'(START_INCR);

  // --------------------------------------------------------------------------
  // Accumulator
  // --------------------------------------------------------------------------
  // Each segment adds its part of the increment and of the adjustment plus the
  // registered carry of the segment below, so no add is wider than SEG_W + 2
  // bits. The value is the sum of the segments and the pending carries.
  segment_t             seg_q  [  SEGMENTS];
  carry_t               carry_q[SEGMENTS-1];
  logic     [ACC_W-1:0] addend;
  logic     [SEG_W+1:0] seg_sum[  SEGMENTS];

  assign addend = adjust_valid ? adjust : '0;

  always_comb begin
    logic [ACC_W-1:0] incr_wide;
    incr_wide = ACC_W'(incr);
    for (int i = 0; i < SEGMENTS; i++) begin
      seg_sum[i] = (SEG_W + 2)'(seg_q[i]) + (SEG_W + 2)'(incr_wide[i*SEG_W+:SEG_W])
                 + (SEG_W + 2)'(addend[i*SEG_W+:SEG_W]);
      if (i > 0) begin
        seg_sum[i] = seg_sum[i] + (SEG_W + 2)'(carry_q[i-1]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < SEGMENTS; i++) seg_q[i] <= START_ACC[i*SEG_W+:SEG_W];
      for (int i = 0; i < SEGMENTS - 1; i++) carry_q[i] <= '0;
    end else begin
      for (int i = 0; i < SEGMENTS; i++) seg_q[i] <= seg_sum[i][SEG_W-1:0];
      for (int i = 0; i < SEGMENTS - 1; i++) carry_q[i] <= seg_sum[i][SEG_W+1:SEG_W];
    end
  end

  // --------------------------------------------------------------------------
  // Resolve pipeline
  // --------------------------------------------------------------------------
  // Pending carries are folded in one segment per stage. The fraction bits
  // below 2^-16 ns are dropped here.
  logic     [KEEP0_W-1:0] r1_seg0_q;
  segment_t               r1_seg1_q;
  logic                   r1_carry_q;
  segment_t               r1_seg2_q;
  segment_t               r1_seg3_q;
  carry_t                 r1_pend1_q;
  carry_t                 r1_pend2_q;

  logic     [KEEP0_W-1:0] r2_seg0_q;
  segment_t               r2_seg1_q;
  segment_t               r2_seg2_q;
  logic                   r2_carry_q;
  segment_t               r2_seg3_q;
  carry_t                 r2_pend2_q;

  logic     [KEEP0_W-1:0] r3_seg0_q;
  segment_t               r3_seg1_q;
  segment_t               r3_seg2_q;
  segment_t               r3_seg3_q;

  logic     [    SEG_W:0] r1_sum;
  logic     [    SEG_W:0] r2_sum;

  assign r1_sum = (SEG_W + 1)'(seg_q[1]) + (SEG_W + 1)'(carry_q[0]);
  assign r2_sum = (SEG_W + 1)'(r1_seg2_q) + (SEG_W + 1)'(r1_pend1_q) + (SEG_W + 1)'(r1_carry_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r1_seg0_q  <= START_R1[SEG_W-1:DROP_W];
      r1_seg1_q  <= START_R1[SEG_W+:SEG_W];
      r1_carry_q <= 1'b0;
      r1_seg2_q  <= START_R1[2*SEG_W+:SEG_W];
      r1_seg3_q  <= START_R1[3*SEG_W+:SEG_W];
      r1_pend1_q <= '0;
      r1_pend2_q <= '0;
      r2_seg0_q  <= START_R2[SEG_W-1:DROP_W];
      r2_seg1_q  <= START_R2[SEG_W+:SEG_W];
      r2_seg2_q  <= START_R2[2*SEG_W+:SEG_W];
      r2_carry_q <= 1'b0;
      r2_seg3_q  <= START_R2[3*SEG_W+:SEG_W];
      r2_pend2_q <= '0;
      r3_seg0_q  <= START_OUT[SEG_W-1:DROP_W];
      r3_seg1_q  <= START_OUT[SEG_W+:SEG_W];
      r3_seg2_q  <= START_OUT[2*SEG_W+:SEG_W];
      r3_seg3_q  <= START_OUT[3*SEG_W+:SEG_W];
    end else begin
      r1_seg0_q  <= seg_q[0][SEG_W-1:DROP_W];
      r1_seg1_q  <= r1_sum[SEG_W-1:0];
      r1_carry_q <= r1_sum[SEG_W];
      r1_seg2_q  <= seg_q[2];
      r1_seg3_q  <= seg_q[3];
      r1_pend1_q <= carry_q[1];
      r1_pend2_q <= carry_q[2];

      r2_seg0_q  <= r1_seg0_q;
      r2_seg1_q  <= r1_seg1_q;
      r2_seg2_q  <= r2_sum[SEG_W-1:0];
      r2_carry_q <= r2_sum[SEG_W];
      r2_seg3_q  <= r1_seg3_q;
      r2_pend2_q <= r1_pend2_q;

      r3_seg0_q  <= r2_seg0_q;
      r3_seg1_q  <= r2_seg1_q;
      r3_seg2_q  <= r2_seg2_q;
      r3_seg3_q  <= r2_seg3_q + segment_t'(r2_pend2_q) + segment_t'(r2_carry_q);
    end
  end

  assign time_out = {r3_seg3_q, r3_seg2_q, r3_seg1_q, r3_seg0_q};

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert (SEGMENTS * SEG_W == ACC_W && SEG_W > DROP_W)
    else $fatal(1, "gsb_time_counter: segment split does not fit the accumulator");
  end

  // without an adjustment the time never runs backward
  a_monotonic :
  assert property (@(posedge clk) disable iff (!rst_n) !adjust_valid && !$past(
      adjust_valid
  ) && !$past(
      adjust_valid, 2
  ) && !$past(
      adjust_valid, 3
  ) && !$past(
      adjust_valid, 4
  ) |-> time_out >= $past(
      time_out
  ));
`endif

endmodule
