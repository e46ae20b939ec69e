// ============================================================================
// tb_prim_ram_fifo.sv : RAM FIFO against a queue model
// ============================================================================

module tb_prim_ram_fifo;

  timeunit 1ns; timeprecision 1ps;

  localparam int WIDTH = 72;
  localparam int DEPTH = 48;
  localparam int CW = $clog2(DEPTH + 1);
  localparam int CYCLES = 40000;
  localparam int WATCHDOG_CYCLES = CYCLES + 1000;

  logic             clk = 1'b0;
  logic             rst_n = 1'b0;
  logic             clear = 1'b0;
  logic             push = 1'b0;
  logic [WIDTH-1:0] wdata = '0;
  logic [   CW-1:0] free;
  logic             pop;
  logic             valid;
  logic [WIDTH-1:0] rdata;
  logic [     CW:0] level;

  always #1.0415 clk = !clk;

  gsb_ram_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(clear),
      .push (push),
      .wdata(wdata),
      .free (free),
      .pop  (pop),
      .valid(valid),
      .rdata(rdata),
      .level(level)
  );

  // --------------------------------------------------------------------------
  // Stimulus and model
  // --------------------------------------------------------------------------
  logic        [WIDTH-1:0] model_q         [$];
  int                      errors = 0;
  int                      pushed = 0;
  int                      popped = 0;
  int                      clears = 0;
  int                      full_seen = 0;
  int                      streak = 0;
  int                      best_streak = 0;
  int                      lag = 0;
  int                      push_pct = 60;
  int                      pop_pct = 60;
  int unsigned             seed = 1;
  bit                      pop_want = 1'b0;

  function automatic void fail(string msg);
    errors++;
    $display("ERROR t=%0t: %s", $time, msg);
    if (errors > 20) $fatal(1, "TEST FAILED: too many errors");
  endfunction

  assign pop = pop_want && valid;

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("push_pct=%d", push_pct));
    void'($value$plusargs("pop_pct=%d", pop_pct));
    void'($urandom(seed));
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      // Drive for the next edge
      push     <= ($urandom_range(99, 0) < push_pct) && free != '0;
      wdata    <= {$urandom, $urandom, 8'($urandom)};
      pop_want <= $urandom_range(99, 0) < pop_pct;
      clear    <= $urandom_range(4999, 0) == 0;
      @(posedge clk);
      #0.1;
    end

    push     <= 1'b0;
    pop_want <= 1'b1;
    clear    <= 1'b0;
    repeat (DEPTH + 10) @(posedge clk);
    if (model_q.size() != 0) fail($sformatf("%0d entries never came out", model_q.size()));
    if (full_seen == 0 && push_pct > pop_pct) fail("the FIFO never filled");
    if (pop_pct == 100 && best_streak < 1000)
      fail($sformatf("longest run of back-to-back pops %0d", best_streak));
    $display("pushed %0d popped %0d clears %0d full %0d longest pop run %0d", pushed, popped,
             clears, full_seen, best_streak);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "TEST FAILED: %0d errors", errors);
    end
  end

  // Checker on the design's edge, from the values just before it
  always @(posedge clk) begin
    if (rst_n) begin
      // Up to four entries sit in the read pipeline and output stage
      if (DEPTH - int'(free) > model_q.size() || DEPTH - int'(free) + 4 < model_q.size())
        fail($sformatf("free %0d with %0d entries held", free, model_q.size()));
      lag = (model_q.size() != 0 && !valid) ? lag + 1 : 0;
      if (lag > 3) fail("entries held but none offered");
      if (int'(level) != model_q.size())
        fail($sformatf("level %0d, model %0d", level, model_q.size()));
      if (free == '0) full_seen++;
      if (clear) begin
        model_q.delete();
        clears++;
      end else begin
        if (valid && model_q.size() == 0) fail("offered with nothing held");
        if (pop) begin
          if (model_q.size() == 0) fail("pop with the model empty");
          else begin
            logic [WIDTH-1:0] expected;
            expected = model_q.pop_front();
            if (rdata !== expected) fail($sformatf("data %h, expected %h", rdata, expected));
          end
          popped++;
          streak++;
          if (streak > best_streak) best_streak = streak;
        end else begin
          streak = 0;
        end
        if (push) begin
          model_q.push_back(wdata);
          pushed++;
        end
      end
    end
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "TEST FAILED: watchdog");
  end

endmodule
