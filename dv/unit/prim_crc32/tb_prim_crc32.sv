// ============================================================================
// tb_prim_crc32.sv : CRC-32 against known vectors and a bit-serial model
// ============================================================================

module tb_prim_crc32;

  timeunit 1ns; timeprecision 1ps;

  localparam logic [31:0] POLY_REFLECTED = 32'hEDB8_8320;
  localparam logic [31:0] RESIDUE = 32'hDEBB_20E3;
  localparam int RANDOM_FRAMES = 3000;
  localparam int LATENCY = 2;
  localparam int WATCHDOG_CYCLES = 2_000_000;

  // Known values, from an independent CRC-32 implementation
  localparam logic [31:0] CHECK_123456789 = 32'hCBF4_3926;
  localparam logic [31:0] ARP_FCS = 32'hEA9C_6A69;

  typedef byte unsigned frame_t[$];

  logic          clk = 1'b0;
  logic          rst_n = 1'b0;
  logic          in_valid = 1'b0;
  logic          in_sof = 1'b0;
  logic   [63:0] in_data = '0;
  logic   [ 3:0] in_bytes = 4'd8;
  logic          out_valid;
  logic   [31:0] out_crc;
  logic          out_residue_ok;
  int            errors = 0;
  longint        cycle = 0;
  int            tails_seen      [9];

  always #1.0 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  gsb_crc32 u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .in_valid      (in_valid),
      .in_sof        (in_sof),
      .in_data       (in_data),
      .in_bytes      (in_bytes),
      .out_valid     (out_valid),
      .out_crc       (out_crc),
      .out_residue_ok(out_residue_ok)
  );

  // --------------------------------------------------------------------------
  // Bit-serial reference
  // --------------------------------------------------------------------------
  function automatic logic [31:0] serial_update(logic [31:0] state, byte unsigned value);
    logic feedback;
    for (int i = 0; i < 8; i++) begin
      feedback = state[0] ^ value[i];
      state    = state >> 1;
      if (feedback) state = state ^ POLY_REFLECTED;
    end
    return state;
  endfunction

  function automatic logic [31:0] serial_fcs(frame_t frame);
    logic [31:0] state = '1;
    foreach (frame[i]) state = serial_update(state, frame[i]);
    return ~state;
  endfunction

  task automatic check(input bit condition, input string what);
    if (!condition) begin
      errors++;
      if (errors < 20) $display("ERROR at %0t: %s", $time, what);
    end
  endtask

  // --------------------------------------------------------------------------
  // Driver and scoreboard
  // --------------------------------------------------------------------------
  typedef struct {
    longint      cycle;
    logic [31:0] crc;
    bit          residue_ok;
    bit          check_residue;
    bit          expect_residue;
  } expected_t;

  expected_t expected[$];

  // Sends a frame cut into words of the given sizes (zero means 8 bytes each,
  // then the tail). Bytes above the valid count carry garbage.
  task automatic send_frame(frame_t frame, bit has_fcs, bit good_fcs, int first_word_bytes,
                            int idle_pct, int max_words = 0);
    logic      [31:0] state = '1;
    int               position = 0;
    int               words = 0;
    int               count;
    expected_t        item;
    while (position < frame.size() && (max_words == 0 || words < max_words)) begin
      words++;
      count = (position == 0 && first_word_bytes > 0) ? first_word_bytes : 8;
      if (count > frame.size() - position) count = frame.size() - position;
      while ($urandom_range(
          0, 99
      ) < idle_pct) begin
        in_valid = 1'b0;
        in_data  = {$urandom(), $urandom()};
        in_sof   = 1'($urandom_range(0, 1));
        @(negedge clk);
      end
      in_valid = 1'b1;
      in_sof   = (position == 0);
      in_bytes = 4'(count);
      in_data  = {$urandom(), $urandom()};
      for (int b = 0; b < count; b++) begin
        in_data[8*b+:8] = frame[position+b];
        state = serial_update(state, frame[position+b]);
      end
      position += count;
      item.cycle = cycle + longint'(LATENCY);
      item.crc = ~state;
      item.residue_ok = (state == RESIDUE);
      item.check_residue = has_fcs && (position == frame.size());
      item.expect_residue = good_fcs;
      expected.push_back(item);
      if (position == frame.size()) tails_seen[count]++;
      @(negedge clk);
    end
    in_valid = 1'b0;
  endtask

  always @(posedge clk) begin
    expected_t item;
    if (rst_n && out_valid) begin
      if (expected.size() == 0) begin
        check(1'b0, "output without input");
      end else begin
        item = expected.pop_front();
        check(cycle == item.cycle, $sformatf("output in cycle %0d, expected %0d", cycle, item.cycle
              ));
        check(out_crc == item.crc, $sformatf("crc %08h, expected %08h", out_crc, item.crc));
        check(out_residue_ok == item.residue_ok, "residue flag disagrees with the model");
        if (item.check_residue) begin
          check(out_residue_ok == item.expect_residue, "FCS verdict wrong");
        end
      end
    end
  end

  function automatic frame_t with_fcs(frame_t frame, logic [31:0] fcs);
    frame_t result = frame;
    for (int i = 0; i < 4; i++) result.push_back(fcs[8*i+:8]);
    return result;
  endfunction

  // --------------------------------------------------------------------------
  // Stimulus
  // --------------------------------------------------------------------------
  initial begin
    automatic frame_t        text;
    automatic frame_t        arp;
    automatic frame_t        frame;
    automatic logic   [31:0] fcs;
    automatic string         digits = "123456789";

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    // check value of "123456789", every first-word size
    foreach (digits[i]) text.push_back(digits[i]);
    check(serial_fcs(text) == CHECK_123456789, "bit-serial model fails the check value");
    for (int first = 1; first <= 8; first++) begin
      send_frame(text, 1'b0, 1'b0, first, 0);
      repeat (LATENCY) @(negedge clk);
      check(out_crc == CHECK_123456789, $sformatf("123456789 split %0d gives %08h", first, out_crc
            ));
    end

    // broadcast ARP request, 60 bytes and FCS, every tail length by prefixes
    arp = '{
        8'hFF,
        8'hFF,
        8'hFF,
        8'hFF,
        8'hFF,
        8'hFF,
        8'h00,
        8'h20,
        8'hAF,
        8'hB7,
        8'h80,
        8'hB8,
        8'h08,
        8'h06,
        8'h00,
        8'h01,
        8'h08,
        8'h00,
        8'h06,
        8'h04,
        8'h00,
        8'h01,
        8'h00,
        8'h20,
        8'hAF,
        8'hB7,
        8'h80,
        8'hB8,
        8'hC0,
        8'hA8,
        8'h00,
        8'h01,
        8'h00,
        8'h00,
        8'h00,
        8'h00,
        8'h00,
        8'h00,
        8'hC0,
        8'hA8,
        8'h00,
        8'h02
    };
    while (arp.size() < 60) arp.push_back(8'h00);
    check(serial_fcs(arp) == ARP_FCS, "bit-serial model disagrees with the ARP FCS");
    frame = with_fcs(arp, ARP_FCS);
    for (int first = 1; first <= 8; first++) begin
      send_frame(frame, 1'b1, 1'b1, first, 0);
      repeat (LATENCY) @(negedge clk);
      check(out_residue_ok, $sformatf("ARP frame split %0d fails the FCS check", first));
    end

    // random frames, back to back and with gaps, some with a corrupted FCS
    for (int n = 0; n < RANDOM_FRAMES; n++) begin
      automatic bit good;
      frame.delete();
      repeat ($urandom_range(60, 300)) frame.push_back(8'($urandom()));
      fcs  = serial_fcs(frame);
      good = ($urandom_range(0, 3) != 0);
      if (!good) fcs[$urandom_range(0, 31)] ^= 1'b1;
      send_frame(with_fcs(frame, fcs), 1'b1, good, 0, (n % 3 == 0) ? 0 : 20);
    end

    // reset in the middle of a frame, then a frame in the first cycle after it
    frame.delete();
    repeat (100) frame.push_back(8'($urandom()));
    send_frame(frame, 1'b0, 1'b0, 0, 0, 4);
    in_valid = 1'b1;
    #0.5;
    rst_n = 1'b0;
    expected.delete();
    @(negedge clk);
    check(!out_valid, "output during reset");
    rst_n = 1'b1;
    send_frame(with_fcs(arp, ARP_FCS), 1'b1, 1'b1, 0, 0);
    repeat (LATENCY) @(negedge clk);
    check(out_residue_ok, "frame after reset fails the FCS check");

    repeat (LATENCY + 2) @(negedge clk);
    check(expected.size() == 0, "outputs missing");
    for (int t = 1; t <= 8; t++) begin
      check(tails_seen[t] > 0, $sformatf("tail length %0d never sent", t));
    end
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED with %0d errors", errors);
      $fatal(1);
    end
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("TEST FAILED watchdog expired");
    $fatal(1);
  end

endmodule
