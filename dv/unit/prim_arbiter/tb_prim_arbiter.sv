// ============================================================================
// tb_prim_arbiter.sv : round-robin arbiter against a pointer model
// ============================================================================

module tb_prim_arbiter;

  timeunit 1ns; timeprecision 1ps;

  localparam int CONFIGS = 4;
  localparam int SIZES[CONFIGS] = '{1, 2, 3, 8};
  localparam int CYCLES = 30000;

  logic clk = 1'b0;
  int   errors = 0;
  int   done = 0;

  always #1.0 clk = !clk;

  task automatic check(input bit condition, input string what);
    if (!condition) begin
      errors++;
      if (errors < 20) $display("ERROR at %0t: %s", $time, what);
    end
  endtask

  for (genvar g = 0; g < CONFIGS; g++) begin : g_config
    localparam int N = SIZES[g];
    localparam int IW = (N > 1) ? $clog2(N) : 1;

    logic          rst_n;
    logic [ N-1:0] req;
    logic          accept;
    logic [ N-1:0] grant;
    logic [IW-1:0] grant_index;
    logic          grant_valid;

    gsb_rr_arbiter #(
        .N(N)
    ) u_dut (
        .clk        (clk),
        .rst_n      (rst_n),
        .req        (req),
        .accept     (accept),
        .grant      (grant),
        .grant_index(grant_index),
        .grant_valid(grant_valid)
    );

    initial begin
      automatic int pointer = 0;
      automatic int winner;
      automatic int grants[N];
      automatic int waiting[N];
      automatic int resets = 0;

      rst_n  = 1'b0;
      req    = '0;
      accept = 1'b0;
      repeat (2) @(negedge clk);
      rst_n = 1'b1;

      for (int cycle = 0; cycle < CYCLES; cycle++) begin
        // reset in mid-traffic, requests pending in the first cycle after it
        if (cycle % 4999 == 4998) begin
          rst_n   = 1'b0;
          pointer = 0;
          waiting = '{default: 0};
          resets++;
          @(negedge clk);
          rst_n = 1'b1;
        end

        if (cycle < CYCLES / 2) begin
          req = N'($urandom());
        end else begin
          // all requesting: strict rotation
          req = '1;
        end
        accept = (cycle < CYCLES / 2) ? 1'($urandom_range(0, 3) != 0) : 1'b1;
        #0.5;

        // model: first requester at or after the pointer
        winner = -1;
        for (int k = 0; k < N; k++) begin
          if (winner < 0 && req[(pointer+k)%N]) winner = (pointer + k) % N;
        end
        check(grant_valid == (winner >= 0), "grant_valid");
        check($onehot0(grant), "grant not one-hot");
        if (winner >= 0) begin
          check(grant == N'(1) << winner, $sformatf(
                "N=%0d grant %b, expected requester %0d", N, grant, winner));
          check(int'(grant_index) == winner, "grant_index");
          if (accept) begin
            pointer = (winner + 1) % N;
            grants[winner]++;
          end
        end

        // bounded wait: a requester held high is served within N accepts
        for (int i = 0; i < N; i++) begin
          if (req[i] && accept && winner >= 0 && winner != i) begin
            waiting[i]++;
          end else if (!req[i] || winner == i) begin
            waiting[i] = 0;
          end
          check(waiting[i] < N, $sformatf("requester %0d starved", i));
        end
        @(negedge clk);
      end

      for (int i = 0; i < N; i++) begin
        check(grants[i] > CYCLES / (4 * N), $sformatf("requester %0d rarely served", i));
      end
      $display("N=%0d: %0d resets, grants per requester %p", N, resets, grants);
      done++;
    end
  end

  initial begin
    repeat (CYCLES + 100) @(posedge clk);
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
