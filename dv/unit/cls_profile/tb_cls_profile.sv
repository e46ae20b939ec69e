// ============================================================================
// tb_cls_profile.sv : profile field ranges, demotion and key hash
// ============================================================================

module tb_cls_profile (
    input bit enable
);
  import gsb_pkg::*;
  import tb_cls_model_pkg::*;

  typedef struct {
    int  tcp_doff;   // 0 for UDP
    int  tags;
    int  ihl;
    int  length;
    int  role;
    int  offset[4];
    int  size[4];
    bit  demote;     // expected from the register description
  } case_t;

  case_t cases[16];

  function automatic void set_case(input int i, input int tcp_doff, input int tags,
                                   input int length, input int role, input int offset0,
                                   input int size0, input bit demote);
    cases[i].tcp_doff = tcp_doff;
    cases[i].tags     = tags;
    cases[i].ihl      = 5;
    cases[i].length   = length;
    cases[i].role     = role;
    cases[i].demote   = demote;
    for (int f = 0; f < 4; f++) begin
      cases[i].offset[f] = 0;
      cases[i].size[f]   = 0;
    end
    cases[i].offset[0] = offset0;
    cases[i].size[0]   = size0;
  endfunction

  // Payload offsets: UDP untagged 42, two tags 50, TCP with DO 15 untagged 94,
  // and TCP with DO 15 behind two tags and IHL 15 at 142, past the window
  initial begin
    set_case(0, 0, 0, 300, ROLE_TICK, 78, 8, 0);  // ends at window byte 128
    set_case(1, 0, 0, 300, ROLE_TICK, 79, 8, 1);  // one byte past the window
    set_case(2, 0, 0, 100, ROLE_TICK, 50, 4, 0);  // ends at L - 4
    set_case(3, 0, 0, 100, ROLE_ORDER, 51, 4, 1);  // one byte into the FCS
    set_case(4, 0, 0, 300, ROLE_TICK, 127, 0, 0);  // unused fields
    set_case(5, 0, 0, 300, ROLE_TICK, 3, 12, 0);  // size 12 acts as 8
    set_case(6, 0, 0, 300, ROLE_TICK, 127, 1, 1);  // starts past the window
    set_case(7, 0, 0, 300, ROLE_PROBE, 100, 8, 0);  // probes are never demoted
    set_case(8, 0, 0, 300, ROLE_TICK, 0, 1, 0);  // four fields of mixed sizes
    cases[8].offset = '{0, 5, 17, 40};
    cases[8].size   = '{1, 2, 3, 5};
    set_case(9, 15, 0, 300, ROLE_TICK, 30, 4, 0);  // TCP, ends at byte 128
    set_case(10, 15, 0, 300, ROLE_ORDER, 31, 4, 1);  // TCP, one byte past
    set_case(11, 0, 0, 64, ROLE_TICK, 14, 4, 0);  // minimum frame, ends at L - 4
    set_case(12, 0, 0, 64, ROLE_TICK, 15, 4, 1);  // minimum frame, one byte past
    set_case(13, 0, 2, 300, ROLE_ORDER, 70, 8, 0);  // two tags, ends at byte 128
    set_case(14, 6, 1, 128, ROLE_ORDER, 38, 8, 0);  // frame of exactly 128 bytes
    set_case(15, 15, 2, 300, ROLE_ORDER, 127, 8, 1);  // payload past the window
    cases[15].ihl = 15;
  end

  // Known answers computed outside the testbench from the document
  task automatic check_hash_vectors();
    bit [63:0] k;
    k = hash(64'h1, 64'h0, 64'h0, 64'h0);
    if (k != 64'hECC9B65CF5DAEB5D) u_env.fail($sformatf("model hash vector 1 gives %h", k));
    k = hash(64'h0, 64'h1, 64'h0, 64'h0);
    if (k != 64'hA50CF5DAEAE8F566) u_env.fail($sformatf("model hash vector 2 gives %h", k));
    k = hash(64'h0123456789ABCDEF, 64'hFEDCBA9876543210, 64'hDEADBEEF, 64'h55AA);
    if (k != 64'h0EFD078700E73049) u_env.fail($sformatf("model hash vector 3 gives %h", k));
  endtask

  initial begin
    rule_t         r;
    profile_t      pf;
    frame_spec_t   s;
    window_bytes_t b;
    int            expected_demotes;
    int            value;
    int            frames_per_case;
    wait (enable);

    if (!$value$plusargs("frames=%d", frames_per_case)) frames_per_case = 40;
    begin
      int seed;
      if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    end
    u_env.start();
    u_env.exact_latency = 1;
    check_hash_vectors();

    for (int i = 0; i < 16; i++) begin
      r.value = '0;
      r.mask = '0;
      r.value[95:80] = 16'(i);
      r.mask[95:80] = '1;
      r.value[122] = 1'b1;
      r.mask[122] = 1'b1;
      r.valid = 1;
      r.role = cases[i].role;
      r.group = i;
      r.profile = i;
      u_env.write_rule(i, r);
      for (int f = 0; f < 4; f++) begin
        pf.field[f].offset = cases[i].offset[f];
        pf.field[f].size   = cases[i].size[f];
        pf.field[f].mask   = (f == 1) ? 64'h00FF_F0F0_FFFF_0F0F : '1;
      end
      u_env.write_profile(i, pf);
    end
    // Readback of one profile field
    u_env.reg_read('hC000 + 8 * 'h40 + 3 * 'h10, value);
    if (value != ((5 << 8) | 40)) u_env.fail($sformatf("profile field readback 0x%0h", value));
    u_env.commit_and_wait();

    // Frames, the model and the expected demotions must agree
    expected_demotes = 0;
    for (int n = 0; n < frames_per_case; n++) begin
      for (int i = 0; i < 16; i++) begin
        int port;
        s = random_spec();
        s.tags = cases[i].tags;
        s.l3 = 4;
        s.ihl = cases[i].ihl;
        s.fragment = 0;
        s.proto = (cases[i].tcp_doff != 0) ? 6 : 17;
        s.doff = cases[i].tcp_doff;
        s.dport = i;
        s.length = cases[i].length;
        build(s, b);
        port = $urandom % u_env.NP;
        u_env.push_frame(port, b, s.length);
        if (cases[i].demote) expected_demotes++;
        repeat ($urandom % 3) @(negedge u_env.clk);
      end
    end
    u_env.drain();
    if (u_env.count_demote != expected_demotes)
      u_env.fail(
          $sformatf(
          "model demoted %0d frames, the cases give %0d", u_env.count_demote, expected_demotes));
    if (u_env.count_role[ROLE_PROBE] != frames_per_case) u_env.fail("probe frames were demoted");
    u_env.check_counters();
    u_env.finish();
  end

  initial begin
    wait (enable);
    repeat (200000) @(posedge u_env.clk);
    $display("TEST FAILED");
    $fatal(1, "watchdog");
  end

endmodule
