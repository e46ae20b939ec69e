// ============================================================================
// tb_cls_desc_queue.sv : descriptor queue against a queue model
// ============================================================================

module tb_cls_desc_queue;
  import gsb_pkg::*;

  timeunit 1ns; timeprecision 1ps;

  localparam int DEPTH = 16;
  localparam int CW = $clog2(DEPTH + 1);
  localparam int WIDTH = $bits(gsb_desc_t);
  localparam int CYCLES = 40000;
  localparam int WATCHDOG_CYCLES = 2 * CYCLES;

  logic               clk = 1'b0;
  logic               rst_n = 1'b0;
  logic               push = 1'b0;
  gsb_desc_t          wdata = '0;
  logic               full;
  logic               pop;
  logic               valid;
  gsb_desc_t          rdata;
  logic      [CW-1:0] count;

  always #1.0415 clk = !clk;

  gsb_cls_desc_queue #(
      .T    (gsb_desc_t),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk  (clk),
      .rst_n(rst_n),
      .push (push),
      .wdata(wdata),
      .full (full),
      .pop  (pop),
      .valid(valid),
      .rdata(rdata),
      .count(count)
  );

  // --------------------------------------------------------------------------
  // Stimulus
  // --------------------------------------------------------------------------
  gsb_desc_t   model_q         [$];
  int          errors = 0;
  int          pushed = 0;
  int          popped = 0;
  int          full_seen = 0;
  int          drains = 0;
  int          push_pct = 60;
  int          pop_pct = 60;
  int unsigned seed = 1;
  bit          pop_want = 1'b0;
  bit          pop_all = 1'b0;

  function automatic void fail(string msg);
    errors++;
    $display("ERROR t=%0t: %s", $time, msg);
    if (errors > 20) $fatal(1, "TEST FAILED: too many errors");
  endfunction

  function automatic gsb_desc_t random_desc();
    logic [32*((WIDTH+31)/32)-1:0] bits;
    for (int i = 0; i < (WIDTH + 31) / 32; i++) bits[32*i+:32] = $urandom;
    return gsb_desc_t'(bits[WIDTH-1:0]);
  endfunction

  // The consumer pops whatever is offered, as the correlator does
  assign pop = (pop_want || pop_all) && valid;

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("push_pct=%d", push_pct));
    void'($value$plusargs("pop_pct=%d", pop_pct));
    void'($urandom(seed));
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      // Every 2,000 cycles fill the queue and drain it at full rate
      if (cycle % 2000 == 1000) begin
        fill_and_drain();
      end
      push     <= ($urandom_range(99, 0) < push_pct) && !full;
      wdata    <= random_desc();
      pop_want <= $urandom_range(99, 0) < pop_pct;
      @(posedge clk);
      #0.1;
    end

    push     <= 1'b0;
    pop_want <= 1'b1;
    repeat (DEPTH + 10) @(posedge clk);
    if (model_q.size() != 0) fail($sformatf("%0d entries never came out", model_q.size()));
    if (full_seen == 0) fail("the queue never filled");
    $display("pushed %0d popped %0d full %0d drains %0d", pushed, popped, full_seen, drains);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "TEST FAILED: %0d errors", errors);
    end
  end

  task automatic fill_and_drain();
    push     <= 1'b0;
    pop_want <= 1'b0;
    @(posedge clk);
    #0.1;
    while (!full) begin
      push  <= 1'b1;
      wdata <= random_desc();
      @(posedge clk);
      #0.1;
    end
    push <= 1'b0;
    @(posedge clk);
    #0.1;

    // Full rate out of the RAM: valid every cycle until empty
    pop_all <= 1'b1;
    for (int i = 0; i < DEPTH; i++) begin
      @(posedge clk);
      #0.1;
      if (model_q.size() != 0 && !valid)
        fail($sformatf("drain stalled after %0d of %0d", i + 1, DEPTH));
    end
    pop_all <= 1'b0;
    drains++;
  endtask

  // --------------------------------------------------------------------------
  // Checker
  // --------------------------------------------------------------------------
  bit fresh = 1'b0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (int'(count) != model_q.size())
        fail($sformatf("count %0d, model %0d", count, model_q.size()));
      if (full != (model_q.size() == DEPTH))
        fail($sformatf("full %0b with %0d held", full, model_q.size()));
      if (full) full_seen++;
      if (valid && model_q.size() == 0) fail("offered with nothing held");

      // An entry pushed into an empty queue is offered in the next cycle
      if (fresh && !valid) fail("entry pushed into an empty queue not offered");
      fresh = push && model_q.size() == 0;

      if (pop) begin
        if (model_q.size() == 0) begin
          fail("pop with the model empty");
        end else begin
          gsb_desc_t expected;
          expected = model_q.pop_front();
          if (rdata !== expected) fail($sformatf("data %h, expected %h", rdata, expected));
        end
        popped++;
      end
      if (push) begin
        if (full) fail("push while full");
        model_q.push_back(wdata);
        pushed++;
      end
    end
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "TEST FAILED: watchdog");
  end

endmodule
