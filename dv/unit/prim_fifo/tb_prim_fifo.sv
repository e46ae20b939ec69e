// ============================================================================
// tb_prim_fifo.sv : synchronous FIFO against a queue model
// ============================================================================

module tb_prim_fifo;

  timeunit 1ns; timeprecision 1ps;

  localparam int CONFIGS = 3;
  localparam int DEPTHS[CONFIGS] = '{1, 4, 5};
  localparam int CYCLES = 40000;
  localparam int WATCHDOG_CYCLES = CYCLES + 1000;

  typedef struct packed {
    logic [31:0] sequence_number;
    logic [6:0]  tag;
  } entry_t;

  logic clk = 1'b0;
  int   errors = 0;
  int   done = 0;

  always #1.0 clk = !clk;

  // --------------------------------------------------------------------------
  // One DUT and model per depth
  // --------------------------------------------------------------------------
  for (genvar g = 0; g < CONFIGS; g++) begin : g_config
    localparam int DEPTH = DEPTHS[g];
    localparam int CW = $clog2(DEPTH + 1);

    logic            rst_n;
    logic            push;
    entry_t          wdata;
    logic            full;
    logic            pop;
    entry_t          rdata;
    logic            empty;
    logic   [CW-1:0] count;

    gsb_fifo #(
        .T    (entry_t),
        .DEPTH(DEPTH)
    ) u_dut (
        .clk  (clk),
        .rst_n(rst_n),
        .push (push),
        .wdata(wdata),
        .full (full),
        .pop  (pop),
        .rdata(rdata),
        .empty(empty),
        .count(count)
    );

    entry_t model      [$];
    int     pushed = 0;
    int     popped = 0;
    int     resets = 0;

    task automatic check(input bit condition, input string what);
      if (!condition) begin
        errors++;
        $display("ERROR depth %0d at %0t: %s", DEPTH, $time, what);
      end
    endtask

    initial begin
      automatic int unsigned push_pct;
      automatic int unsigned pop_pct;
      automatic int unsigned sequence_number = 0;
      automatic entry_t      head;

      rst_n = 1'b0;
      push  = 1'b0;
      pop   = 1'b0;
      wdata = '0;
      repeat (3) @(negedge clk);
      rst_n = 1'b1;

      for (int cycle = 0; cycle < CYCLES; cycle++) begin
        // traffic phases change the fill level
        if (cycle % 1000 == 0) begin
          push_pct = $urandom_range(10, 90);
          pop_pct  = $urandom_range(10, 90);
        end

        // reset in mid-traffic, then access in the first cycle after it
        if (cycle % 7919 == 7918) begin
          rst_n = 1'b0;
          push  = 1'b0;
          pop   = 1'b0;
          model.delete();
          resets++;
          repeat ($urandom_range(1, 3)) @(negedge clk);
          check(empty && !full && count == '0, "state during reset");
          rst_n = 1'b1;
        end

        // outputs against the model
        check(int'(count) == model.size(), $sformatf("count %0d model %0d", count, model.size()));
        check(full == (model.size() == DEPTH), "full flag");
        check(empty == (model.size() == 0), "empty flag");
        if (model.size() > 0) begin
          head = model[0];
          check(rdata == head, $sformatf(
                "rdata %0d expected %0d", rdata.sequence_number, head.sequence_number));
        end

        // stimulus, including pushes while full and pops while empty
        push = ($urandom_range(0, 99) < push_pct);
        pop = ($urandom_range(0, 99) < pop_pct);
        wdata.sequence_number = sequence_number;
        wdata.tag = 7'($urandom());

        if (pop && model.size() > 0) begin
          void'(model.pop_front());
          popped++;
        end
        if (push && !full) begin
          model.push_back(wdata);
          sequence_number++;
          pushed++;
        end
        @(negedge clk);
      end

      push = 1'b0;
      pop  = 1'b0;
      check(pushed > CYCLES / 10 && popped > CYCLES / 10 && resets >= 4, "traffic too low");
      $display("depth %0d: %0d pushed, %0d popped, %0d resets", DEPTH, pushed, popped, resets);
      done++;
    end
  end

  // --------------------------------------------------------------------------
  // End of test
  // --------------------------------------------------------------------------
  initial begin
    automatic int cycles = 0;
    while (done < CONFIGS && cycles < WATCHDOG_CYCLES) begin
      @(posedge clk);
      cycles++;
    end
    if (done < CONFIGS) begin
      $display("ERROR watchdog expired");
      errors++;
    end
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED with %0d errors", errors);
      $fatal(1);
    end
  end

endmodule
