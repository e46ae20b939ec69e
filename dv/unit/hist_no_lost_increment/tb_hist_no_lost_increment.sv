// ============================================================================
// tb_hist_no_lost_increment.sv : ghost counter check of the bin pipeline
// ============================================================================

module tb_hist_no_lost_increment;

  localparam int WORDS = 8;
  localparam int COUNT_WIDTH = 4;
  localparam int EPOCH_WIDTH = 2;
  localparam int AW = $clog2(WORDS);
  localparam int RESETS = 40;
  localparam int CYCLES = 5000;
  localparam int WATCHDOG = RESETS * 2 * CYCLES + 1000;

  logic                   clk = 1'b0;
  logic                   rst_n;
  logic                   in_valid;
  logic                   in_bank;
  logic [         AW-1:0] in_addr;
  logic [EPOCH_WIDTH-1:0] in_interval;
  logic                   watch_bank;
  logic [         AW-1:0] watch_addr;
  logic                   clearing;
  logic                   check_valid;
  logic                   check_ok;
  int                     checks = 0;
  int                     failures = 0;
  int                     nonzero_checks = 0;

  always #1 clk = !clk;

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

  // The concurrent assertion inside the harness stops the run on a miss.
  // The same result is counted here so the test also reports it.
  always @(posedge clk) begin
    if (rst_n && check_valid) begin
      checks++;
      if (u_ghost.ghost_valid_d_q && u_ghost.ghost_count_d_q > 1) nonzero_checks++;
      if (!check_ok) failures++;
    end
  end

  initial begin
    int hot;
    void'($urandom(7));
    in_valid    = 1'b0;
    in_bank     = 1'b0;
    in_addr     = '0;
    in_interval = '0;
    for (int r = 0; r < RESETS; r++) begin
      rst_n      = 1'b0;
      watch_bank = 1'($urandom);
      watch_addr = AW'($urandom);
      repeat (3) @(negedge clk);
      rst_n = 1'b1;
      // Bursts on the watched word, alternating banks and intervals, with
      // gaps that let the pipeline drain so the ghost is compared.
      for (int c = 0; c < CYCLES; c++) begin
        @(negedge clk);
        hot         = $urandom_range(0, 99);
        in_valid    = hot < 70;
        in_bank     = (hot < 40) ? watch_bank : 1'($urandom);
        in_addr     = (hot < 55) ? watch_addr : AW'($urandom);
        in_interval = ($urandom_range(0, 19) == 0) ? EPOCH_WIDTH'($urandom) : in_interval;
        if ($urandom_range(0, 9) == 0) begin
          in_valid = 1'b0;
          repeat ($urandom_range(1, 4)) @(negedge clk);
        end
      end
      in_valid = 1'b0;
      repeat (5) @(negedge clk);
    end
    $display("%0d ghost checks, %0d with a count above one, %0d failures", checks, nonzero_checks,
             failures);
    if (failures != 0 || checks < 1000 || nonzero_checks < 100) $fatal(1, "TEST FAILED");
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "TEST FAILED: watchdog");
  end

endmodule
