// ============================================================================
// tb_cls_env.sv : classifier testbench environment, drivers and checkers
// ============================================================================

module tb_cls_env;
  import gsb_pkg::*;
  import tb_cls_model_pkg::*;

`ifdef CLS_FULL
  localparam gsb_cfg_t CFG = GSB_CFG_FULL;
`else
  localparam gsb_cfg_t CFG = GSB_CFG_SMALL;
`endif
  localparam int NP = CFG.num_ports;
  localparam int NR = CFG.num_rules;
  localparam logic [19:0] BASE = 20'h30000;
  localparam int DESC_LATENCY = 13;

  // --------------------------------------------------------------------------
  // Clock, reset and DUT
  // --------------------------------------------------------------------------
  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;

  always #1 clk = !clk;
  always @(posedge clk) cycle <= cycle + 1;

  gsb_reg_req_t                 reg_req;
  gsb_reg_rsp_t                 reg_rsp;
  gsb_commit_t                  commit;
  logic                         barrier_done;
  logic                         win_valid     [NP];
  gsb_window_t                  win           [NP];
  logic                         win_ready     [NP];
  logic                         vrd_valid     [NP];
  gsb_verdict_t                 vrd           [NP];
  logic                         vrd_ready     [NP];
  logic         [       NP-1:0] port_in_reset;
  logic         [       NP-1:0] port_unsynced;
  logic                         cdesc_valid;
  gsb_desc_t                    cdesc;
  logic                         cdesc_ready;
  logic                         cvrd_valid;
  gsb_verdict_t                 cvrd;
  logic                         cvrd_ready;
  logic                         pdesc_valid;
  gsb_desc_t                    pdesc;
  logic                         pdesc_ready;
  logic                         pvrd_valid;
  gsb_verdict_t                 pvrd;
  logic                         pvrd_ready;
  logic         [NUM_SLOTS-1:0] busy_slot;
  gsb_irq_src_t                 irq_src;

  gsb_classifier #(
      .CFG      (CFG),
      .reg_req_t(gsb_reg_req_t),
      .reg_rsp_t(gsb_reg_rsp_t)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .reg_req      (reg_req),
      .reg_rsp      (reg_rsp),
      .commit       (commit),
      .barrier_done (barrier_done),
      .win_valid    (win_valid),
      .win          (win),
      .win_ready    (win_ready),
      .vrd_valid    (vrd_valid),
      .vrd          (vrd),
      .vrd_ready    (vrd_ready),
      .port_in_reset(port_in_reset),
      .port_unsynced(port_unsynced),
      .cdesc_valid  (cdesc_valid),
      .cdesc        (cdesc),
      .cdesc_ready  (cdesc_ready),
      .cvrd_valid   (cvrd_valid),
      .cvrd         (cvrd),
      .cvrd_ready   (cvrd_ready),
      .pdesc_valid  (pdesc_valid),
      .pdesc        (pdesc),
      .pdesc_ready  (pdesc_ready),
      .pvrd_valid   (pvrd_valid),
      .pvrd         (pvrd),
      .pvrd_ready   (pvrd_ready),
      .busy_slot    (busy_slot),
      .irq_src      (irq_src)
  );

  // --------------------------------------------------------------------------
  // Knobs, set by the test
  // --------------------------------------------------------------------------
  int       traffic_pct = 0;  // chance per cycle that a port queues a random frame
  int       present_pct = 100;  // chance per cycle that a port offers its next window
  int       vrd_delay_max = 20;  // cycles from window acceptance to verdict offer
  int       cdesc_pct = 100;  // ready probabilities of the consumers
  int       cvrd_pct = 100;
  int       pdesc_pct = 100;
  int       pvrd_pct = 100;
  int       marker_delay = 40;  // cycles from commit to a port's marker, at most
  int       marker_min = 0;  // and at least
  bit       exact_latency = 0;  // consumers always ready, latency checked exactly

  // --------------------------------------------------------------------------
  // Model state
  // --------------------------------------------------------------------------
  rule_t    shadow_rules                                                              [MAX_RULES];
  rule_t    active_rules                                                              [MAX_RULES];
  profile_t shadow_prof                                                               [ PROFILES];
  profile_t active_prof                                                               [ PROFILES];

  typedef struct {
    gsb_window_t   w;
    window_bytes_t b;
  } item_t;

  typedef struct {
    gsb_verdict_t v;
    longint       due;
  } pending_vrd_t;

  typedef struct {
    int             port;
    int             tag;
    int             role;
    int             rule;
    int             group;
    bit [63:0]      key;
    gsb_ts_t        ts;
    int             gen;
    gsb_probe_hdr_t probe;
    longint         seq;
    longint         accepted;
  } exp_desc_t;

  item_t                 win_q                [       NP] [  $];
  pending_vrd_t          vrd_q                [       NP] [  $];
  exp_desc_t             exp_c                [        $];
  exp_desc_t             exp_p                [        $];
  gsb_verdict_t          exp_cv               [       NP] [  $];
  gsb_verdict_t          exp_pv               [       NP] [  $];
  int                    frame_role           [       NP] [256];
  longint                desc_cycle           [       NP] [256];
  int                    port_gen             [       NP];
  int                    port_tag             [       NP];
  int                    outstanding          [       NP];
  bit                    resume_wait          [       NP];
  bit                    reset_seen           [       NP];
  bit                    flush_wait_c         [       NP];
  bit                    flush_wait_p         [       NP];
  longint                flush_limit          [       NP];
  int                    mark_gen             [       NP] [  $];
  longint                mark_due             [       NP] [  $];
  bit                    early_marker         [       NP];
  longint                accept_seq = 0;
  longint                last_seq             [       NP];

  bit                    tb_pending = 0;
  int                    tb_gen = 0;
  int                    active_gen = 0;
  int                    pend_gen             [        $];
  bit           [NP-1:0] pend_seen            [        $];
  int                    commit_count = 0;
  longint                last_arrival = 0;

  int                    errors = 0;
  int                    count_role           [        4];
  int                    count_miss = 0;
  int                    count_demote = 0;
  int                    count_barrier = 0;
  int                    count_stale = 0;
  int                    count_cdesc = 0;
  int                    count_pdesc = 0;
  int                    count_cvrd = 0;
  int                    count_pvrd = 0;
  int                    count_flush = 0;
  int                    count_hit_rule       [MAX_RULES];
  int                    max_barrier_wait = 0;

  function automatic void fail(input string msg);
    $display("[%0d] ERROR %s", cycle, msg);
    errors++;
  endfunction

  // --------------------------------------------------------------------------
  // Frames
  // --------------------------------------------------------------------------
  function automatic void push_frame(input int p, input window_bytes_t b, input int length);
    item_t it;
    it.b           = b;
    it.w           = '0;
    it.w.port      = PORT_W'(p);
    it.w.tag       = TAG_W'(port_tag[p]);
    it.w.ts.u      = {$urandom, $urandom, 16'($urandom)};
    it.w.ts.epoch  = 2'($urandom);
    it.w.ts.locked = 1'($urandom);
    it.w.gen       = GEN_W'(port_gen[p]);
    it.w.bytes     = WIN_CNT_W'((length < 128) ? length : 128);
    it.w.ended     = (length <= 128);
    it.w.length    = (length <= 128) ? LEN_W'(length) : LEN_W'($urandom);
    for (int i = 0; i < 128; i++) it.w.data[8*i+:8] = b[i];
    // Bytes past the window's count carry junk, which the parser must ignore
    for (int i = length; i < 128; i++) it.w.data[8*i+:8] = 8'($urandom);
    port_tag[p] = (port_tag[p] + 1) % 256;
    win_q[p].push_back(it);
  endfunction

  function automatic void push_marker(input int p, input int gen);
    item_t it;
    it.w        = '0;
    it.w.port   = PORT_W'(p);
    it.w.marker = 1'b1;
    it.w.gen    = GEN_W'(gen);
    win_q[p].push_back(it);
  endfunction

  function automatic void push_random_frame(input int p);
    frame_spec_t   s;
    window_bytes_t b;
    s = random_spec();
    build(s, b);
    push_frame(p, b, s.length);
  endfunction

  // --------------------------------------------------------------------------
  // Rules and profiles
  // --------------------------------------------------------------------------
  function automatic bit [159:0] field_mask(input int which);
    bit [159:0] m;
    m = '0;
    case (which)
      0: m[31:0] = '1;
      1: m[63:32] = '1;
      2: m[79:64] = '1;
      3: m[95:80] = '1;
      4: m[111:96] = '1;
      5: m[119:112] = '1;
      6: m[122:120] = '1;
      7: m[130:128] = '1;
      8: m[144:132] = '1;
      default: m[157:145] = '1;
    endcase
    return m;
  endfunction

  // A rule built from the key of a random frame, so that frames hit it
  function automatic rule_t random_rule(input bit bitwise);
    frame_spec_t   s;
    window_bytes_t b;
    parse_t        pr;
    rule_t         r;
    int            pick;
    s = random_spec();
    build(s, b);
    pr = parse(b, (s.length < 128) ? s.length : 128, $urandom % NP);
    r.value = pr.key;
    r.mask = '0;
    pick = 1 + $urandom % 4;
    for (int n = 0; n < pick; n++) r.mask |= field_mask($urandom % 10);
    if (bitwise) r.mask &= {$urandom, $urandom, $urandom, $urandom, $urandom};
    for (int i = 0; i < 160; i++) if (!r.mask[i] && ($urandom & 1)) r.value[i] = 1'($urandom);
    r.valid = ($urandom % 8) != 0;
    pick = $urandom % 8;
    r.role = (pick < 3) ? ROLE_TICK : (pick < 6) ? ROLE_ORDER : (pick < 7) ? ROLE_PROBE : ROLE_IGNORE;
    r.group = $urandom % 16;
    r.profile = $urandom % PROFILES;
    return r;
  endfunction

  function automatic profile_t random_profile();
    profile_t p;
    for (int f = 0; f < 4; f++) begin
      p.field[f].offset = ($urandom % 4 == 0) ? ($urandom % 128) : ($urandom % 12);
      p.field[f].size   = ($urandom % 6 == 0) ? 0 : ($urandom % 10 == 0) ? 9 + $urandom % 7 :
          1 + $urandom % 8;
      p.field[f].mask = ($urandom & 1) ? '1 : {$urandom, $urandom};
    end
    return p;
  endfunction

  // --------------------------------------------------------------------------
  // Register bus, commit and port reset, driven at the falling edge
  // --------------------------------------------------------------------------
  task automatic reg_access(input bit write, input int offset, input int wdata, output int rdata,
                            output bit error);
    int waited;
    @(negedge clk);
    reg_req.valid = 1'b1;
    reg_req.write = write;
    reg_req.addr = BASE + 20'(offset);
    reg_req.wdata = wdata;
    waited = 0;
    do begin
      @(negedge clk);
      waited++;
      if (waited > 64) begin
        fail($sformatf("register access 0x%0h not answered", offset));
        break;
      end
    end while (!reg_rsp.ready);
    rdata = reg_rsp.rdata;
    error = reg_rsp.error;
    reg_req.valid = 1'b0;
  endtask

  task automatic reg_write(input int offset, input int wdata);
    int rdata;
    bit error;
    // Shadow writes are held from a commit until its barrier copy
    if (offset >= 'h8000) wait (!tb_pending);
    reg_access(1'b1, offset, wdata, rdata, error);
    if (error) fail($sformatf("write to 0x%0h returned an error", offset));
  endtask

  task automatic reg_read(input int offset, output int rdata);
    bit error;
    reg_access(1'b0, offset, 0, rdata, error);
    if (error) fail($sformatf("read of 0x%0h returned an error", offset));
  endtask

  task automatic write_rule(input int i, input rule_t r);
    for (int w = 0; w < 5; w++) reg_write('h8000 + i * 'h40 + 4 * w, r.value[32*w+:32]);
    for (int w = 0; w < 5; w++) reg_write('h8014 + i * 'h40 + 4 * w, r.mask[32*w+:32]);
    reg_write('h8028 + i * 'h40, (r.valid << 31) | (r.profile << 8) | (r.group << 4) | r.role);
    shadow_rules[i] = r;
  endtask

  task automatic write_profile(input int i, input profile_t p);
    for (int f = 0; f < 4; f++) begin
      reg_write('hC000 + i * 'h40 + f * 'h10, (p.field[f].size << 8) | p.field[f].offset);
      reg_write('hC004 + i * 'h40 + f * 'h10, p.field[f].mask[31:0]);
      reg_write('hC008 + i * 'h40 + f * 'h10, p.field[f].mask[63:32]);
    end
    shadow_prof[i] = p;
  endtask

  task automatic request_commit();
    wait (!tb_pending);
    queue_commit();
  endtask

  // A commit behind the barriers still pending, as the control unit allows
  task automatic queue_commit();
    @(negedge clk);
    commit.valid = 1'b1;
    commit.gen   = GEN_W'(tb_gen + 1);
    @(negedge clk);
    commit.valid = 1'b0;
  endtask

  task automatic wait_barrier();
    int waited;
    waited = 0;
    while (tb_pending) begin
      @(negedge clk);
      waited++;
      if (waited > 20000) begin
        fail("barrier did not complete");
        break;
      end
    end
  endtask

  task automatic commit_and_wait();
    request_commit();
    @(negedge clk);
    wait_barrier();
  endtask

  task automatic port_reset(input int p, input int duration);
    @(negedge clk);
    port_in_reset[p] = 1'b1;
    repeat (duration) @(negedge clk);
    port_in_reset[p] = 1'b0;
  endtask

  // --------------------------------------------------------------------------
  // Monitor and drivers, at the rising edge
  // --------------------------------------------------------------------------
  function automatic void check_desc(input gsb_desc_t d, input exp_desc_t e, input string lane);
    if (cycle - e.accepted < DESC_LATENCY || (exact_latency && cycle - e.accepted != DESC_LATENCY))
      fail($sformatf("%s descriptor after %0d cycles", lane, cycle - e.accepted));
    if (int'(d.port) != e.port || int'(d.tag) != e.tag || int'(d.role) != e.role ||
        int'(d.rule) != e.rule || int'(d.group) != e.group || d.key != e.key || d.ts != e.ts ||
        int'(d.gen) != e.gen) begin
      fail($sformatf(
           "%s descriptor port %0d tag %0d role %0d rule %0d group %0d key %h gen %0d, expected port %0d tag %0d role %0d rule %0d group %0d key %h gen %0d",
           lane,
           d.port,
           d.tag,
           d.role,
           d.rule,
           d.group,
           d.key,
           d.gen,
           e.port,
           e.tag,
           e.role,
           e.rule,
           e.group,
           e.key,
           e.gen
           ));
    end
    if (e.role == ROLE_PROBE && d.probe != e.probe) fail("probe header mismatch");
  endfunction

  function automatic gsb_probe_hdr_t model_probe(input window_bytes_t raw, input int nbytes);
    gsb_probe_hdr_t h;
    window_bytes_t  b;
    for (int i = 0; i < 128; i++) b[i] = (i < nbytes) ? raw[i] : 8'h00;
    h = '0;
    h.stream = b[14][2:0];
    h.seq = {b[16], b[17], b[18], b[19]};
    h.tx_ts.u = {16'd0, b[20], b[21], b[22], b[23], b[24], b[25], b[26], b[27]};
    h.tx_ts.epoch = b[15][2:1];
    h.tx_ts.locked = b[15][0];
    return h;
  endfunction

  function automatic void accept_window(input int p, input item_t it);
    result_t      r;
    exp_desc_t    e;
    pending_vrd_t pv;
    int           length;

    if (it.w.marker) begin
      if (((int'(it.w.gen) - active_gen) & 'hFF) == 0 || ((int'(it.w.gen) - active_gen) & 'h80) != 0) begin
        count_stale++;
        return;
      end
      if (!tb_pending || int'(it.w.gen) != pend_gen[0]) begin
        fail($sformatf("marker %0d of port %0d taken outside its barrier", it.w.gen, p));
        return;
      end
      if (pend_seen[0][p]) fail($sformatf("second marker of port %0d taken", p));
      pend_seen[0][p] = 1;
      last_arrival    = cycle;
      return;
    end
    if (flush_wait_c[p] || flush_wait_p[p])
      fail($sformatf("window of port %0d taken before its flush left", p));
    if (tb_pending && pend_seen[0][p]) fail($sformatf("window of arrived port %0d taken", p));
    if (int'(it.w.gen) != active_gen)
      fail($sformatf(
           "window of generation %0d taken with active generation %0d", it.w.gen, active_gen));

    length = it.w.ended ? int'(it.w.length) : 1000;
    r = classify(it.b, int'(it.w.bytes), it.w.ended, length, p, active_rules, NR, active_prof);
    count_role[r.role]++;
    if (r.miss) count_miss++;
    if (r.demote) count_demote++;
    if (r.hit) count_hit_rule[r.rule]++;

    e.port  = p;
    e.tag   = int'(it.w.tag);
    e.role  = r.role;
    e.rule  = r.rule;
    e.group = r.group;
    e.key   = r.key;
    e.ts    = it.w.ts;
    e.gen   = int'(it.w.gen);
    e.probe = model_probe(it.b, int'(it.w.bytes));
    e.seq   = accept_seq;
    e.accepted = cycle;
    last_seq[p] = accept_seq;
    accept_seq++;
    if (r.role == ROLE_TICK || r.role == ROLE_ORDER) exp_c.push_back(e);
    if (r.role == ROLE_PROBE) exp_p.push_back(e);

    frame_role[p][e.tag] = r.role;
    desc_cycle[p][e.tag] = -1;
    pv.v                 = '0;
    pv.v.kind            = VERDICT_END;
    pv.v.port            = PORT_W'(p);
    pv.v.tag             = it.w.tag;
    pv.v.good            = 1'($urandom);
    pv.v.length          = LEN_W'($urandom);
    pv.v.errors          = gsb_frame_err_t'($urandom);
    pv.due               = cycle + ($urandom % (vrd_delay_max + 1));
    vrd_q[p].push_back(pv);
    outstanding[p]++;
  endfunction

  function automatic void check_verdict(input gsb_verdict_t v, ref gsb_verdict_t q[NP][$],
                                        input string lane);
    gsb_verdict_t e;
    int           p;
    p = int'(v.port);
    if (q[p].size() == 0) begin
      fail($sformatf("%s: unexpected verdict port %0d tag %0d kind %0d", lane, p, v.tag, v.kind));
      return;
    end
    e = q[p].pop_front();
    if (v != e) begin
      fail($sformatf(
           "%s: verdict port %0d tag %0d kind %0d, expected tag %0d kind %0d",
           lane,
           p,
           v.tag,
           v.kind,
           e.tag,
           e.kind
           ));
      return;
    end
    if (v.kind == VERDICT_END) begin
      if (desc_cycle[p][v.tag] < 0 || desc_cycle[p][v.tag] >= cycle)
        fail($sformatf("%s: verdict of port %0d tag %0d before its descriptor", lane, p, v.tag));
    end else begin
      foreach (exp_c[i])
      if (exp_c[i].port == p && exp_c[i].seq <= flush_limit[p])
        fail($sformatf("%s: flush of port %0d before descriptor tag %0d", lane, p, exp_c[i].tag));
      foreach (exp_p[i])
      if (exp_p[i].port == p && exp_p[i].seq <= flush_limit[p])
        fail($sformatf(
             "%s: flush of port %0d before probe descriptor tag %0d", lane, p, exp_p[i].tag));
    end
  endfunction

  // A reset waits for the last flush: none left to deliver or to send out
  function automatic bit last_flush(input int p, ref gsb_verdict_t q[NP][$]);
    foreach (vrd_q[p][i]) if (vrd_q[p][i].v.kind == VERDICT_FLUSH) return 0;
    foreach (q[p][i]) if (q[p][i].kind == VERDICT_FLUSH) return 0;
    return 1;
  endfunction

  bit traffic_on = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      // Barrier completion takes effect before this edge's windows. Barriers
      // complete in generation order, each with the same shadow set.
      if (barrier_done) begin
        if (!tb_pending) begin
          fail("barrier_done without a pending barrier");
        end else begin
          for (int p = 0; p < NP; p++)
          if (!pend_seen[0][p])
            fail($sformatf("barrier %0d done before port %0d arrived", pend_gen[0], p));
          if (cycle - last_arrival > max_barrier_wait)
            max_barrier_wait = int'(cycle - last_arrival);
          active_rules = shadow_rules;
          active_prof  = shadow_prof;
          active_gen   = pend_gen.pop_front();
          void'(pend_seen.pop_front());
          tb_pending   = (pend_gen.size() != 0);
          last_arrival = cycle;
          count_barrier++;
        end
      end

      if (commit.valid) begin
        if (!tb_pending) last_arrival = cycle;
        tb_pending = 1;
        tb_gen     = int'(commit.gen);
        commit_count++;
        pend_gen.push_back(tb_gen);
        pend_seen.push_back(port_in_reset | port_unsynced);
        // Each port sends its markers in generation order
        for (int p = 0; p < NP; p++) begin
          if (early_marker[p]) begin
            early_marker[p] = 0;
          end else if (!port_in_reset[p]) begin
            automatic longint due;
            due = cycle + 1 + marker_min + ($urandom % (marker_delay + 1));
            if (mark_due[p].size() != 0 && due <= mark_due[p][$]) due = mark_due[p][$] + 1;
            mark_gen[p].push_back(tb_gen);
            mark_due[p].push_back(due);
          end
        end
      end

      // A port in reset arrives at every barrier queued meanwhile
      foreach (pend_seen[k]) begin
        if (k == 0 && ((port_in_reset | port_unsynced) & ~pend_seen[k]) != '0) last_arrival = cycle;
        pend_seen[k] |= port_in_reset | port_unsynced;
      end

      // Port resets
      for (int p = 0; p < NP; p++) begin
        if (port_in_reset[p] && !reset_seen[p]) begin
          automatic pending_vrd_t keep[$];
          reset_seen[p]  = 1;
          resume_wait[p] = 1;
          win_q[p].delete();
          mark_gen[p].delete();
          mark_due[p].delete();
          early_marker[p] = 0;
          if (vrd_valid[p]) keep.push_back(vrd_q[p][0]);
          vrd_q[p].delete();
          foreach (keep[i]) vrd_q[p].push_back(keep[i]);
          begin
            automatic pending_vrd_t fl;
            fl.v      = '0;
            fl.v.kind = VERDICT_FLUSH;
            fl.v.port = PORT_W'(p);
            fl.due    = cycle;
            vrd_q[p].push_back(fl);
          end
          flush_wait_c[p] = 1;
          flush_wait_p[p] = 1;
          outstanding[p]  = 0;
          port_tag[p]     = $urandom % 256;
        end else if (!port_in_reset[p] && reset_seen[p]) begin
          reset_seen[p] = 0;
        end
        if (resume_wait[p] && !port_in_reset[p] && !tb_pending) begin
          resume_wait[p] = 0;
          port_gen[p]    = active_gen;
        end
      end

      // Window transfers
      for (int p = 0; p < NP; p++) begin
        if (win_valid[p] && win_ready[p]) begin
          if (win_q[p].size() == 0) fail("window taken from an empty port");
          else accept_window(p, win_q[p].pop_front());
        end
      end

      // Descriptor transfers
      if (cdesc_valid && cdesc_ready) begin
        if (exp_c.size() == 0) fail("unexpected tick/order descriptor");
        else begin
          check_desc(cdesc, exp_c.pop_front(), "cdesc");
          desc_cycle[cdesc.port][cdesc.tag] = cycle;
        end
        count_cdesc++;
      end
      if (pdesc_valid && pdesc_ready) begin
        if (exp_p.size() == 0) fail("unexpected probe descriptor");
        else begin
          check_desc(pdesc, exp_p.pop_front(), "pdesc");
          desc_cycle[pdesc.port][pdesc.tag] = cycle;
        end
        count_pdesc++;
      end

      // Verdicts into the classifier
      for (int p = 0; p < NP; p++) begin
        if (vrd_valid[p] && vrd_ready[p]) begin
          automatic gsb_verdict_t v;
          v = vrd_q[p].pop_front().v;
          if (v.kind == VERDICT_FLUSH) begin
            exp_cv[p].push_back(v);
            exp_pv[p].push_back(v);
            flush_limit[p] = last_seq[p];
          end else begin
            if (frame_role[p][v.tag] == ROLE_TICK || frame_role[p][v.tag] == ROLE_ORDER)
              exp_cv[p].push_back(v);
            if (frame_role[p][v.tag] == ROLE_PROBE) exp_pv[p].push_back(v);
            if (outstanding[p] > 0) outstanding[p]--;
          end
        end
      end

      // Verdicts out of the classifier
      if (cvrd_valid && cvrd_ready) begin
        check_verdict(cvrd, exp_cv, "cvrd");
        if (cvrd.kind == VERDICT_FLUSH) begin
          if (last_flush(cvrd.port, exp_cv)) flush_wait_c[cvrd.port] = 0;
          count_flush++;
        end
        count_cvrd++;
      end
      if (pvrd_valid && pvrd_ready) begin
        check_verdict(pvrd, exp_pv, "pvrd");
        if (pvrd.kind == VERDICT_FLUSH && last_flush(pvrd.port, exp_pv))
          flush_wait_p[pvrd.port] = 0;
        count_pvrd++;
      end

      // Markers and new frames
      for (int p = 0; p < NP; p++) begin
        // A port waiting for its resume still sends markers
        if (mark_due[p].size() != 0 && mark_due[p][0] <= cycle && !port_in_reset[p]) begin
          automatic item_t it;
          it.w        = '0;
          it.w.port   = PORT_W'(p);
          it.w.marker = 1'b1;
          it.w.gen    = GEN_W'(mark_gen[p][0]);
          win_q[p].push_back(it);
          port_gen[p] = mark_gen[p].pop_front();
          void'(mark_due[p].pop_front());
        end
        if (traffic_on && !port_in_reset[p] && !resume_wait[p] && win_q[p].size() < 4 &&
            outstanding[p] < 200 && ($urandom % 100) < traffic_pct) begin
          push_random_frame(p);
        end
      end

      // Drive the next cycle
      for (int p = 0; p < NP; p++) begin
        bool_drive(p);
      end
      cdesc_ready <= ($urandom % 100) < cdesc_pct;
      cvrd_ready  <= ($urandom % 100) < cvrd_pct;
      pdesc_ready <= ($urandom % 100) < pdesc_pct;
      pvrd_ready  <= ($urandom % 100) < pvrd_pct;
    end
  end

  function automatic void bool_drive(input int p);
    bit offer;
    // A window once offered stays offered until taken
    offer = (win_q[p].size() != 0) && !port_in_reset[p] &&
        ((win_valid[p] && !win_ready[p]) || (($urandom % 100) < present_pct));
    if (win_valid[p] && !win_ready[p] && win_q[p].size() != 0 && !port_in_reset[p]) offer = 1;
    win_valid[p] <= offer;
    win[p]       <= offer ? win_q[p][0].w : '0;
    if (vrd_q[p].size() != 0 && vrd_q[p][0].due <= cycle) begin
      vrd_valid[p] <= 1'b1;
      vrd[p]       <= vrd_q[p][0].v;
    end else begin
      vrd_valid[p] <= 1'b0;
      vrd[p]       <= '0;
    end
  endfunction

  // --------------------------------------------------------------------------
  // Start and finish
  // --------------------------------------------------------------------------
  task automatic start();
    reg_req       = '0;
    commit        = '0;
    port_in_reset = '0;
    port_unsynced = '0;
    cdesc_ready   = 1'b0;
    cvrd_ready    = 1'b0;
    pdesc_ready   = 1'b0;
    pvrd_ready    = 1'b0;
    for (int p = 0; p < NP; p++) begin
      win_valid[p]    = 1'b0;
      win[p]          = '0;
      vrd_valid[p]    = 1'b0;
      vrd[p]          = '0;
      port_gen[p]     = 0;
      port_tag[p]     = $urandom % 256;
      outstanding[p]  = 0;
      resume_wait[p]  = 0;
      reset_seen[p]   = 0;
      flush_wait_c[p] = 0;
      flush_wait_p[p] = 0;
      flush_limit[p]  = -1;
      mark_gen[p].delete();
      mark_due[p].delete();
      early_marker[p] = 0;
      last_seq[p]     = -1;
      for (int t = 0; t < 256; t++) begin
        frame_role[p][t] = ROLE_IGNORE;
        desc_cycle[p][t] = -1;
      end
    end
    for (int i = 0; i < MAX_RULES; i++) begin
      shadow_rules[i]   = '{value: '0, mask: '0, valid: 0, role: 0, group: 0, profile: 0};
      active_rules[i]   = shadow_rules[i];
      count_hit_rule[i] = 0;
    end
    for (int i = 0; i < PROFILES; i++) begin
      for (int f = 0; f < 4; f++) shadow_prof[i].field[f] = '{offset: 0, size: 0, mask: '0};
      active_prof[i] = shadow_prof[i];
    end
    for (int r = 0; r < 4; r++) count_role[r] = 0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);
  endtask

  function automatic bit idle();
    if (exp_c.size() || exp_p.size()) return 0;
    for (int p = 0; p < NP; p++) begin
      if (win_q[p].size() || vrd_q[p].size() || exp_cv[p].size() || exp_pv[p].size()) return 0;
    end
    return 1;
  endfunction

  task automatic drain();
    int waited;
    traffic_on = 0;
    waited = 0;
    while (!idle() || tb_pending) begin
      @(negedge clk);
      waited++;
      if (waited > 50000) begin
        fail("traffic did not drain");
        for (int p = 0; p < NP; p++)
        $display(
            "port %0d: win %0d vrd %0d cv %0d pv %0d",
            p,
            win_q[p].size(),
            vrd_q[p].size(),
            exp_cv[p].size(),
            exp_pv[p].size()
        );
        $display("exp_c %0d exp_p %0d pending %0d", exp_c.size(), exp_p.size(), tb_pending);
        break;
      end
    end
    repeat (20) @(negedge clk);
  endtask

  task automatic check_counters();
    int value;
    int expected[8];
    expected = '{
        count_role[ROLE_TICK],
        count_role[ROLE_ORDER],
        count_role[ROLE_PROBE],
        count_role[ROLE_IGNORE],
        count_miss,
        count_demote,
        count_stale,
        count_barrier
    };
    for (int c = 0; c < 8; c++) begin
      reg_read('h10 + 4 * c, value);
      if (value != expected[c])
        fail($sformatf("counter %0d reads %0d, expected %0d", c, value, expected[c]));
    end
    reg_read('h4, value);
    if (value[0] != 0 || value[31:24] != 8'(active_gen))
      fail($sformatf("status 0x%08h, active generation %0d", value, active_gen));
    if (busy_slot != '0) fail("busy_slot set after drain");
  endtask

  task automatic finish();
    $display(
        "tick %0d order %0d probe %0d ignore %0d miss %0d demote %0d barriers %0d flushes %0d longest barrier wait %0d",
        count_role[ROLE_TICK], count_role[ROLE_ORDER], count_role[ROLE_PROBE],
        count_role[ROLE_IGNORE], count_miss, count_demote, count_barrier, count_flush,
        max_barrier_wait);
    begin
      string hits;
      hits = "";
      for (int i = 0; i < NR && i < 32; i++) hits = {hits, $sformatf(" %0d", count_hit_rule[i])};
      $display("hits by rule:%s", hits);
    end
    if (errors != 0) begin
      $display("TEST FAILED");
      $fatal(1, "%0d errors", errors);
    end
    $display("TEST PASSED");
    $finish;
  endtask

endmodule
