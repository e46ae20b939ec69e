// ============================================================================
// ctrl_bench.svh : clock, reset, checks and watchdog
// ============================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;
  int   errors = 0;

  always #1.0 clk = !clk;
  always @(posedge clk) cycle <= cycle + 1;

  task automatic check(bit condition, string message);
    if (!condition) begin
      errors++;
      if (errors < 30) $display("ERROR at cycle %0d: %s", cycle, message);
    end
  endtask

  function automatic bit older(int a, int b);
    return gen_older(GEN_W'(a), GEN_W'(b));
  endfunction

  task automatic release_reset();
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (5) @(negedge clk);
  endtask

  task automatic finish_test();
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $fatal(1, "TEST FAILED with %0d errors", errors);
    end
    $finish;
  endtask

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "TEST FAILED: watchdog");
  end
