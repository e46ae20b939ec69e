// ============================================================================
// gsb_hist_ghost_fv.sv : formal harness, reset then free inputs
// ============================================================================

module gsb_hist_ghost_fv #(
    parameter  int unsigned WORDS       = 2,
    parameter  int unsigned COUNT_WIDTH = 2,
    parameter  int unsigned EPOCH_WIDTH = 2,
    localparam int unsigned AW          = (WORDS > 1) ? $clog2(WORDS) : 1
) (
    input logic                   clk,
    input logic                   in_valid,
    input logic                   in_bank,
    input logic [         AW-1:0] in_addr,
    input logic [EPOCH_WIDTH-1:0] in_interval,
    input logic                   watch_bank,
    input logic [         AW-1:0] watch_addr
);

  // The solver starts in reset for two cycles, then runs free
  logic [1:0] reset_count_q = '0;
  logic       rst_n;
  logic       clearing;
  logic       check_valid;
  logic       check_ok;

  always_ff @(posedge clk) begin
    if (reset_count_q != 2'd3) reset_count_q <= reset_count_q + 1'b1;
  end

  assign rst_n = reset_count_q == 2'd3;

  gsb_hist_ghost #(
      .WORDS      (WORDS),
      .COUNT_WIDTH(COUNT_WIDTH),
      .EPOCH_WIDTH(EPOCH_WIDTH)
  ) u_ghost (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (in_valid),
      .in_bank    (in_bank),
      .in_addr    (in_addr),
      .in_interval(in_interval),
      .watch_bank (watch_bank),
      .watch_addr (watch_addr),
      .clearing   (clearing),
      .check_valid(check_valid),
      .check_ok   (check_ok)
  );

endmodule
