// ============================================================================
// gsb_hist_square.sv : pipelined square of a signed latency
// ============================================================================

module gsb_hist_square
  import gsb_pkg::*;
  import gsb_hist_pkg::*;
(
    input  logic                        clk,
    input  logic signed [LATENCY_W-1:0] in_value,
    output logic        [ SQUARE_W-1:0] out_square
);

  localparam int unsigned HALF_W = LATENCY_W / 2;

  // --------------------------------------------------------------------------
  // Stage 1: magnitude
  // --------------------------------------------------------------------------

  logic [LATENCY_W-1:0] magnitude_q;

  always_ff @(posedge clk) begin
    magnitude_q <= in_value[LATENCY_W-1] ? LATENCY_W'(-in_value) : LATENCY_W'(in_value);
  end

  // --------------------------------------------------------------------------
  // Stage 2: 16x16 partial products
  // --------------------------------------------------------------------------

  logic [HALF_W-1:0]    low;
  logic [HALF_W-1:0]    high;
  logic [LATENCY_W-1:0] low_low_q;
  logic [LATENCY_W-1:0] high_low_q;
  logic [LATENCY_W-1:0] high_high_q;

  assign low  = magnitude_q[HALF_W-1:0];
  assign high = magnitude_q[LATENCY_W-1:HALF_W];

  always_ff @(posedge clk) begin
    low_low_q   <= LATENCY_W'(low) * LATENCY_W'(low);
    high_low_q  <= LATENCY_W'(high) * LATENCY_W'(low);
    high_high_q <= LATENCY_W'(high) * LATENCY_W'(high);
  end

  // --------------------------------------------------------------------------
  // Stages 3 and 4: sum of the shifted products, lower then upper word
  // --------------------------------------------------------------------------

  // The cross product appears twice, so it enters shifted by HALF_W + 1.
  localparam int unsigned CROSS_LOW_W = LATENCY_W - HALF_W - 1;

  logic [              LATENCY_W:0] lower_sum;
  logic [            LATENCY_W-1:0] lower_q;
  logic                             lower_carry_q;
  logic [LATENCY_W-CROSS_LOW_W-1:0] cross_high_q;
  logic [            LATENCY_W-1:0] high_high_d_q;

  assign lower_sum = (LATENCY_W + 1)'(low_low_q)
                   + (LATENCY_W + 1)'({high_low_q[CROSS_LOW_W-1:0], {(HALF_W + 1) {1'b0}}});

  always_ff @(posedge clk) begin
    lower_q       <= lower_sum[LATENCY_W-1:0];
    lower_carry_q <= lower_sum[LATENCY_W];
    cross_high_q  <= high_low_q[LATENCY_W-1:CROSS_LOW_W];
    high_high_d_q <= high_high_q;
  end

  always_ff @(posedge clk) begin
    out_square <= {high_high_d_q + LATENCY_W'(cross_high_q) + LATENCY_W'(lower_carry_q), lower_q};
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  localparam int unsigned LATENCY = 4;

  // The square has no reset, so the check waits until the pipeline has filled.
  logic [LATENCY-1:0] filled_q;

  initial filled_q = '0;

  always @(posedge clk) begin
    filled_q <= {filled_q[LATENCY-2:0], 1'b1};
  end

  a_square :
  assert property (@(posedge clk)
      filled_q[LATENCY-1] |->
      out_square == SQUARE_W'(longint'($past(in_value, LATENCY)) * longint'($past(in_value, LATENCY))));
`endif

endmodule
