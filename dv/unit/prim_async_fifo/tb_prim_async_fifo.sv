// ============================================================================
// tb_prim_async_fifo.sv : dual-clock FIFO with resets under traffic
// ============================================================================

module tb_prim_async_fifo;

  timeunit 1ps; timeprecision 1fs;

  localparam int CONFIGS = 3;
  localparam int DEPTHS[CONFIGS] = '{2, 16, 8};
  localparam int SYNC_STAGES[CONFIGS] = '{2, 2, 3};
  localparam int WRITE_CYCLES = 60000;
  localparam int RESET_EVENTS = 12;
  localparam int WATCHDOG_CYCLES = WRITE_CYCLES * 2;

  typedef struct packed {
    logic [31:0] sequence_number;
    logic [15:0] check;
  } entry_t;

  function automatic logic [15:0] check_of(logic [31:0] value);
    return value[15:0] ^ value[31:16] ^ 16'hA5C3;
  endfunction

  // --------------------------------------------------------------------------
  // Clocks and resets
  // --------------------------------------------------------------------------
  longint wperiod_fs = 2083333;
  longint rperiod_fs = 2560000;
  logic   wclk = 1'b0;
  logic   rclk = 1'b0;
  logic   wrst_n = 1'b0;
  logic   rrst_n = 1'b0;
  int     errors = 0;
  int     write_resets = 0;
  int     read_resets = 0;
  bit     traffic_on = 1'b1;

  // Checks start once the first edges have applied the initial reset, because
  // a flop whose reset input starts low sees no falling edge in simulation.
  bit     armed = 1'b0;

  // first cycle after a release, per side
  bit     wfirst_after_reset = 1'b0;
  bit     rfirst_after_reset = 1'b0;

  initial begin
    void'($value$plusargs("wperiod_fs=%d", wperiod_fs));
    void'($value$plusargs("rperiod_fs=%d", rperiod_fs));
  end

  // With +reset_from_zero the first rising edges come within the first
  // nanosecond, as at the top level
  initial begin
    if ($test$plusargs("reset_from_zero")) #100ps;
    else #(1ps * $urandom_range(0, 1000));
    forever begin
      wclk = !wclk;
      #(1fs * wperiod_fs / 2);
    end
  end

  initial begin
    if ($test$plusargs("reset_from_zero")) #350ps;
    else #(1ps * $urandom_range(0, 1000));
    forever begin
      rclk = !rclk;
      #(1fs * rperiod_fs / 2);
    end
  end

  task automatic release_write_reset();
    @(negedge wclk);
    wrst_n = 1'b1;
    wfirst_after_reset = 1'b1;
  endtask

  task automatic release_read_reset();
    @(negedge rclk);
    rrst_n = 1'b1;
    rfirst_after_reset = 1'b1;
  endtask

  // Resets assert at any instant and release on the falling edge of their own
  // clock, as the reset synchronizers of the design deliver them.
  // Normally the resets fall at 1 ps, so every reset flop sees an edge. With
  // +reset_from_zero they are low from time 0 and the first clock edges apply
  // them, which leaves the design's own checks facing random state at first.
  initial begin
    if (!$test$plusargs("reset_from_zero")) begin
      wrst_n = 1'b1;
      rrst_n = 1'b1;
      #1ps;
      wrst_n = 1'b0;
      rrst_n = 1'b0;
    end
    repeat (3) @(negedge rclk);
    repeat (3) @(negedge wclk);
    armed = 1'b1;
    release_write_reset();
    release_read_reset();
    for (int event_index = 0; event_index < RESET_EVENTS; event_index++) begin
      repeat ($urandom_range(2000, 6000)) @(posedge wclk);
      #(1fs * $urandom_range(0, 2000000));
      case (event_index % 3)
        0: begin
          wrst_n = 1'b0;
          write_resets++;
          repeat ($urandom_range(1, 20)) @(posedge wclk);
          release_write_reset();
        end
        1: begin
          rrst_n = 1'b0;
          read_resets++;
          repeat ($urandom_range(1, 20)) @(posedge rclk);
          release_read_reset();
        end
        default: begin
          // overlapping resets, released in random order
          wrst_n = 1'b0;
          write_resets++;
          repeat ($urandom_range(0, 5)) @(posedge rclk);
          rrst_n = 1'b0;
          read_resets++;
          repeat ($urandom_range(1, 10)) @(posedge wclk);
          if ($urandom_range(0, 1) == 0) begin
            release_write_reset();
            repeat ($urandom_range(0, 4)) @(posedge rclk);
            release_read_reset();
          end else begin
            release_read_reset();
            repeat ($urandom_range(0, 4)) @(posedge wclk);
            release_write_reset();
          end
        end
      endcase
    end
  end

  // Flags for the first cycle after a release last one clock
  always @(negedge wclk) begin
    if (wfirst_after_reset && wrst_n) begin
      @(negedge wclk);
      wfirst_after_reset = 1'b0;
    end
  end

  always @(negedge rclk) begin
    if (rfirst_after_reset && rrst_n) begin
      @(negedge rclk);
      rfirst_after_reset = 1'b0;
    end
  end

  // --------------------------------------------------------------------------
  // One DUT and scoreboard per depth
  // --------------------------------------------------------------------------
  int done = 0;

  for (genvar g = 0; g < CONFIGS; g++) begin : g_config
    localparam int DEPTH = DEPTHS[g];
    localparam int STAGES = SYNC_STAGES[g];
    localparam int CW = $clog2(DEPTH + 1);

    logic            push;
    entry_t          wdata;
    logic            full;
    logic   [CW-1:0] wr_free;
    logic            pop;
    logic            valid;
    entry_t          rdata;
    logic   [CW-1:0] rd_count;

    gsb_async_fifo #(
        .T          (entry_t),
        .DEPTH      (DEPTH),
        .SYNC_STAGES(STAGES)
    ) u_dut (
        .wclk    (wclk),
        .wrst_n  (wrst_n),
        .push    (push),
        .wdata   (wdata),
        .full    (full),
        .wr_free (wr_free),
        .rclk    (rclk),
        .rrst_n  (rrst_n),
        .pop     (pop),
        .valid   (valid),
        .rdata   (rdata),
        .rd_count(rd_count)
    );

    // Expected entries in order. A reset of either side empties it, so an
    // entry written before a reset and read after it fails the compare.
    logic [31:0] expected                [$];
    int          pushed = 0;
    int          popped = 0;
    int          pushed_since_reset = 0;
    int          stalled_restarts = 0;
    int          resets_with_entries = 0;
    logic [31:0] next_sequence = 0;

    task automatic check(input bit condition, input string what);
      if (!condition) begin
        errors++;
        if (errors < 20) begin
          $display("ERROR depth %0d at %0t: %s", DEPTH, $time, what);
        end
      end
    endtask

    // A second reset that starts while the first is still active is one event
    always @(negedge wrst_n or negedge rrst_n) begin
      if (pushed_since_reset == 0 && pushed > 0 && wrst_n != rrst_n) begin
        stalled_restarts++;
      end
      if (expected.size() > 0 && wrst_n != rrst_n) begin
        resets_with_entries++;
      end
      expected.delete();
      pushed_since_reset = 0;
    end

    // write driver
    int unsigned push_pct = 50;
    int unsigned pop_pct = 50;

    always @(negedge wclk) begin
      if ($urandom_range(0, 499) == 0) begin
        push_pct = $urandom_range(5, 100);
      end
      push = traffic_on && (wfirst_after_reset || ($urandom_range(0, 99) < push_pct));
      wdata.sequence_number = next_sequence;
      wdata.check = check_of(next_sequence);
    end

    // write monitor, values sampled before the edge
    always @(posedge wclk iff armed) begin
      if (!wrst_n || !rrst_n) begin
        check(full && wr_free == '0, "write side open during a reset");
      end
      if (wfirst_after_reset) begin
        check(full, "write accepted in the first cycle after a reset");
      end
      check(int'(wr_free) <= DEPTH - expected.size(), $sformatf(
            "wr_free %0d with %0d entries held", wr_free, expected.size()));
      check(full == (wr_free == '0), "full disagrees with wr_free");
      if (push && !full) begin
        expected.push_back(next_sequence);
        next_sequence++;
        pushed++;
        pushed_since_reset++;
      end
    end

    // read driver
    always @(negedge rclk) begin
      if ($urandom_range(0, 499) == 0) begin
        pop_pct = $urandom_range(5, 100);
      end
      pop = rfirst_after_reset || !traffic_on || ($urandom_range(0, 99) < pop_pct);
    end

    // read monitor
    always @(posedge rclk iff armed) begin
      if (!wrst_n || !rrst_n) begin
        check(!valid && rd_count == '0, "read side open during a reset");
      end
      if (rfirst_after_reset) begin
        check(!valid, "read accepted in the first cycle after a reset");
      end
      check(int'(rd_count) <= expected.size(), $sformatf(
            "rd_count %0d with %0d entries held", rd_count, expected.size()));
      check(valid == (rd_count != '0), "valid disagrees with rd_count");
      if (pop && valid) begin
        popped++;
        check(rdata.check == check_of(rdata.sequence_number), "corrupted entry");
        if (expected.size() == 0) begin
          check(1'b0, $sformatf(
                "entry %0d read with nothing outstanding (replay)", rdata.sequence_number));
        end else begin
          check(rdata.sequence_number == expected[0], $sformatf(
                "entry %0d read, expected %0d (loss, duplicate or replay)",
                rdata.sequence_number,
                expected[0]
                ));
          void'(expected.pop_front());
        end
      end
    end

    // drain and final checks
    initial begin
      wait (!traffic_on);
      repeat (200) @(posedge rclk);
      check(expected.size() == 0, $sformatf("%0d entries never read", expected.size()));
      check(rd_count == '0 && !valid, "read side not empty after drain");
      check(int'(wr_free) == DEPTH, "write side does not see the drained FIFO");
      check(pushed > WRITE_CYCLES / 10, "too little traffic");
      check(stalled_restarts == 0, "no transfer between two resets");
      check(resets_with_entries >= RESET_EVENTS / 2, "too few resets hit a non-empty FIFO");
      $display("depth %0d, %0d stages: %0d pushed, %0d popped, %0d resets discarded entries",
               DEPTH, STAGES, pushed, popped, resets_with_entries);
      done++;
    end
  end

  // --------------------------------------------------------------------------
  // End of test
  // --------------------------------------------------------------------------
  initial begin
    automatic int cycles = 0;
    repeat (WRITE_CYCLES) @(posedge wclk);
    traffic_on = 1'b0;
    while (done < CONFIGS && cycles < WATCHDOG_CYCLES) begin
      @(posedge wclk);
      cycles++;
    end
    if (done < CONFIGS) begin
      $display("ERROR watchdog expired");
      errors++;
    end
    check_resets : begin
      if (write_resets < 4 || read_resets < 4) begin
        $display("ERROR only %0d write and %0d read resets", write_resets, read_resets);
        errors++;
      end
    end
    $display("%0d write resets, %0d read resets", write_resets, read_resets);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED with %0d errors", errors);
      $fatal(1);
    end
  end

endmodule
