// ============================================================================
// tb_cls_parse.sv : parser directed and random frames against the model
// ============================================================================

module tb_cls_parse;
  import gsb_pkg::*;
  import gsb_cls_pkg::*;
  import tb_cls_model_pkg::*;

  localparam int WATCHDOG = 200000;

  logic                          clk = 1'b0;
  logic                          rst_n = 1'b0;
  logic                          in_valid;
  cls_meta_t                     in_meta;
  logic          [    WIN_W-1:0] in_data;
  logic          [WIN_CNT_W-1:0] in_bytes;
  logic                          out_valid;
  cls_meta_t                     out_meta;
  logic          [    WIN_W-1:0] out_data;
  cls_rule_key_t                 out_key;
  logic          [ OFFSET_W-1:0] out_payload;

  always #1 clk = !clk;

  gsb_cls_parse u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (in_valid),
      .in_meta    (in_meta),
      .in_data    (in_data),
      .in_bytes   (in_bytes),
      .out_valid  (out_valid),
      .out_meta   (out_meta),
      .out_data   (out_data),
      .out_key    (out_key),
      .out_payload(out_payload)
  );

  // --------------------------------------------------------------------------
  // Expected results
  // --------------------------------------------------------------------------
  typedef struct {
    parse_t        p;
    window_bytes_t b;
    int            nbytes;
    int            port;
    string         name;
  } expect_t;

  expect_t expected     [ $];
  int      checked;
  int      errors;
  int      seen_tags    [ 3];
  int      seen_l3      [ 3];
  int      seen_tcp_doff[16];

  always @(posedge clk) begin
    if (rst_n && out_valid) begin
      expect_t e;
      bit [31:0] seq;
      if (expected.size() == 0) begin
        $display("unexpected output");
        errors++;
      end else begin
        e = expected.pop_front();
        if (out_key != e.p.key || int'(out_payload) != e.p.payload) begin
          $display("MISMATCH %s: key %h exp %h payload %0d exp %0d", e.name, out_key, e.p.key,
                   out_payload, e.p.payload);
          errors++;
        end
        for (int i = 0; i < 128; i++) if (i >= e.nbytes) e.b[i] = 0;
        seq = {e.b[16], e.b[17], e.b[18], e.b[19]};
        if (out_meta.probe.stream != e.b[14][2:0] || out_meta.probe.seq != seq ||
            out_meta.probe.tx_ts.u != {16'd0, e.b[20], e.b[21], e.b[22], e.b[23], e.b[24],
                                       e.b[25], e.b[26], e.b[27]} ||
            out_meta.probe.tx_ts.epoch != e.b[15][2:1] || out_meta.probe.tx_ts.locked != e.b[15][0]) begin
          $display("MISMATCH %s: probe header", e.name);
          errors++;
        end
        if (int'(out_meta.port) != e.port) begin
          $display("MISMATCH %s: port", e.name);
          errors++;
        end
        seen_tags[int'(e.p.key[144])+int'(e.p.key[157])]++;
        seen_l3[e.p.l3_type]++;
        checked++;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Stimulus
  // --------------------------------------------------------------------------
  task automatic send(input window_bytes_t b, input int length, input string name);
    expect_t               e;
    logic      [WIN_W-1:0] data;
    cls_meta_t             meta;
    e.nbytes = (length < 128) ? length : 128;
    e.port   = $urandom % 8;
    e.b      = b;
    e.name   = name;
    e.p      = parse(b, e.nbytes, e.port);
    expected.push_back(e);
    meta        = '0;
    meta.port   = PORT_W'(e.port);
    meta.tag    = TAG_W'($urandom);
    meta.ended  = (length <= 128);
    meta.length = LEN_W'(length);
    for (int i = 0; i < 128; i++) data[8*i+:8] = b[i];
    in_valid = 1'b1;
    in_meta  = meta;
    in_data  = data;
    in_bytes = WIN_CNT_W'(e.nbytes);
    @(negedge clk);
    in_valid = 1'b0;
  endtask

  function automatic frame_spec_t base_spec();
    frame_spec_t s;
    s = random_spec();
    s.tags = 0;
    s.l3 = 4;
    s.ihl = 5;
    s.fragment = 0;
    s.proto = 17;
    s.doff = 5;
    s.length = 200;
    return s;
  endfunction

  initial begin
    frame_spec_t   s;
    window_bytes_t b;
    int            count;

    if (!$value$plusargs("count=%d", count)) count = 20000;
    in_valid = 1'b0;
    in_meta  = '0;
    in_data  = '0;
    in_bytes = '0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);
    @(negedge clk);

    // VLAN combinations
    for (int tags = 0; tags < 3; tags++) begin
      for (int c = 0; c < 4; c++) begin
        s = base_spec();
        s.tags = tags;
        s.tpid[0] = c[0] ? 16'h88A8 : 16'h8100;
        s.tpid[1] = c[1] ? 16'h88A8 : 16'h8100;
        build(s, b);
        send(b, s.length, $sformatf("tags %0d combination %0d", tags, c));
      end
    end

    // Third tag taken as the EtherType
    s = base_spec();
    s.tags = 2;
    build(s, b);
    b[20] = 8'h81;
    b[21] = 8'h00;
    send(b, s.length, "three tags");

    // IPv4 header lengths, fragments and bad headers
    for (int ihl = 0; ihl < 16; ihl++) begin
      for (int tags = 0; tags < 3; tags++) begin
        s = base_spec();
        s.tags = tags;
        s.ihl = ihl;
        s.l3 = (ihl < 5) ? 5 : 4;
        build(s, b);
        send(b, s.length, $sformatf("ipv4 ihl %0d tags %0d", ihl, tags));
      end
    end
    s = base_spec();
    s.fragment = 1;
    build(s, b);
    send(b, s.length, "ipv4 fragment");

    // TCP data offsets over IPv4 and IPv6
    for (int doff = 0; doff < 16; doff++) begin
      for (int v = 0; v < 2; v++) begin
        s = base_spec();
        s.proto = 6;
        s.doff = doff;
        s.l3 = v ? 6 : 4;
        s.tags = $urandom % 3;
        build(s, b);
        send(b, s.length, $sformatf("tcp doff %0d ipv%0d", doff, v ? 6 : 4));
      end
    end

    // IPv6 UDP, IPv6 other protocol, non-IP, probe EtherType
    s = base_spec();
    s.l3 = 6;
    build(s, b);
    send(b, s.length, "ipv6 udp");
    s.proto = 58;
    build(s, b);
    send(b, s.length, "ipv6 icmp");
    s = base_spec();
    s.l3 = 0;
    s.ethertype = 16'h88B5;
    build(s, b);
    send(b, 64, "probe");
    s.ethertype = 16'h0806;
    build(s, b);
    send(b, 64, "arp");
    s = base_spec();
    s.l3 = 5;
    s.ihl = 5;
    build(s, b);
    b[14] = 8'h65;
    send(b, s.length, "ipv4 EtherType with version 6");

    // Short windows cut the headers
    for (int len = 1; len <= 70; len++) begin
      s = base_spec();
      s.l3 = (len % 2) ? 6 : 4;
      s.proto = (len % 3) ? 6 : 17;
      s.tags = len % 3;
      build(s, b);
      send(b, len, $sformatf("short %0d", len));
    end

    // Random frames, some back to back
    for (int n = 0; n < count; n++) begin
      s = random_spec();
      build(s, b);
      send(b, s.length, $sformatf("random %0d", n));
      if ($urandom % 4 == 0) @(negedge clk);
    end

    repeat (10) @(posedge clk);
    if (expected.size() != 0) begin
      $display("%0d results missing", expected.size());
      errors++;
    end
    for (int i = 0; i < 3; i++) begin
      if (seen_tags[i] == 0 || seen_l3[i] == 0) begin
        $display("coverage hole: tags %0d l3 %0d", i, i);
        errors++;
      end
    end
    $display("checked %0d windows", checked);
    if (errors != 0 || checked < count) begin
      $display("TEST FAILED");
      $fatal(1, "%0d errors", errors);
    end
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("TEST FAILED");
    $fatal(1, "watchdog");
  end

endmodule
