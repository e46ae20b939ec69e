// ============================================================================
// gsb_probe_chk_counter.sv : two-segment counter with pending carry
// ============================================================================

module gsb_probe_chk_counter
  import gsb_probe_chk_pkg::*;
#(
    parameter int unsigned WIDTH = 48,
    parameter int unsigned INC_W = 1
) (
    input logic clk,
    input logic rst_n,

    input logic             clear,
    input logic [INC_W-1:0] inc,

    output logic [ CNT_LOW_W-1:0] low,
    output logic [CNT_HIGH_W-1:0] high,
    output logic [CNT_PEND_W-1:0] pending
);

  localparam int unsigned HIGH_W = WIDTH - CNT_LOW_W;
  localparam int unsigned LOW_INC_W = (INC_W < CNT_LOW_W) ? INC_W : CNT_LOW_W;
  localparam int unsigned HIGH_INC_W = (INC_W > CNT_LOW_W) ? INC_W - CNT_LOW_W : 1;

  logic [CNT_LOW_W-1:0] low_q;
  logic [   HIGH_W-1:0] high_q;
  logic [CNT_PEND_W-1:0] pending_q;
  logic [  CNT_LOW_W:0] low_sum;
  logic [HIGH_INC_W-1:0] inc_high;

  // Low segment and carry out
  assign low_sum = {1'b0, low_q} + (CNT_LOW_W + 1)'(inc[LOW_INC_W-1:0]);

  if (INC_W > CNT_LOW_W) begin : g_wide_inc
    assign inc_high = inc[INC_W-1:CNT_LOW_W];
  end else begin : g_narrow_inc
    assign inc_high = '0;
  end

  // The high segment takes the carry and the high part of the increment one
  // cycle late, so no carry ripples across both segments in one cycle. A
  // reader adds pending to high.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      low_q     <= '0;
      high_q    <= '0;
      pending_q <= '0;
    end else if (clear) begin
      low_q     <= '0;
      high_q    <= '0;
      pending_q <= '0;
    end else begin
      low_q     <= low_sum[CNT_LOW_W-1:0];
      pending_q <= CNT_PEND_W'(inc_high) + CNT_PEND_W'(low_sum[CNT_LOW_W]);
      high_q    <= high_q + HIGH_W'(pending_q);
    end
  end

  assign low     = low_q;
  assign high    = CNT_HIGH_W'(high_q);
  assign pending = pending_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert (WIDTH > CNT_LOW_W && HIGH_W <= CNT_HIGH_W);
    assert (INC_W <= CNT_LOW_W + CNT_PEND_W - 1);
  end
`endif

endmodule
