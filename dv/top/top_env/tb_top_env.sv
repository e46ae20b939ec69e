// ============================================================================
// tb_top_env.sv : self-test of the top-level environment and model
// ============================================================================

// Small AXI4-Lite register file with random ready delays. Offset 0x3C
// answers SLVERR, so the driver's response check can be seen to work.
module tb_top_env_regs (
    gsb_axil_if bus,
    input logic rst_n
);
  logic [31:0] regs       [16];
  logic [ 3:0] wait_count;
  logic        aw_seen;
  logic        w_seen;
  logic [19:0] aw_addr;
  logic [31:0] w_data;

  always @(posedge bus.clk) begin
    if (!rst_n) begin
      bus.awready <= 1'b0;
      bus.wready  <= 1'b0;
      bus.bvalid  <= 1'b0;
      bus.arready <= 1'b0;
      bus.rvalid  <= 1'b0;
      aw_seen     <= 1'b0;
      w_seen      <= 1'b0;
      wait_count  <= '0;
    end else begin
      wait_count  <= wait_count + 4'd3;
      bus.awready <= !aw_seen && wait_count[1];
      bus.wready  <= !w_seen && wait_count[2];
      bus.arready <= !bus.rvalid && wait_count[0];
      if (bus.awvalid && bus.awready) begin
        aw_seen <= 1'b1;
        aw_addr <= bus.awaddr;
        bus.awready <= 1'b0;
      end
      if (bus.wvalid && bus.wready) begin
        w_seen <= 1'b1;
        w_data <= bus.wdata;
        bus.wready <= 1'b0;
      end
      if (aw_seen && w_seen && !bus.bvalid) begin
        if (aw_addr[5:2] != 4'hF) regs[aw_addr[5:2]] <= w_data;
        bus.bresp  <= (aw_addr[5:2] == 4'hF) ? 2'b10 : 2'b00;
        bus.bvalid <= 1'b1;
        aw_seen    <= 1'b0;
        w_seen     <= 1'b0;
      end
      if (bus.bvalid && bus.bready) bus.bvalid <= 1'b0;
      if (bus.arvalid && bus.arready) begin
        bus.rdata   <= (bus.araddr[5:2] == 4'hF) ? 32'h0 : regs[bus.araddr[5:2]];
        bus.rresp   <= (bus.araddr[5:2] == 4'hF) ? 2'b10 : 2'b00;
        bus.rvalid  <= 1'b1;
        bus.arready <= 1'b0;
      end
      if (bus.rvalid && bus.rready) bus.rvalid <= 1'b0;
    end
  end
endmodule

module tb_top_env;

  timeunit 1ns; timeprecision 1fs;

  import gsb_pkg::*;
  import gsb_tb_pkg::*;

  logic clk_core;
  logic clk_port;
  logic rst_n;
  int   errors;

  initial begin
    clk_core = 1'b0;
    forever #(CORE_HALF_FS * 1fs) clk_core = ~clk_core;
  end

  initial begin
    clk_port = 1'b0;
    forever #(1279872fs) clk_port = ~clk_port;
  end

  gsb_axil_if axil (.clk(clk_core));
  gsb_xgmii_if xgmii (.clk(clk_port));

  tb_top_env_regs u_regs (
      .bus  (axil),
      .rst_n(rst_n)
  );

  assign xgmii.rst_n = rst_n;
  assign xgmii.txd   = {8{XGMII_IDLE}};
  assign xgmii.txc   = 8'hFF;

  function automatic void fail(string msg);
    errors++;
    if (errors <= 30) $display("ERROR %s", msg);
  endfunction

  // --------------------------------------------------------------------------
  // Model functions against hand-computed values
  // --------------------------------------------------------------------------

  function automatic void check_functions(gsb_templates templates);
    hmap_t log_map = '{1'b0, 0, 0};
    hmap_t lin_map = '{1'b1, 0, 0};
    hmap_t off_map = '{1'b1, 4, 160};
    if (key_hash(64'd1, 0, 0, 0) != 64'hECC9_B65C_F5DA_EB5D) fail("key hash, first example");
    if (key_hash(
            64'h0123_4567_89AB_CDEF, 64'hFEDC_BA98_7654_3210, 64'hDEAD_BEEF, 64'h55AA
        ) != 64'h0EFD_0787_00E7_3049)
      fail("key hash, second example");

    // Log-linear: y < 16 is linear, then 16 sub-bins per octave
    if (hist_bin(log_map, 0) != 1) fail("log bin of 0");
    if (hist_bin(log_map, 15) != 16) fail("log bin of 15");
    if (hist_bin(log_map, 16) != 17) fail("log bin of 16");
    if (hist_bin(log_map, 31) != 32) fail("log bin of 31");
    if (hist_bin(log_map, 32) != 33) fail("log bin of 32");
    if (hist_bin(log_map, 1000) != 112) fail("log bin of 1000");
    if (hist_bin(log_map, -1) != 0) fail("log bin of -1");
    if (hist_bin(log_map, 32'h7FFF_FFFF) != 448) fail("log bin of the largest value");
    if (hist_bin(lin_map, 32'h7FFF_FFFF) != 511) fail("linear bin of the largest value");
    if (hist_bin(lin_map, 508) != 509) fail("linear bin of 508");
    if (hist_bin(lin_map, 509) != 510) fail("linear bin of 509");
    if (hist_bin(lin_map, 510) != 511) fail("linear bin of 510");
    if (hist_bin(off_map, 159) != 0) fail("offset bin below the offset");
    if (hist_bin(off_map, 160 + 16 * 7 + 15) != 8) fail("offset bin with shift");

    // Serial comparisons
    if (!not_after(16'hFFF0, 16'h0010, 16)) fail("serial compare across the wrap");
    if (not_after(16'h0010, 16'hFFF0, 16)) fail("serial compare backwards");
    if (!gen_is_older(254, 1) || gen_is_older(1, 1) || gen_is_older(2, 1)) fail("generation age");

    // FCS of every scapy template, and the key field where scapy put it
    foreach (templates.frames[i]) begin
      bytes_t           data = templates.build(i, 0);
      gsb_frame         f = new();
      logic     [159:0] rk;
      int               payload;
      foreach (data[b])
      if (data[b] != templates.frames[i][b]) begin
        fail($sformatf("template %s: FCS differs from scapy's", templates.names[i]));
        break;
      end
      f.data   = data;
      f.length = data.size();
      parse(f.data, (f.length < 128) ? f.length : 128, 5, rk, payload);
      if (templates.roles[i] == "tick" && payload + 4 != templates.number_offset[i])
        fail($sformatf(
             "template %s: payload at %0d, number at %0d",
             templates.names[i],
             payload,
             templates.number_offset[i]
             ));
      if (templates.roles[i] == "order" && payload + 2 != templates.number_offset[i])
        fail($sformatf(
             "template %s: payload at %0d, number at %0d",
             templates.names[i],
             payload,
             templates.number_offset[i]
             ));
      if (rk[130:128] != 3'd5) fail("receive port in the rule key");
      if (templates.names[i] == "tick_v4" &&
          (rk[95:80] != 16'd30001 || rk[119:112] != 8'd17 || rk[121:120] != 2'd1 || !rk[122] ||
           rk[31:0] != 32'h0A01_0001 || rk[63:32] != 32'hEF01_0101 || rk[144]))
        fail("tick_v4 rule key");
      if (templates.names[i] == "tick_v4_qinq" &&
          (!rk[144] || rk[143:132] != 12'd201 || !rk[157] || rk[156:145] != 12'd102 ||
           rk[111:96] != 16'h0800))
        fail("tick_v4_qinq rule key");
      if (templates.names[i] == "order_v6" &&
          (rk[121:120] != 2'd2 || rk[119:112] != 8'd6 || rk[95:80] != 16'd9001 || payload != 22 + 40 + 20))
        fail("order_v6 rule key");
      if (templates.names[i] == "order_v4_opts" && payload != 14 + 20 + 32)
        fail("order_v4_opts payload");
      if (templates.names[i] == "other_arp" && (rk[121:120] != 0 || payload != 14))
        fail("other_arp rule key");
    end
  endfunction

  // Key of a tick and an order for the same message number
  function automatic void check_classify(gsb_templates templates);
    gsb_settings         s = new();
    logic        [159:0] value = '0;
    logic        [159:0] mask = '0;
    gsb_frame            tick = new();
    gsb_frame            order = new();
    gsb_frame            runt = new();
    mask[95:80] = '1;
    mask[119:112] = '1;
    value[95:80] = 16'd30001;
    value[119:112] = 8'd17;
    s.rules[0] = '{value, mask, 1'b1, 1, 3, 1};
    value[95:80] = 16'd9001;
    value[119:112] = 8'd6;
    s.rules[1] = '{value, mask, 1'b1, 2, 3, 2};
    s.fields[1][0] = '{4, 4, 64'hFFFF_FFFF};
    s.fields[2][0] = '{2, 4, 64'hFFFF_FFFF};
    tick.data = templates.build(templates.find("tick_v6"), 32'h1234_5678);
    tick.length = tick.data.size();
    order.data = templates.build(templates.find("order_v4_opts"), 32'h1234_5678);
    order.length = order.data.size();
    classify(s, tick);
    classify(s, order);
    if (tick.role != 1 || tick.group != 3 || tick.key != key_hash(64'h1234_5678, 0, 0, 0))
      fail("tick classification");
    if (order.role != 2 || order.group != 3 || order.key != tick.key) fail("order classification");
    s.fields[2][1] = '{120, 8, '1};
    classify(s, order);
    if (order.role != 0 || !order.demoted) fail("field past the window is not demoted");
    runt.data = templates.build(templates.find("tick_v4"), 7);
    runt.length = 52;
    s.fields[1][0] = '{10, 4, 64'hFFFF_FFFF};
    classify(s, runt);
    if (!runt.demoted) fail("field past L-4 is not demoted");
  endfunction

  // --------------------------------------------------------------------------
  // PCS model against an XGMII decoder
  // --------------------------------------------------------------------------

  gsb_pcs pcs;
  int     decoded;

  task automatic decode();
    logic    [8:0] bytes        [$];
    int            gap = 100;
    bit            in_frame = 0;
    int            index = 0;
    realtime       start_edge;
    int            start_lane;
    forever begin
      @(posedge clk_port);
      for (int lane = 0; lane < 8; lane++) begin
        logic       c = xgmii.rxc[lane];
        logic [7:0] d = xgmii.rxd[8*lane+:8];
        if (!in_frame) begin
          if (c && d == XGMII_START) begin
            if (gap < 12) fail($sformatf("gap of %0d bytes before frame %0d", gap, decoded));
            in_frame = 1;
            bytes.delete();
            start_edge = $realtime;
            start_lane = lane;
          end else begin
            if (!(c && (d == XGMII_IDLE || d == XGMII_TERM))) fail("data between frames");
            gap++;
          end
        end else if (c && d == XGMII_TERM) begin
          gsb_frame f = pcs.sent_frames[decoded];
          in_frame = 0;
          gap = 1;
          if (f.sof_edge != start_edge || f.lane != start_lane)
            fail($sformatf(
                 "frame %0d: start at %.3f lane %0d, model %.3f lane %0d",
                 decoded,
                 start_edge,
                 start_lane,
                 f.sof_edge,
                 f.lane
                 ));
          if (bytes.size() != f.length + 7)
            fail($sformatf("frame %0d: %0d bytes", decoded, bytes.size()));
          for (int i = 0; i < 7; i++)
          if (bytes[i] != ((i < 6) ? {1'b0, PREAMBLE} : {1'b0, SFD})) fail("preamble");
          for (int i = 0; i < f.length && i + 7 < bytes.size(); i++) begin
            logic [8:0] expected = {1'b0, f.data[i]};
            if (f.err == ERR_CODE && i == 72) expected = {1'b1, XGMII_ERROR};
            if (bytes[i+7] != expected) begin
              fail($sformatf("frame %0d byte %0d", decoded, i));
              break;
            end
          end
          if (f.err == ERR_NONE && crc32(f.data, f.length) != 32'h2144_DF1C) fail("frame residue");
          if (f.arrival > start_edge + start_lane * 0.32 + 0.01)
            fail("frame started before its arrival");
          decoded++;
        end else begin
          bytes.push_back({c, d});
        end
      end
    end
  endtask

  task automatic check_pcs(gsb_templates templates);
    realtime t0;
    pcs = new(xgmii, 0, 2.0 * 1.279872);
    fork
      pcs.run();
      decode();
    join_none
    repeat (4) @(posedge clk_port);
    t0 = $realtime;
    for (int i = 0; i < 60; i++) begin
      gsb_frame f = new();
      int       index = $urandom_range(0, templates.frames.size() - 1);
      f.data = templates.build(index, i);
      f.length = f.data.size();
      f.err = (i % 7 == 3 && f.length >= 100) ? ERR_CODE : ERR_NONE;
      f.gap = 12 + $urandom_range(0, 9);
      f.arrival = (i % 3 == 0) ? t0 + i * 200.0 + real'($urandom_range(0, 50)) / 7.0 : 0.0;
      pcs.push(f);
    end
    while (pcs.busy()) @(posedge clk_port);
    repeat (10) @(posedge clk_port);
    if (decoded != 60) fail($sformatf("decoded %0d of 60 frames", decoded));
  endtask

  // --------------------------------------------------------------------------
  // AXI4-Lite driver against the register file
  // --------------------------------------------------------------------------

  task automatic check_axil();
    gsb_axil        bus = new(axil);
    logic    [31:0] value;
    logic    [ 1:0] resp;
    logic    [31:0] expected        [15];
    bus.init();
    @(posedge clk_core);
    for (int i = 0; i < 15; i++) begin
      expected[i] = $urandom();
      bus.wr(20'h40000 + 20'(4 * i), expected[i]);
    end
    for (int i = 14; i >= 0; i--) begin
      bus.rd(20'h40000 + 20'(4 * i), value);
      if (value != expected[i])
        fail($sformatf("register %0d: 0x%08h, wrote 0x%08h", i, value, expected[i]));
    end
    bus.write(20'h4003C, 32'h1, resp);
    if (resp != RESP_SLVERR) fail("SLVERR write not seen");
    bus.read(20'h4003C, value, resp);
    if (resp != RESP_SLVERR) fail("SLVERR read not seen");
    if (bus.errors != 0) fail("driver reported errors on OKAY accesses");
    fork
      bus.wr(20'h40004, 32'h5555_AAAA);
      bus.rd(20'h40008, value);
    join
    if (value != expected[2]) fail("read beside a write");
  endtask

  initial begin
    gsb_templates templates = new();
    rst_n = 1'b0;
    xgmii.rxd = {8{XGMII_IDLE}};
    xgmii.rxc = 8'hFF;
    if (templates.load("dv/tests/cases/frames.txt") == 0) $fatal(1, "frame templates not found");
    check_functions(templates);
    check_classify(templates);
    repeat (5) @(posedge clk_core);
    rst_n = 1'b1;
    fork
      check_axil();
      check_pcs(templates);
    join
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED: %0d errors", errors);
    $finish;
  end

  initial begin
    #200us;
    $fatal(1, "watchdog: environment self-test did not finish");
  end

endmodule
