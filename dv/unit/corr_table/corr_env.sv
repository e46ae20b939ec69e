// ============================================================================
// corr_env.sv : correlator testbench with a table reference model
// ============================================================================

module corr_env
  import gsb_pkg::*;
#(
    parameter gsb_cfg_t CFG = GSB_CFG_SMALL
) ();

  localparam int NP = CFG.num_ports;
  localparam int NB = CFG.table_banks;
  localparam int BPH = CFG.buckets_per_half;
  localparam int LBW = $clog2(BPH);
  localparam int NS = CFG.stash_depth;
  localparam int WAYS = CFG.ways;
  localparam int NG = CFG.num_groups;
  localparam int WATCHDOG = 20_000_000;

  localparam logic [19:0] CORR_BASE = 20'h40000;
  localparam logic [15:0] R_CONTROL = 16'h0000;
  localparam logic [15:0] R_STATUS = 16'h0004;
  localparam logic [15:0] R_UNMATCHED = 16'h0010;
  localparam logic [15:0] R_SAMPLES = 16'h0030;
  localparam logic [15:0] R_CYCLES = 16'h0038;
  localparam logic [15:0] R_PEAK = 16'h0040;
  localparam logic [15:0] R_OPS = 16'h0060;
  localparam logic [15:0] R_ACTIVE = 16'h1000;
  localparam logic [15:0] R_GROUP = 16'h8000;

  // --------------------------------------------------------------------------
  // Clock, reset and DUT
  // --------------------------------------------------------------------------

  logic                         clk = 1'b0;
  logic                         rst_n = 1'b0;
  gsb_reg_req_t                 reg_req;
  gsb_reg_rsp_t                 reg_rsp;
  gsb_commit_t                  commit;
  gsb_ts_t                      now;
  logic                         desc_valid;
  gsb_desc_t                    desc;
  logic                         desc_ready;
  logic                         vrd_valid;
  gsb_verdict_t                 vrd;
  logic                         vrd_ready;
  logic                         smp_valid;
  gsb_sample_t                  smp;
  logic                         smp_ready;
  logic         [NUM_SLOTS-1:0] busy_slot;
  gsb_irq_src_t                 irq_src;

  always #1.0415 clk = !clk;

  gsb_correlator #(
      .CFG      (CFG),
      .reg_req_t(gsb_reg_req_t),
      .reg_rsp_t(gsb_reg_rsp_t)
  ) u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .reg_req   (reg_req),
      .reg_rsp   (reg_rsp),
      .commit    (commit),
      .now       (now),
      .desc_valid(desc_valid),
      .desc      (desc),
      .desc_ready(desc_ready),
      .vrd_valid (vrd_valid),
      .vrd       (vrd),
      .vrd_ready (vrd_ready),
      .smp_valid (smp_valid),
      .smp       (smp),
      .smp_ready (smp_ready),
      .busy_slot (busy_slot),
      .irq_src   (irq_src)
  );

  // Time in 1/16 ns; the DUT sees it as U with 16 fraction bits
  longint unsigned now16 = 64'd1_000_000;

  function automatic gsb_time_t u_of(longint unsigned t16);
    gsb_time_t u;
    u                       = '0;
    u[TIME_W-1:TIME_FRAC_W] = t16 >> 4;
    u[TIME_FRAC_W-1:0]      = 16'(t16[3:0]) << 12;
    return u;
  endfunction

  always_comb begin
    now.u      = u_of(now16);
    now.epoch  = 2'd0;
    now.locked = 1'b1;
  end

  int errors = 0;
  longint unsigned cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // A run may set a tighter cycle limit, so that a hang fails well inside the
  // CPU-time limit of the test runner
  longint unsigned watchdog = 64'(WATCHDOG);

  initial void'($value$plusargs("watchdog=%d", watchdog));

  always @(posedge clk) begin
    if (cycle > watchdog) begin
      $display("watchdog expired");
      $fatal(1, "TEST FAILED");
    end
  end

  function automatic void fail_now(string msg);
    errors++;
    $display("ERROR %0t: %s", $time, msg);
  endfunction

  task automatic fail(string msg);
    errors++;
    $display("ERROR %0t: %s", $time, msg);
    if (errors > 20) $fatal(1, "TEST FAILED");
  endtask

  // --------------------------------------------------------------------------
  // Reference model of the table semantics
  // --------------------------------------------------------------------------

  typedef enum int {
    M_FREE,
    M_PENDING,
    M_VALID
  } m_state_e;

  typedef struct {
    m_state_e  state;
    bit        matched;
    bit [63:0] key;
    bit [3:0]  group;
    bit [7:0]  gen;
    bit [31:0] t16;
    bit [1:0]  epoch;
    bit        locked;
    bit [2:0]  port;
    bit [7:0]  tag;
    bit [15:0] deadline;
    bit [7:0]  fvg;       // first-valid generation of the tick's generation
  } m_entry_t;

  // Locations: bank, half (0 left, 1 right, 2 stash), bucket, way
  m_entry_t table_m[int];
  int       by_key [bit   [63:0]][$];

  function automatic void m_put(int l, m_entry_t e);
    table_m[l] = e;
    by_key[e.key].push_back(l);
  endfunction

  // Set by the same-key stress, whose stimulus follows what the model does
  bit stress_on = 0;

  function automatic void m_del(int l);
    bit [63:0] k;
    k = table_m[l].key;
    if (stress_on) stress_note_free(k);
    table_m.delete(l);
    foreach (by_key[k][i]) begin
      if (by_key[k][i] == l) begin
        by_key[k].delete(i);
        break;
      end
    end
    if (by_key[k].size() == 0) by_key.delete(k);
  endfunction

  function automatic int loc(int bank, int half, int bucket, int way);
    return ((bank * 3 + half) * 1024 + bucket) * 16 + way;
  endfunction

  typedef struct {
    bit              is_order;
    bit [2:0]        port;
    bit [7:0]        tag;
    bit [63:0]       key;
    bit [3:0]        group;
    bit [7:0]        gen;
    bit [31:0]       t16;
    longint unsigned sof16;
    bit [1:0]        epoch;
    bit              locked;
    int              verdict;   // 0 none, 1 good, 2 bad
    bit              lk_wait;
    bit [2:0]        lk_port;
    bit [7:0]        lk_tag;
    bit [31:0]       lk_t16;
    bit [7:0]        fvg;
    bit              first;
    bit [15:0]       deadline;
    bit              lk_named;
    int              lk_seq;
    bit              late;      // held after its tick left the ring
  } m_frame_t;

  typedef struct {
    m_frame_t frame;
    bit [2:0]  wait_port;
    bit [7:0]  wait_tag;
    bit [31:0] wait_t16;
    bit        named;
    int        seq;
    bit        spin;
    bit        late;
  } m_retry_t;

  // Ring sequence numbers, tick marks and the SOF of the last retired frame
  // per port. Waits are judged by them only while marks_modeled is set, and
  // otherwise by the waited-for tick's presence in its ring.
  typedef struct {
    bit        valid;
    bit [7:0]  tag;
    bit [31:0] t16;
    int        seq;
  } m_mark_t;

  m_mark_t         mark_m         [NP] [128];
  int              pushed_m       [NP];
  int              retired_m      [NP];
  bit       [30:0] last_m         [NP];

  bit              marks_modeled = 0;

  m_frame_t        ring_m         [NP] [ $];
  m_retry_t        retry_m        [NP] [ $];

  // Settings per slot and group, and the committed first-valid generation
  bit       [14:0] age_m          [ 4] [16];
  bit              first_m        [ 4] [16];
  bit       [ 7:0] fvg_m          [ 4] [16];
  bit       [ 7:0] fvg_cur        [16];
  bit       [14:0] sh_age         [16];
  bit              sh_all         [16];
  bit              sh_restart     [16];
  bit       [ 7:0] gen_now = 8'd0;

  // Expected counters
  int unsigned c_unmatched, c_expired, c_full, c_dup, c_repeat, c_retract, c_stale, c_wait;
  int unsigned c_samples;

  // Table operations issued per bank, sweeps not included
  int unsigned m_ops[NB];

  // Lookups that wait, and orders held after their tick retired that then
  // count as unmatched
  int unsigned c_lookup_wait, c_lost;

  // An order whose wait the rules end while its tick is still PENDING is
  // issued again for as long as that lasts. The model counts its first such
  // commit, and the repeats are bounded by the core cycles of the interval
  // over the shortest round trip of an order commit.
  int unsigned     spin_count;
  int              spin_bank;
  longint unsigned spin_cycles;
  longint unsigned spin_from16;
  longint          spin_extra;

  function automatic void zero_counts();
    {c_unmatched, c_expired, c_full, c_dup, c_repeat, c_retract, c_stale, c_wait, c_samples} = '0;
    {c_lookup_wait, c_lost, spin_count, spin_cycles} = '0;
    spin_bank = -1;
    for (int b = 0; b < NB; b++) m_ops[b] = 0;
  endfunction

  typedef struct {
    bit [4:0]        source;
    bit [31:0]       latency;
    bit [7:0]        gen;
    bit [7:0]        start_gen;
    bit              step;
    bit              start_locked;
    bit              end_locked;
    bit [2:0]        start_port;
    bit [2:0]        end_port;
    bit [7:0]        start_tag;
    bit [7:0]        end_tag;
    longint unsigned end16;
  } m_sample_t;

  m_sample_t expected           [int][$];
  int        expected_count = 0;

  function automatic bit [15:0] d64(bit [31:0] t16);
    return t16[25:10];
  endfunction

  function automatic bit passed(bit [15:0] x, bit [15:0] dl);
    bit [15:0] d;
    d = x - dl;
    return d < 16'h8000;
  endfunction

  // Latency modulo 2^31, sign-extended
  function automatic bit [31:0] lat31(bit [31:0] diff);
    return {diff[30], diff[30:0]};
  endfunction

  function automatic bit older(bit [7:0] gen, bit [7:0] fvg);
    bit [7:0] d;
    d = fvg - gen;
    return d >= 1 && d <= 127;
  endfunction

  // Free every way whose deadline plus the guard has passed, and every
  // PENDING entry older than the stale limit
  bit [15:0] reclaimed_at = 16'hFFFF;

  function automatic void m_reclaim();
    bit [15:0] n64;
    int keys[$];
    n64 = d64(32'(now16));
    // results only change when the 64 ns count moves
    if (n64 == reclaimed_at) return;
    reclaimed_at = n64;
    foreach (table_m[l]) keys.push_back(l);
    foreach (keys[i]) begin
      m_entry_t e;
      e = table_m[keys[i]];
      if (e.state == M_VALID && passed(n64, e.deadline) && passed(n64, e.deadline + 16'(GUARD64)))
      begin
        if (!e.matched) c_expired++;
        m_del(keys[i]);
      end else if (e.state == M_PENDING && passed(n64, d64(e.t16) + 16'(2 * GUARD64))) begin
        c_stale++;
        m_del(keys[i]);
      end
    end
  endfunction

  function automatic int lb(bit [63:0] key);
    return int'(key[2+:LBW]);
  endfunction

  function automatic int rb(bit [63:0] key);
    return int'(key[12+:LBW]);
  endfunction

  function automatic void m_insert(m_frame_t f);
    int bank, l, r, fl, fr, way;
    m_entry_t e;
    bank = int'(f.key[1:0]);
    l = lb(f.key);
    r = rb(f.key);
    fl = 0;
    fr = 0;
    for (int w = 0; w < WAYS; w++) begin
      if (!table_m.exists(loc(bank, 0, l, w))) fl++;
      if (!table_m.exists(loc(bank, 1, r, w))) fr++;
    end
    e = '{
        state: M_PENDING,
        matched: 0,
        key: f.key,
        group: f.group,
        gen: f.gen,
        t16: f.t16,
        epoch: f.epoch,
        locked: f.locked,
        port: f.port,
        tag: f.tag,
        deadline: f.deadline,
        fvg: f.fvg
    };
    if (fl > 0 && fl >= fr) begin
      for (way = 0; table_m.exists(loc(bank, 0, l, way)); way++);
      m_put(loc(bank, 0, l, way), e);
    end else if (fr > 0) begin
      for (way = 0; table_m.exists(loc(bank, 1, r, way)); way++);
      m_put(loc(bank, 1, r, way), e);
    end else begin
      for (way = 0; way < NS; way++) begin
        if (!table_m.exists(loc(bank, 2, 0, way))) begin
          m_put(loc(bank, 2, 0, way), e);
          return;
        end
      end
    end
  endfunction

  // Earliest entry of a list among those selected by kind: 0 candidates of an
  // order, 1 duplicate partners of a tick. The list holds the entries that
  // compare equal to the frame's key where they are stored. Two ticks are
  // copies when the earlier one is eligible under the later one's generation
  // and live at the later one's SOF, tested that way round for either order.
  // Returns the list index, and port_tie when only the port decided between
  // equal times.
  function automatic int pick_earliest(m_frame_t f, int kind, m_entry_t list[$],
                                       output bit port_tie);
    int best;
    int signed best_rel;
    int signed tie_rel;
    bit tied;
    best     = -1;
    best_rel = 0;
    tie_rel  = 0;
    tied     = 0;
    foreach (list[i]) begin
      m_entry_t e;
      int signed rel;
      bit ok;
      e   = list[i];
      rel = int'(e.t16 - f.t16);
      ok  = e.group == f.group;
      if (kind == 0) begin
        ok = ok && !older(e.gen, f.fvg) && !passed(d64(f.t16), e.deadline) && (e.state != M_FREE) &&
            (rel <= 0);
      end else if (rel <= 0) begin
        ok = ok && !older(e.gen, f.fvg) && !passed(d64(f.t16), e.deadline) && (e.state == M_VALID);
      end else begin
        ok = ok && !older(f.gen, e.fvg) && !passed(d64(e.t16), f.deadline) && (e.state == M_VALID);
      end
      if (ok && best >= 0 && rel == best_rel && e.state == list[best].state) begin
        tied    = 1;
        tie_rel = rel;
      end
      if (ok && (best < 0 || ahead_of(e, rel, list[best], best_rel))) begin
        best     = i;
        best_rel = rel;
      end
    end
    port_tie = tied && tie_rel == best_rel;
    return best;
  endfunction

  // On equal tick times a VALID entry goes first, then the one of the lower port
  function automatic bit ahead_of(m_entry_t a, int signed a_rel, m_entry_t b, int signed b_rel);
    if (a_rel != b_rel) return a_rel < b_rel;
    if (a.state != b.state) return a.state == M_VALID;
    return a.port < b.port;
  endfunction

  // A way keeps key[63:22], the other half's bucket index and, through its
  // own bucket, the low LBW bits of its half's index. Below 1,024 buckets a
  // half therefore drops key[11:2+LBW] (left) or key[21:12+LBW] (right), and
  // keys that differ only there compare equal in that half alone.
  localparam int DROPPED = 10 - LBW;

  function automatic bit key_fits(int l, bit [63:0] stored, bit [63:0] key);
    bit [63:0] keep;
    case ((l / (16 * 1024)) % 3)
      0: begin
        keep = '1;
        for (int i = 0; i < DROPPED; i++) keep[2+LBW+i] = 1'b0;
      end
      1: begin
        keep = '1;
        for (int i = 0; i < DROPPED; i++) keep[12+LBW+i] = 1'b0;
      end
      default: keep = '1;
    endcase
    return ((stored ^ key) & keep) == 0;
  endfunction

  // Entries whose key compares equal to the given one in the place where
  // they are stored
  function automatic void key_entries(bit [63:0] key, output int locs[$], output m_entry_t list[$]);
    bit seen[int];
    locs = {};
    list = {};
    for (int half = 0; half < 2; half++) begin
      for (int v = 0; v < (1 << DROPPED); v++) begin
        bit [63:0] k;
        k = key;
        for (int i = 0; i < DROPPED; i++) k[(half == 0 ? 2 : 12)+LBW+i] = v[i];
        if (!by_key.exists(k)) continue;
        foreach (by_key[k][i]) begin
          int l;
          l = by_key[k][i];
          if (seen.exists(l) || !key_fits(l, k, key)) continue;
          seen[l] = 1;
          locs.push_back(l);
          list.push_back(table_m[l]);
        end
      end
    end
  endfunction

  // Equal-time decisions taken on the port
  int unsigned port_ties = 0;

  function automatic int m_earliest(m_frame_t f, int kind);
    int locs[$];
    m_entry_t list[$];
    int i;
    bit tie;
    key_entries(f.key, locs, list);
    i = pick_earliest(f, kind, list, tie);
    if (i < 0) return -1;
    if (tie) port_ties++;
    return locs[i];
  endfunction

  function automatic int m_own(m_frame_t f);
    int locs[$];
    m_entry_t list[$];
    key_entries(f.key, locs, list);
    foreach (list[i]) begin
      if (list[i].state == M_PENDING && list[i].group == f.group && list[i].port == f.port &&
          list[i].tag == f.tag && list[i].t16 == f.t16)
        return locs[i];
    end
    return -1;
  endfunction

  function automatic void m_tick_commit(m_frame_t f);
    int own, partner;
    m_ops[f.key[1:0]]++;
    if (stress_on) stress_note_tick_op(f, 0);
    own = m_own(f);
    if (own < 0) begin
      c_full++;
      return;
    end
    partner = m_earliest(f, 1);
    if (partner < 0) begin
      table_m[own].state = M_VALID;
    end else begin
      c_dup++;
      if (stress_on) stress_note_duplicate(f, table_m[partner]);
      if (int'(table_m[partner].t16 - f.t16) <= 0) begin
        m_del(own);
      end else begin
        table_m[own].state   = M_VALID;
        table_m[own].matched = table_m[partner].matched;
        m_del(partner);
      end
    end
  endfunction

  function automatic void m_retract(m_frame_t f);
    int own;
    c_retract++;
    m_ops[f.key[1:0]]++;
    if (stress_on) stress_note_tick_op(f, 1);
    own = m_own(f);
    if (own >= 0) m_del(own);
  endfunction

  // Returns 1 when the order must wait, with the tick it waits for
  function automatic bit m_order_commit(m_frame_t f, output bit [2:0] wp, output bit [7:0] wt,
                                        output bit [31:0] wt16);
    int c;
    m_sample_t s;
    wp   = 0;
    wt   = 0;
    wt16 = 0;
    m_ops[f.key[1:0]]++;
    if (stress_on) stress_note_order_commit(f);
    c    = m_earliest(f, 0);
    if (c < 0) begin
      c_unmatched++;
      return 0;
    end
    if (table_m[c].state == M_PENDING) begin
      c_wait++;
      wp   = table_m[c].port;
      wt   = table_m[c].tag;
      wt16 = table_m[c].t16;
      return 1;
    end
    if (f.first && table_m[c].matched) begin
      c_repeat++;
      return 0;
    end
    table_m[c].matched = 1;
    s = '{
        source: 5'(f.group),
        latency: lat31(f.t16 - table_m[c].t16),
        gen: f.gen,
        start_gen: table_m[c].gen,
        step: table_m[c].epoch != f.epoch,
        start_locked: table_m[c].locked,
        end_locked: f.locked,
        start_port: table_m[c].port,
        end_port: f.port,
        start_tag: table_m[c].tag,
        end_tag: f.tag,
        end16: f.sof16
    };
    expected[{f.port, f.tag}].push_back(s);
    expected_count++;
    c_samples++;
    return 0;
  endfunction

  // A tick is named by its port, tag and SOF, because tags restart after a
  // port reset while older frames of the port can still be in its ring
  function automatic bit m_in_ring(bit [2:0] p, bit [7:0] t, bit [31:0] t16);
    foreach (ring_m[p][i]) begin
      if (!ring_m[p][i].is_order && ring_m[p][i].tag == t && ring_m[p][i].t16 == t16) return 1;
    end
    return 0;
  endfunction

  // A waited-for tick keeps its sequence number while the mark of its seven
  // low tag bits still holds its tag and SOF
  function automatic bit m_named(bit [2:0] p, bit [7:0] t, bit [31:0] t16, output int seq);
    m_mark_t m;
    m   = mark_m[p][t[6:0]];
    seq = m.seq;
    return m.valid && m.tag == t && m.t16[30:0] == t16[30:0];
  endfunction

  // A wait ends when the tick has gone stale, and otherwise when it has left
  // its ring. Under the marks, a named tick has left once its ring retired
  // its sequence number, and any other tick once its ring is empty or its SOF
  // is not after that of the last frame the ring retired.
  function automatic bit m_waits(bit [2:0] p, bit [7:0] t, bit [31:0] t16, bit named, int seq);
    bit [30:0] ahead;
    if (passed(d64(32'(now16)), d64(t16) + 16'(2 * GUARD64))) return 0;
    if (!marks_modeled) return m_in_ring(p, t, t16);
    if (named) return retired_m[p] <= seq;
    ahead = t16[30:0] - last_m[p];
    return ring_m[p].size() != 0 && ahead != 0 && !ahead[30];
  endfunction

  // A wait that ends while its tick is still in its ring issues the order
  // early, and a wait that holds after the tick left makes it late
  function automatic void m_judge_wait(bit [2:0] p, bit [7:0] t, bit [31:0] t16, bit named,
                                       int seq, inout bit late, output bit early);
    bit in_ring;
    in_ring = m_in_ring(p, t, t16);
    early   = in_ring && !m_waits(p, t, t16, named, seq);
    if (!in_ring && m_waits(p, t, t16, named, seq)) late = 1;
  endfunction

  // Order commit of a released order. Returns 1 when the order waits again,
  // with its retry record. An order held after its tick retired that counts
  // as unmatched has lost its sample.
  function automatic bit m_release(m_frame_t f, bit late, inout m_retry_t r);
    bit [2:0] wp;
    bit [7:0] wt;
    bit [31:0] wt16;
    int unsigned unmatched;
    bit early;
    unmatched = c_unmatched;
    if (!m_order_commit(f, wp, wt, wt16)) begin
      if (late && c_unmatched != unmatched) c_lost++;
      return 0;
    end
    if (stress_on) stress_note_wait(f, wp, wt, wt16);
    r.frame     = f;
    r.wait_port = wp;
    r.wait_tag  = wt;
    r.wait_t16  = wt16;
    r.named     = m_named(wp, wt, wt16, r.seq);
    r.late      = 0;
    m_judge_wait(wp, wt, wt16, r.named, r.seq, r.late, early);
    r.spin = early && marks_modeled;
    if (r.spin) begin
      spin_count++;
      spin_bank   = int'(f.key[1:0]);
      spin_from16 = now16;
    end
    return 1;
  endfunction

  localparam int RETRY_SLOTS = 4;

  function automatic void m_pop_ring(int p);
    m_frame_t f;
    f = ring_m[p].pop_front();
    retired_m[p]++;
    last_m[p] = f.t16[30:0];
  endfunction

  // Retire in order per port until nothing moves
  function automatic void m_retire();
    bit progress;
    do begin
      progress = 0;
      for (int p = 0; p < NP; p++) begin
        // Waiting order commits, oldest first and all of them ahead of the ring
        // head. A spinning one is issued again until its tick has left the
        // ring, and only its first issue counts.
        bit retried;
        retried = 0;
        for (int i = 0; i < retry_m[p].size(); i++) begin
          m_retry_t r;
          bit early;
          r = retry_m[p][i];
          if (r.spin) begin
            if (m_in_ring(r.wait_port, r.wait_tag, r.wait_t16)) continue;
            retry_m[p][i].spin = 0;
            spin_cycles += core_cycles(now16 - spin_from16) + 64;
          end
          m_judge_wait(r.wait_port, r.wait_tag, r.wait_t16, r.named, r.seq, retry_m[p][i].late,
                       early);
          if (!m_waits(r.wait_port, r.wait_tag, r.wait_t16, r.named, r.seq)) begin
            if (!m_release(r.frame, retry_m[p][i].late, retry_m[p][i])) retry_m[p].delete(i);
            progress = 1;
            retried  = 1;
            break;
          end
        end
        if (retried) continue;
        if (ring_m[p].size() > 0 && ring_m[p][0].verdict != 0) begin
          m_frame_t f;
          bit early;
          f = ring_m[p][0];
          if (!f.is_order) begin
            if (f.verdict == 1) m_tick_commit(f);
            else m_retract(f);
            m_pop_ring(p);
            progress = 1;
          end else if (f.verdict == 2) begin
            m_pop_ring(p);
            progress = 1;
          end else begin
            if (f.lk_wait) begin
              m_judge_wait(f.lk_port, f.lk_tag, f.lk_t16, f.lk_named, f.lk_seq, ring_m[p][0].late,
                           early);
              f.late = ring_m[p][0].late;
            end
            if (retry_m[p].size() < RETRY_SLOTS &&
                !(f.lk_wait && m_waits(f.lk_port, f.lk_tag, f.lk_t16, f.lk_named, f.lk_seq))) begin
              m_retry_t r;
              if (m_release(f, f.late, r)) retry_m[p].push_back(r);
              m_pop_ring(p);
              progress = 1;
            end
          end
        end
      end
    end while (progress);
  endfunction

  // --------------------------------------------------------------------------
  // Drivers
  // --------------------------------------------------------------------------

  initial begin
    reg_req    = '0;
    commit     = '0;
    desc_valid = 1'b0;
    desc       = '0;
    vrd_valid  = 1'b0;
    vrd        = '0;
  end

  int smp_ready_pct = 70;
  always @(posedge clk) smp_ready <= ($urandom_range(99) < smp_ready_pct);

  task automatic reg_access(bit write, bit [15:0] offset, bit [31:0] wdata, output bit [31:0] rdata,
                            output bit error);
    @(posedge clk);
    reg_req.valid <= 1'b1;
    reg_req.write <= write;
    reg_req.addr  <= CORR_BASE | 20'(offset);
    reg_req.wdata <= wdata;
    do @(posedge clk); while (!reg_rsp.ready);
    rdata = reg_rsp.rdata;
    error = reg_rsp.error;
    reg_req.valid <= 1'b0;
    @(posedge clk);
  endtask

  task automatic reg_write(bit [15:0] offset, bit [31:0] wdata);
    bit [31:0] rdata;
    bit error;
    reg_access(1, offset, wdata, rdata, error);
    if (error) fail($sformatf("write to 0x%h answered with error", offset));
  endtask

  task automatic reg_read(bit [15:0] offset, output bit [31:0] rdata);
    bit error;
    reg_access(0, offset, 0, rdata, error);
    if (error) fail($sformatf("read of 0x%h answered with error", offset));
  endtask

  task automatic set_group(int g, bit all, int age, bit restart);
    reg_write(R_GROUP + 16'(4 * g), {14'd0, restart, all, 1'b0, 15'(age)});
    sh_age[g] = 15'(age);
    sh_all[g] = all;
    sh_restart[g] = restart;
  endtask

  task automatic do_commit();
    gen_now++;
    for (int g = 0; g < 16; g++) begin
      bit [7:0] lag;
      lag = gen_now - fvg_cur[g];
      if (lag >= 128) fvg_cur[g] = gen_now - 8'd127;
      if (sh_restart[g]) fvg_cur[g] = gen_now;
      sh_restart[g] = 0;
      age_m[gen_now[1:0]][g] = sh_age[g];
      first_m[gen_now[1:0]][g] = !sh_all[g];
      fvg_m[gen_now[1:0]][g] = fvg_cur[g];
    end
    @(posedge clk);
    commit.valid <= 1'b1;
    commit.gen   <= gen_now;
    @(posedge clk);
    commit.valid <= 1'b0;
  endtask

  // Wait until the banks and the sample path have been quiet for a while
  task automatic settle();
    int quiet;
    quiet = 0;
    while (quiet < 24) begin
      @(posedge clk);
      if (u_dut.all_idle || (bank_idle_all() && !u_dut.port_grant_valid && !smp_valid)) quiet++;
      else quiet = 0;
    end
  endtask

  function automatic bit bank_idle_all();
    bit idle;
    idle = 1;
    for (int b = 0; b < NB; b++) idle &= u_dut.bank_idle[b];
    return idle;
  endfunction

  task automatic advance_to(longint unsigned t16);
    if (t16 > now16) now16 = t16;
  endtask

  bit [7:0] tag_next[NP];

  // Set by a case whose descriptors and verdicts follow each other without
  // waiting for the core to go quiet
  bit back_to_back = 0;

  // Set by a case whose core runs for the time between its events, because
  // what it checks depends on how long a wait lasts
  bit timed = 0;

  // Set by a case that also checks the operations of every bank
  bit ops_checked = 0;

  // Model frame of a descriptor, with the settings of the present generation
  function automatic m_frame_t new_frame(bit is_order, int port, bit [7:0] tag, bit [63:0] key,
                                         int group, longint unsigned sof16, bit [1:0] epoch,
                                         bit locked);
    m_frame_t f;
    f          = '{default: 0};
    f.is_order = is_order;
    f.port     = 3'(port);
    f.tag      = tag;
    f.key      = key;
    f.group    = 4'(group);
    f.gen      = gen_now;
    f.t16      = 32'(sof16);
    f.sof16    = sof16;
    f.epoch    = epoch;
    f.locked   = locked;
    f.fvg      = fvg_m[gen_now[1:0]][group];
    f.first    = first_m[gen_now[1:0]][group];
    f.deadline = d64(f.t16) + 16'(age_m[gen_now[1:0]][group]) + 16'd1;
    return f;
  endfunction

  // Model side of a descriptor
  function automatic m_frame_t model_desc(bit is_order, int port, bit [7:0] tag, bit [63:0] key,
                                          int group, longint unsigned sof16, bit [1:0] epoch,
                                          bit locked);
    m_frame_t f;
    f = new_frame(is_order, port, tag, key, group, sof16, epoch, locked);
    m_reclaim();
    m_ops[key[1:0]]++;
    if (is_order) begin
      int c;
      c = m_earliest(f, 0);
      if (c >= 0 && table_m[c].state == M_PENDING) begin
        f.lk_wait  = 1;
        f.lk_port  = table_m[c].port;
        f.lk_tag   = table_m[c].tag;
        f.lk_t16   = table_m[c].t16;
        f.lk_named = m_named(f.lk_port, f.lk_tag, f.lk_t16, f.lk_seq);
        c_wait++;
        c_lookup_wait++;
      end
    end else begin
      m_insert(f);
      mark_m[port][tag[6:0]] = '{valid: 1, tag: tag, t16: f.t16, seq: pushed_m[port]};
    end
    pushed_m[port]++;
    ring_m[port].push_back(f);
    return f;
  endfunction

  function automatic void drive_desc(bit is_order, int port, bit [7:0] tag, bit [63:0] key,
                                     int group, longint unsigned sof16, bit [1:0] epoch,
                                     bit locked);
    desc_valid     <= 1'b1;
    desc           <= '0;
    desc.port      <= 3'(port);
    desc.tag       <= tag;
    desc.role      <= is_order ? ROLE_ORDER : ROLE_TICK;
    desc.group     <= 4'(group);
    desc.key       <= key;
    desc.ts.u      <= u_of(sof16);
    desc.ts.epoch  <= epoch;
    desc.ts.locked <= locked;
    desc.gen       <= gen_now;
  endfunction

  // Descriptor of a new frame; returns its tag
  task automatic send_desc(bit is_order, int port, bit [63:0] key, int group,
                           longint unsigned sof16, output bit [7:0] tag, input bit [1:0] epoch = 0,
                           input bit locked = 1);
    tag = tag_next[port];
    tag_next[port]++;
    void'(model_desc(is_order, port, tag, key, group, sof16, epoch, locked));
    @(posedge clk);
    drive_desc(is_order, port, tag, key, group, sof16, epoch, locked);
    do @(posedge clk); while (!desc_ready);
    desc_valid <= 1'b0;
    if (!back_to_back) settle();
  endtask

  function automatic void model_verdict(int port, bit [7:0] tag, bit good);
    int found;
    found = 0;
    foreach (ring_m[port][i]) begin
      if (ring_m[port][i].verdict == 0) begin
        if (ring_m[port][i].tag != tag) fail_now("verdict out of order in the testbench");
        ring_m[port][i].verdict = good ? 1 : 2;
        found = 1;
        break;
      end
    end
    if (found == 0) fail_now("verdict without a frame in the testbench");
    m_reclaim();
    m_retire();
  endfunction

  task automatic send_verdict(int port, bit [7:0] tag, bit good);
    model_verdict(port, tag, good);
    @(posedge clk);
    vrd_valid <= 1'b1;
    vrd       <= '0;
    vrd.kind  <= VERDICT_END;
    vrd.port  <= 3'(port);
    vrd.tag   <= tag;
    vrd.good  <= good;
    do @(posedge clk); while (!vrd_ready);
    vrd_valid <= 1'b0;
    if (!back_to_back) settle();
  endtask

  task automatic send_flush(int port);
    foreach (ring_m[port][i]) if (ring_m[port][i].verdict == 0) ring_m[port][i].verdict = 2;
    m_reclaim();
    m_retire();
    @(posedge clk);
    vrd_valid <= 1'b1;
    vrd       <= '0;
    vrd.kind  <= VERDICT_FLUSH;
    vrd.port  <= 3'(port);
    do @(posedge clk); while (!vrd_ready);
    vrd_valid <= 1'b0;
    settle();
  endtask

  // Let time run with no traffic so that sweeps and reclaim catch up
  // Operations still in flight finish before the time jump, as the model
  // applied them at their own time
  task automatic idle_time(longint unsigned t16);
    settle();
    advance_to(now16 + t16);
    m_reclaim();
    repeat (BPH * 64 + 200) @(posedge clk);
  endtask

  // --------------------------------------------------------------------------
  // Sample checker
  // --------------------------------------------------------------------------

  int unsigned samples_seen = 0;

  always @(posedge clk) begin
    if (rst_n && smp_valid && smp_ready) begin
      int k;
      m_sample_t s;
      k = {smp.end_port, smp.end_tag};
      samples_seen++;
      if (!expected.exists(k) || expected[k].size() == 0) begin
        fail($sformatf(
             "unexpected sample port %0d tag %0d latency %0d from port %0d tag %0d",
             smp.end_port,
             smp.end_tag,
             smp.latency,
             smp.start_port,
             smp.start_tag
             ));
      end else begin
        s = expected[k].pop_front();
        expected_count--;
        if (smp.source != s.source || smp.latency != s.latency || smp.gen != s.gen ||
            smp.start_gen != s.start_gen || smp.step != s.step || smp.end_locked != s.end_locked ||
            smp.start_locked != s.start_locked ||
            smp.start_port != s.start_port || smp.start_tag != s.start_tag ||
            smp.end_ts.u != u_of(
                s.end16
            ) || smp.seq != 0) begin
          fail($sformatf(
               "sample port %0d tag %0d: got lat %0d gen %0d/%0d step %0d lock %0d from %0d/%0d, want lat %0d gen %0d/%0d step %0d lock %0d from %0d/%0d",
               smp.end_port,
               smp.end_tag,
               $signed(
                   smp.latency
               ),
               smp.gen,
               smp.start_gen,
               smp.step,
               smp.start_locked,
               smp.start_port,
               smp.start_tag,
               $signed(
                   s.latency
               ),
               s.gen,
               s.start_gen,
               s.step,
               s.start_locked,
               s.start_port,
               s.start_tag
               ));
        end
      end
    end
  end

  task automatic check_samples(string where);
    settle();
    if (expected_count != 0)
      fail($sformatf("%s: %0d expected samples missing", where, expected_count));
  endtask

  // Set by a line-rate run in which a lookup can meet the verdict of a tick
  // of its key within a few cycles, so WAITS is not fixed by the stimulus.
  // WAITS is then checked against the lookups of the run's bank and the
  // order commits that BANK_OPS shows were issued again.
  bit        waits_free = 0;
  int        free_bank = 0;
  int        free_lookups = 0;
  bit [31:0] waits_read;

  task automatic check_counters(string where);
    bit [31:0] v;
    bit [31:0] want[8];
    string names[8] = '{
        "unmatched",
        "expired",
        "table_full",
        "duplicates",
        "repeats",
        "retracts",
        "stale",
        "waits"
    };
    want = '{c_unmatched, c_expired, c_full, c_dup, c_repeat, c_retract, c_stale, c_wait};
    check_samples(where);
    // one sweep pass, so that reclaim has caught up with the model
    repeat (BPH * 64 + 200) @(posedge clk);
    for (int i = 0; i < 7; i++) begin
      reg_read(R_UNMATCHED + 16'(4 * i), v);
      if (v != want[i])
        fail($sformatf("%s: counter %s = %0d, model %0d", where, names[i], v, want[i]));
    end
    reg_read(R_SAMPLES, v);
    if (v != c_samples) fail($sformatf("%s: samples = %0d, model %0d", where, v, c_samples));

    // Every repeat of a spinning order commit finds its tick PENDING again
    reg_read(R_UNMATCHED + 16'(4 * 7), v);
    spin_extra = longint'(v) - longint'(c_wait);
    if (waits_free) begin
      waits_read = v;
    end else if (spin_count == 0 && spin_extra != 0) begin
      fail($sformatf("%s: counter waits = %0d, model %0d", where, v, c_wait));
    end else if (spin_count != 0 && (spin_extra < spin_count || spin_extra > spin_limit())) begin
      fail($sformatf("%s: counter waits = %0d, model %0d plus %0d to %0d repeats", where, v, c_wait,
                     spin_count, spin_limit()));
    end
    $display(
        "%s: unmatched %0d expired %0d full %0d dup %0d repeat %0d retract %0d stale %0d samples %0d",
        where, c_unmatched, c_expired, c_full, c_dup, c_repeat, c_retract, c_stale, c_samples);
    if (marks_modeled) begin
      $display("%s: order commits issued again %0d, unmatched orders %0d, lost samples %0d", where,
               longint'(v) - longint'(c_lookup_wait), c_unmatched, c_lost);
    end
  endtask

  // Core cycles from issuing an order commit to issuing it again are at
  // least P + 3: P stages to its write-back, one to the merge and two to the
  // ring. Any fewer repeats than the bound is possible.
  function automatic longint spin_limit();
    return longint'(spin_cycles / longint'(pipeline_stages() + 3)) + longint'(spin_count);
  endfunction

  // Each bank issues one sweep per 64 core cycles besides its table
  // operations, so every bank's count less the model's is the same number of
  // sweeps. The reads start just after a sweep and end before the next one.
  task automatic check_bank_ops(string where);
    bit [31:0] ops[NB];
    bit [31:0] cycles;
    longint sweeps;
    int reference;
    settle();
    do @(posedge clk); while (int'(u_dut.g_bank[0].u_bank.sweep_timer_q) != 1);
    for (int b = 0; b < NB; b++) reg_read(R_OPS + 16'(8 * b), ops[b]);
    reg_read(R_CYCLES, cycles);
    // The repeats of a spinning order commit are operations of its bank
    if (spin_count != 0) m_ops[spin_bank] += 32'(spin_extra);
    reference = waits_free ? (free_bank + 1) % NB : 0;
    sweeps = longint'(ops[reference]) - longint'(m_ops[reference]);
    for (int b = 0; b < NB; b++) begin
      $display("%s: bank %0d issued %0d operations, model %0d table operations and %0d sweeps",
               where, b, ops[b], m_ops[b], sweeps);
      if (waits_free && b == free_bank) check_free_waits(where, ops[b], sweeps);
      else if (longint'(ops[b]) - longint'(m_ops[b]) != sweeps)
        fail($sformatf("%s: bank %0d issued %0d operations, want %0d", where, b, ops[b],
                       longint'(m_ops[b]) + sweeps));
    end
    if (sweeps < longint'(cycles / 64) - 1 || sweeps > longint'(cycles / 64) + 1)
      fail($sformatf("%s: %0d sweeps in %0d core cycles", where, sweeps, cycles));
  endtask

  // Order commits issued again are those that found their earliest
  // candidate PENDING, and the rest of WAITS are lookups of the bank
  task automatic check_free_waits(string where, bit [31:0] ops, longint sweeps);
    longint extra, commits, lookups;
    extra   = longint'(ops) - sweeps - longint'(m_ops[free_bank]);
    commits = longint'(c_wait) - longint'(c_lookup_wait) + extra;
    lookups = longint'(waits_read) - commits;
    $display("%s: WAITS %0d, model %0d, of which %0d order commits and %0d of %0d lookups", where,
             waits_read, c_wait, commits, lookups, free_lookups);
    if (commits < 0 || lookups < 0 || lookups > longint'(free_lookups))
      fail($sformatf(
           "%s: WAITS %0d does not fit %0d order commits issued again and %0d lookups", where,
           waits_read, commits, free_lookups));
  endtask

  // --------------------------------------------------------------------------
  // Scenario events
  // --------------------------------------------------------------------------

  localparam longint unsigned NS16 = 16;  // one ns in 1/16 ns
  localparam longint unsigned BYTE16 = 5;  // 0.32 ns per byte, rounded to 1/16 ns
  localparam longint unsigned US16 = 16_000;
  localparam longint unsigned CORE_MHZ = 480;

  function automatic longint unsigned core_cycles(longint unsigned t16);
    return t16 * CORE_MHZ / (1000 * NS16);
  endfunction

  bit [63:0] key_seq = 64'h1234_5678_0000_0000;

  // Keys differ in every index bit range, so each new key lands in its own buckets
  function automatic bit [63:0] new_key();
    key_seq = key_seq + 64'h0000_0001_0040_1005;
    return {key_seq[63:22], 10'(key_seq[21:12]), 10'(key_seq[11:2]), key_seq[1:0]};
  endfunction

  typedef enum int {
    EV_DESC,
    EV_VERDICT,
    EV_FLUSH,
    EV_COMMIT,
    EV_IDLE,
    EV_TAG_GAP,
    EV_TAG_RESTART,
    EV_SWEEP_SYNC,
    EV_DRAIN
  } ev_kind_e;

  typedef struct {
    longint unsigned t;
    int              seq;
    ev_kind_e        kind;
    int              id;       // frame, or port for a flush
    longint unsigned amount;   // idle time
    int              group;    // commit: group setting to change
    bit              all;
    int              age;
    bit              restart;
    bit [63:0]       key;      // sweep sync
  } event_t;

  typedef struct {
    bit              is_order;
    int              port;
    bit [63:0]       key;
    int              group;
    longint unsigned sof16;
    int              length;
    bit              good;
    bit [1:0]        epoch;
    bit              locked;
    bit [7:0]        tag;
  } frame_t;

  frame_t frames[$];
  event_t events[$];

  function automatic event_t blank_event();
    return
    '{
        t: 0,
        seq: 0,
        kind: EV_DESC,
        id: 0,
        amount: 0,
        group: 0,
        all: 0,
        age: 0,
        restart: 0,
        key: 0
    }
    ;
  endfunction

  function automatic void add_event(event_t e);
    e.seq = events.size();
    events.push_back(e);
  endfunction

  // A whole frame: descriptor after min(L,128) bytes (or at desc_at when
  // given) and verdict after L bytes. good is 0 for a bad FCS, 1 for a good
  // one and 2 for a frame that never ends (port reset). A frame of a port
  // whose replica was set back carries a SOF timestamp step_back before sof16,
  // while its descriptor and verdict keep their place in time.
  function automatic void add_frame(
      bit is_order, int port, bit [63:0] key, int group, longint unsigned sof16, int length,
      int good, longint unsigned desc_at = 0, bit [1:0] epoch = 0, bit locked = 1,
      longint unsigned step_back = 0);
    frame_t f;
    event_t e;
    longint unsigned td, tv;
    f = '{
        is_order: is_order,
        port: port,
        key: key,
        group: group,
        sof16: sof16 - step_back,
        length: length,
        good: good == 1,
        epoch: epoch,
        locked: locked,
        tag: 0
    };
    frames.push_back(f);
    td = (desc_at != 0) ? desc_at : sof16 + BYTE16 * longint'(length < 128 ? length : 128);
    tv = sof16 + BYTE16 * longint'(length);
    if (tv < td) tv = td;
    e = blank_event();
    e.kind = EV_DESC;
    e.t = td;
    e.id = frames.size() - 1;
    add_event(e);
    e.kind = EV_VERDICT;
    e.t = tv;
    if (good != 2) add_event(e);
  endfunction

  function automatic void add_simple(ev_kind_e kind, longint unsigned t, int id = 0,
                                     longint unsigned amount = 0, bit [63:0] key = 0);
    event_t e;
    e = blank_event();
    e.kind = kind;
    e.t = t;
    e.id = id;
    e.amount = amount;
    e.key = key;
    add_event(e);
  endfunction

  function automatic void add_commit(longint unsigned t, int group, bit all, int age, bit restart);
    event_t e;
    e = blank_event();
    e.kind = EV_COMMIT;
    e.t = t;
    e.group = group;
    e.all = all;
    e.age = age;
    e.restart = restart;
    add_event(e);
  endfunction

  task automatic sweep_sync(bit [63:0] key);
    int bank, bucket, sb, timer;
    bank   = int'(key[1:0]);
    bucket = lb(key);
    forever begin
      @(posedge clk);
      case (bank)
        0: begin
          sb = int'(u_dut.g_bank[0].u_bank.sweep_bucket_q);
          timer = int'(u_dut.g_bank[0].u_bank.sweep_timer_q);
        end
        1: begin
          sb = int'(u_dut.g_bank[1].u_bank.sweep_bucket_q);
          timer = int'(u_dut.g_bank[1].u_bank.sweep_timer_q);
        end
        2: begin
          sb = int'(u_dut.g_bank[2].u_bank.sweep_bucket_q);
          timer = int'(u_dut.g_bank[2].u_bank.sweep_timer_q);
        end
        default: begin
          sb = int'(u_dut.g_bank[3].u_bank.sweep_bucket_q);
          timer = int'(u_dut.g_bank[3].u_bank.sweep_timer_q);
        end
      endcase
      if (sb == bucket && timer == 61) break;
    end
  endtask

  // The retry slots of the port must all be taken, and once the time has
  // moved on every ring must empty within the given number of core cycles
  task automatic drain(int port, longint unsigned limit);
    int waited;
    case (port)
      0: if (u_dut.g_ring[0].u_ring.slot_free) fail("retry slots of port 0 not all taken");
      default: fail("drain: no slot probe for this port");
    endcase
    m_reclaim();
    m_retire();
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (!u_dut.all_idle && waited <= int'(limit));
    if (!u_dut.all_idle) fail($sformatf("rings not drained %0d core cycles after the time moved", limit));
  endtask

  // Run the queued events in time order. Per port, descriptors and verdicts
  // keep frame order because frames of one port do not overlap.
  task automatic run_events();
    events.sort() with (item.t * 64'd65536 + longint'(item.seq));
    foreach (events[i]) begin
      frame_t f;
      bit [7:0] tag;
      if (timed && i > 0) repeat (core_cycles(events[i].t - events[i-1].t)) @(posedge clk);
      advance_to(events[i].t);
      case (events[i].kind)
        EV_DESC: begin
          f = frames[events[i].id];
          send_desc(f.is_order, f.port, f.key, f.group, f.sof16, tag, f.epoch, f.locked);
          frames[events[i].id].tag = tag;
        end
        EV_VERDICT: begin
          f = frames[events[i].id];
          send_verdict(f.port, f.tag, f.good);
        end
        EV_FLUSH: send_flush(events[i].id);
        EV_COMMIT: begin
          set_group(events[i].group, events[i].all, events[i].age, events[i].restart);
          do_commit();
        end
        EV_IDLE:  idle_time(events[i].amount);
        // Frames of the port that never reach the correlator (ignored or
        // probe frames) still take tags
        EV_TAG_GAP: tag_next[events[i].id] += 8'(events[i].amount);
        // A port reset starts the port's tags again from 0
        EV_TAG_RESTART: tag_next[events[i].id] = 8'd0;
        EV_DRAIN: drain(events[i].id, events[i].amount);
        default:  sweep_sync(events[i].key);
      endcase
    end
    events.delete();
    frames.delete();
    back_to_back = 0;
    timed = 0;
  endtask

  // --------------------------------------------------------------------------
  // Directed cases
  // --------------------------------------------------------------------------

  localparam int NUM_CASES = 55;

  function automatic string case_name(int c);
    string names[NUM_CASES] = '{
        "feed copies",
        "bad recorded copy",
        "first match",
        "all match expiry",
        "expiry boundary",
        "full bucket",
        "flush",
        "restart",
        "second pending",
        "expired partner",
        "step",
        "matched or",
        "sweep collision",
        "random",
        "stream",
        "final",
        "core reset",
        "earlier copy commits second",
        "copy chain",
        "flush of a waiting order",
        "stash commit",
        "stash survivor",
        "wait record per port",
        "counter high word",
        "commits between copies",
        "burst",
        "held results",
        "merge wait",
        "tag gap before a pending tick",
        "tag reuse after two port resets",
        "wait on a tick that reuses a cut tick's tag",
        "step back ahead of a waited-for tick",
        "step back behind a waited-for tick",
        "wait on a tick whose mark was taken",
        "step back with every retry slot taken",
        "step back ahead of a tick whose mark was taken",
        "step back behind a tick whose mark was taken",
        "age limits at the top of the range",
        "age limits at the top, 2 ms",
        "age limits at the top, expiry",
        "one key at line rate",
        "ticks of one key at line rate",
        "ticks and orders of one key at line rate",
        "orders behind failed inserts",
        "aliasing orders behind ticks placed right",
        "ticks into reclaimable ways",
        "same key random",
        "bad ticks and orders of one key at line rate",
        "ticks and orders of one key on a full bucket pair",
        "later copies committed first",
        "line-rate random rounds on one bucket pair",
        "late copy freed past the deadline",
        "late copy freed ahead of a replayed tick commit",
        "late copy freed under an aliased key",
        "tick and order commits of one bank"
    };
    return names[c];
  endfunction

  function automatic void build_case(int c, int frames_total);
    bit [63:0] k1, k2, k3;
    longint unsigned t0, dl16;
    t0 = now16 + 10 * NS16;
    k1 = new_key();
    k2 = new_key();
    k3 = new_key();
    case (c)
      // A long at t0 and B short 100 ns later, orders after both; then the
      // reverse, with the order arriving while the long copy is pending
      0: begin
        add_frame(0, 0, k1, 1, t0, 1500, 1);
        add_frame(0, 1, k1, 1, t0 + 100 * NS16, 64, 1);
        add_frame(1, 4, k1, 1, t0 + 1000 * NS16, 64, 1);
        add_frame(0, 0, k2, 1, t0 + 2000 * NS16, 64, 1);
        add_frame(0, 1, k2, 1, t0 + 2050 * NS16, 1500, 1);
        add_frame(1, 4, k2, 1, t0 + 2200 * NS16, 64, 1);
      end
      // Bad FCS on the copy the order recorded; an order between two copies
      1: begin
        add_frame(0, 0, k1, 1, t0, 1500, 0);
        add_frame(0, 1, k1, 1, t0 + 100 * NS16, 1500, 1);
        add_frame(1, 4, k1, 1, t0 + 200 * NS16, 64, 1);
        add_frame(0, 2, k2, 2, t0 + 3000 * NS16, 1000, 1);
        add_frame(1, 5, k2, 2, t0 + 3100 * NS16, 64, 1);
        add_frame(0, 3, k2, 2, t0 + 3200 * NS16, 64, 1);
      end
      // First-match with orders of different lengths: the short later order
      // commits first and takes the sample
      2: begin
        add_frame(0, 0, k1, 1, t0, 64, 1);
        add_frame(1, 4, k1, 1, t0 + 1000 * NS16, 1500, 1);
        add_frame(1, 5, k1, 1, t0 + 1300 * NS16, 64, 1);
        add_frame(1, 6, k1, 1, t0 + 2000 * NS16, 64, 1);
      end
      // All-match: three samples from one tick, two unmatched ticks expire
      3: begin
        add_frame(0, 0, k1, 2, t0, 64, 1);
        add_frame(0, 1, k2, 2, t0 + 100 * NS16, 64, 1);
        add_frame(0, 2, k3, 2, t0 + 200 * NS16, 64, 1);
        add_frame(1, 4, k1, 2, t0 + 1000 * NS16, 64, 1);
        add_frame(1, 5, k1, 2, t0 + 1500 * NS16, 64, 1);
        add_frame(1, 6, k1, 2, t0 + 2000 * NS16, 64, 1);
        add_simple(EV_IDLE, t0 + 3000 * NS16, 0, 200 * US16);
      end
      // Orders one unit before and exactly at the deadline (group 3 has an
      // age limit of 16 units, so the deadline is d64(t0) + 17)
      4: begin
        dl16 = ((t0 >> 10) + 17) << 10;
        add_frame(0, 0, k1, 3, t0, 64, 1);
        add_frame(1, 4, k1, 3, dl16 - 1, 64, 1);
        add_frame(1, 5, k1, 3, dl16, 64, 1);
        add_simple(EV_IDLE, dl16 + 1000 * NS16, 0, 200 * US16);
      end
      // A full bucket pair and stash: two more inserts fail
      5: begin
        int n;
        n = 2 * WAYS + NS + 2;
        for (int i = 0; i < n; i++) begin
          bit [63:0] k;
          k = {k1[63:40] + 24'(i + 1), k1[39:0]};
          add_frame(0, i % 4, k, 1, t0 + longint'(i) * 100 * NS16, 64, 1);
          add_frame(1, 4 + (i % 4), k, 1, t0 + 5000 * NS16 + longint'(i) * 100 * NS16, 64, 1);
        end
      end
      // Port reset: the long tick on port 0 never ends, two orders wait on
      // it; the flush retracts it and both take the committed copy of port 1
      6: begin
        add_frame(0, 0, k1, 2, t0, 9000, 2);
        add_frame(0, 1, k1, 2, t0 + 200 * NS16, 64, 1);
        add_frame(1, 4, k1, 2, t0 + 500 * NS16, 64, 1);
        add_frame(1, 5, k1, 2, t0 + 520 * NS16, 64, 1);
        add_simple(EV_FLUSH, t0 + 1000 * NS16, 0);
      end
      // RESTART hides the old flow's tick from orders and from duplicates
      7: begin
        add_frame(0, 0, k1, 5, t0, 64, 1);
        add_commit(t0 + 500 * NS16, 5, 0, 1600, 1);
        add_frame(1, 4, k1, 5, t0 + 1000 * NS16, 64, 1);
        add_frame(0, 1, k1, 5, t0 + 2000 * NS16, 64, 1);
        add_frame(1, 5, k1, 5, t0 + 3000 * NS16, 64, 1);
      end
      // The recorded copy is retracted; the order then waits for the second
      // PENDING copy and samples it
      8: begin
        add_frame(0, 0, k1, 1, t0, 1500, 0);
        add_frame(0, 1, k1, 1, t0 + 100 * NS16, 1500, 1);
        add_frame(1, 4, k1, 1, t0 + 200 * NS16, 64, 1);
      end
      // An expired tick held for the guard is no duplicate partner of a
      // fresh tick (group 4, age limit about 100 us)
      9: begin
        add_frame(0, 0, k1, 4, t0, 64, 1);
        add_frame(0, 1, k1, 4, t0 + 101 * US16, 64, 1);
        add_frame(1, 4, k1, 4, t0 + 102 * US16, 64, 1);
      end
      // Time step between tick and order: latency in U, step flag set
      10: begin
        add_frame(0, 2, k1, 1, t0, 64, 1, 0, 2'd1, 1'b0);
        add_frame(1, 6, k1, 1, t0 + 600 * NS16, 64, 1, 0, 2'd2, 1'b1);
      end
      // The earlier copy arrives after the later one was matched: the
      // survivor keeps the flag (first-match repeat, all-match sample)
      11: begin
        for (int v = 0; v < 2; v++) begin
          bit [63:0] k;
          longint unsigned tb;
          k  = (v == 0) ? k1 : k2;
          tb = t0 + longint'(v) * 10 * US16;
          add_frame(0, 0, k, 1 + v, tb + 100 * NS16, 64, 1);
          add_frame(1, 4, k, 1 + v, tb + 1000 * NS16, 64, 1);
          add_frame(0, 1, k, 1 + v, tb, 64, 1, tb + 1500 * NS16);
          add_frame(1, 5, k, 1 + v, tb + 3000 * NS16, 64, 1);
        end
      end
      // The order's lookup meets the sweep of its bucket pair in the cycle
      // the tick becomes reclaimable: freed and counted once, no sample
      12: begin
        add_frame(0, 0, k1, 3, t0, 64, 1);
        add_simple(EV_SWEEP_SYNC, t0 + 100 * NS16, 0, 0, k1);
        add_frame(1, 4, k1, 3, ((t0 >> 10) + 16) << 10, 64, 1, ((t0 >> 10) + 17 + GUARD64) << 10);
      end
      // The long earlier tick commits after the later short one, and its
      // deadline has passed at the later SOF (group 3, about 1 us), so the
      // two are no copies: the later tick gives the sample, the earlier one
      // expires unmatched
      17: begin
        add_frame(0, 0, k1, 3, t0, 9000, 1);
        add_frame(0, 1, k1, 3, t0 + 1500 * NS16, 64, 1);
        add_frame(1, 4, k1, 3, t0 + 2000 * NS16, 64, 1);
        add_simple(EV_IDLE, t0 + 4000 * NS16, 0, 20 * US16);
      end
      // Three ticks in a chain: the middle one commits last and meets the
      // earlier VALID copy first, so it is the duplicate and the third
      // tick stays for the order
      18: begin
        add_frame(0, 0, k1, 3, t0, 64, 1);
        add_frame(0, 1, k1, 3, t0 + 800 * NS16, 9000, 1);
        add_frame(0, 2, k1, 3, t0 + 1500 * NS16, 64, 1);
        add_frame(1, 4, k1, 3, t0 + 1800 * NS16, 64, 1);
        add_simple(EV_IDLE, t0 + 5000 * NS16, 0, 20 * US16);
      end
      // The order of port 5 waits for the long tick of port 0 with its good
      // verdict in; the flush of port 5 retracts only the frame without a
      // verdict, and the order then samples the tick
      19: begin
        add_frame(0, 0, k1, 2, t0, 9000, 1);
        add_frame(1, 5, k1, 2, t0 + 200 * NS16, 64, 1);
        add_frame(0, 5, k2, 2, t0 + 400 * NS16, 9000, 2);
        add_simple(EV_FLUSH, t0 + 1000 * NS16, 5);
      end
      // A full bucket pair sends a tick to the stash, its commit follows
      // the insert directly, and a copy committed later is merged into it
      20: begin
        int n;
        back_to_back = 1;
        n = 2 * WAYS;
        for (int i = 0; i < n; i++) begin
          bit [63:0] k;
          k = {k1[63:40] + 24'(i + 1), k1[39:0]};
          add_frame(0, i % 4, k, 2, t0 + longint'(i) * 100 * NS16, 64, 1);
        end
        add_frame(0, 0, k1, 2, t0 + 2000 * NS16, 64, 1);
        add_frame(0, 1, k1, 2, t0 + 2100 * NS16, 64, 1);
        add_frame(1, 4, k1, 2, t0 + 2500 * NS16, 64, 1);
        add_simple(EV_IDLE, t0 + 3000 * NS16, 0, 200 * US16);
      end
      // The later copy sits VALID in the stash when the long earlier copy
      // commits, so the earlier one survives and the stash entry is freed
      21: begin
        int n;
        n = 2 * WAYS;
        for (int i = 0; i < n; i++) begin
          bit [63:0] k;
          k = {k1[63:40] + 24'(i + 1), k1[39:0]};
          add_frame(0, i % 4, k, 2, t0 + longint'(i) * 100 * NS16, 64, 1);
        end
        add_frame(0, 0, k1, 2, t0 + 2000 * NS16, 1500, 1);
        add_frame(0, 1, k1, 2, t0 + 2100 * NS16, 64, 1);
        add_frame(1, 4, k1, 2, t0 + 2800 * NS16, 64, 1);
        add_simple(EV_IDLE, t0 + 4000 * NS16, 0, 200 * US16);
      end
      // Orders of ports 5 and 6 hold ring index 0 at once. The order of port 5
      // waits on the long tick; the unmatched order of port 6 must not change
      // the wait record of port 5, so only the lookup counts a wait.
      22: begin
        add_frame(0, 0, k1, 1, t0, 9000, 1);
        add_frame(1, 5, k1, 1, t0 + 200 * NS16, 200, 1);
        add_frame(1, 6, k2, 1, t0 + 225 * NS16, 64, 1);
        add_simple(EV_IDLE, t0 + 4000 * NS16, 0, 20 * US16);
      end
      // Three commits while the long earlier copy is in flight, the second
      // with RESTART, so the later copy's generation no longer admits the
      // earlier one. A fourth commit follows once the earlier copy drained.
      // On a second key four commits fall between two short copies.
      24: begin
        longint unsigned t1;
        add_frame(0, 0, k1, 4, t0, 9000, 1);
        add_commit(t0 + 300 * NS16, 4, 0, 1563, 0);
        add_commit(t0 + 400 * NS16, 4, 0, 1563, 1);
        add_commit(t0 + 500 * NS16, 4, 0, 1563, 0);
        add_frame(0, 1, k1, 4, t0 + 600 * NS16, 64, 1);
        add_commit(t0 + 3500 * NS16, 4, 0, 1563, 0);
        add_frame(1, 4, k1, 4, t0 + 4000 * NS16, 64, 1);
        t1 = t0 + 6000 * NS16;
        add_frame(0, 2, k2, 4, t1, 64, 1);
        add_commit(t1 + 300 * NS16, 4, 0, 1563, 0);
        add_commit(t1 + 400 * NS16, 4, 0, 1563, 0);
        add_commit(t1 + 500 * NS16, 4, 0, 1563, 0);
        add_commit(t1 + 600 * NS16, 4, 0, 1563, 0);
        add_frame(0, 3, k2, 4, t1 + 800 * NS16, 64, 1);
        add_frame(1, 5, k2, 4, t1 + 1000 * NS16, 64, 1);
        add_frame(0, 2, k3, 4, t1 + 2000 * NS16, 64, 1);
        add_commit(t1 + 2300 * NS16, 4, 0, 1563, 0);
        add_commit(t1 + 2400 * NS16, 4, 0, 1563, 1);
        add_commit(t1 + 2500 * NS16, 4, 0, 1563, 0);
        add_commit(t1 + 2600 * NS16, 4, 0, 1563, 0);
        add_frame(0, 3, k3, 4, t1 + 2800 * NS16, 64, 1);
        add_frame(1, 6, k3, 4, t1 + 3000 * NS16, 64, 1);
      end
      // After a retired tick, 200 frames of port 0 take tags without reaching
      // the correlator. The order of port 1 then finds the long tick PENDING
      // and must hold its ring until port 0 retires that tick, so only its
      // lookup counts a wait.
      28: begin
        add_frame(0, 0, k2, 1, t0, 64, 1);
        add_simple(EV_TAG_GAP, t0 + 500 * NS16, 0, 200);
        add_frame(0, 0, k1, 1, t0 + 1000 * NS16, 9000, 1);
        add_frame(1, 1, k1, 1, t0 + 1200 * NS16, 64, 1);
        add_simple(EV_IDLE, t0 + 5000 * NS16, 0, 20 * US16);
      end
      // Port 5 is reset twice. Its first order after the first reset waits on
      // the long tick of port 0 and holds the ring, so the retract of the tick
      // cut by the second reset is still queued when the next tick of port 5
      // takes the same tag, key and group. A tick of port 1 whose key shares
      // only the left bucket sends the cut tick right and the new one left, to
      // the lower slot. The order of port 6 must sample the new tick.
      29: begin
        bit [63:0] k_left;
        k_left = {k1[63:22] + 42'd1, k1[21:12] + 10'd1, k1[11:0]};
        add_frame(0, 1, k_left, 2, t0, 64, 1);
        add_frame(0, 0, k2, 2, t0 + 50 * NS16, 9000, 1);
        add_simple(EV_TAG_RESTART, t0 + 100 * NS16, 5);
        add_frame(1, 5, k2, 2, t0 + 200 * NS16, 64, 1);
        add_frame(0, 5, k1, 2, t0 + 400 * NS16, 9000, 2);
        add_simple(EV_FLUSH, t0 + 700 * NS16, 5);
        add_simple(EV_TAG_RESTART, t0 + 710 * NS16, 5);
        add_simple(EV_TAG_GAP, t0 + 720 * NS16, 5, 1);
        add_frame(0, 5, k1, 2, t0 + 1000 * NS16, 64, 1);
        add_frame(1, 6, k1, 2, t0 + 4000 * NS16, 64, 1);
      end
      // As above, but the next tick of port 5 after the second reset takes
      // the cut tick's tag on a key of its own and ends 950 ns after the long
      // tick of port 0. The order of port 6 finds it PENDING and must hold its
      // ring until its verdict, although the cut tick with the same tag
      // retires first. Only its lookup counts a wait, and its bank sees one
      // order commit.
      30: begin
        timed = 1;
        back_to_back = 1;
        ops_checked = 1;
        add_frame(0, 0, k2, 2, t0 + 50 * NS16, 9000, 1);
        add_simple(EV_TAG_RESTART, t0 + 100 * NS16, 5);
        add_frame(1, 5, k2, 2, t0 + 200 * NS16, 64, 1);
        add_frame(0, 5, k1, 2, t0 + 400 * NS16, 9000, 2);
        add_simple(EV_FLUSH, t0 + 700 * NS16, 5);
        add_simple(EV_TAG_RESTART, t0 + 710 * NS16, 5);
        add_simple(EV_TAG_GAP, t0 + 720 * NS16, 5, 1);
        add_frame(0, 5, k3, 2, t0 + 1000 * NS16, 9000, 1);
        add_frame(1, 6, k3, 2, t0 + 1200 * NS16, 64, 1);
      end
      // Port 0 carries ticks and orders. Its order waits at the ring head on
      // the long tick of port 1. The replica of port 0 is then set back by
      // 2 us, so the long tick that follows in the ring has a SOF before the
      // order's. The order of port 6 finds that tick PENDING and must hold its
      // ring until port 0 retires the tick, so only the lookups count waits
      // and the bank of the tick sees one order commit from port 6.
      31: begin
        timed = 1;
        back_to_back = 1;
        ops_checked = 1;
        add_frame(0, 1, k2, 2, t0, 9000, 1);
        add_frame(1, 0, k2, 2, t0 + 100 * NS16, 64, 1);
        add_frame(0, 0, k1, 2, t0 + 300 * NS16, 9000, 1, 0, 2'd0, 1'b0, 2 * US16);
        add_frame(1, 6, k1, 2, t0 + 400 * NS16, 64, 1);
      end
      // The order of port 6 finds the tick of port 0 PENDING but waits behind
      // an order that holds its ring on the long tick of port 1. The tick
      // retires, and the ring of port 0 empties. The replica of port 0 is then
      // set back by 4 us, and a long frame of port 0 with an earlier SOF than
      // the tick is still in its ring when the order of port 6 reaches its
      // head. The order must commit at once and sample the tick (1 us age
      // limit), well before the tick is reclaimed 5.2 us after its SOF.
      32: begin
        timed = 1;
        back_to_back = 1;
        ops_checked = 1;
        add_frame(0, 0, k1, 3, t0, 1500, 1);
        add_frame(0, 1, k2, 2, t0 + 10 * NS16, 9000, 1);
        add_frame(1, 6, k2, 2, t0 + 100 * NS16, 64, 1);
        add_frame(1, 6, k1, 3, t0 + 200 * NS16, 64, 1);
        add_frame(0, 0, k3, 2, t0 + 2500 * NS16, 9000, 1, 0, 2'd0, 1'b0, 4 * US16);
        add_simple(EV_IDLE, t0 + 9000 * NS16, 0, 20 * US16);
      end
      // The order of port 0 holds its ring on the long tick of port 1, and a
      // short tick of port 0 waits behind it. 127 frames of port 0 then take
      // tags outside the correlator, so the next tick of port 0 takes the
      // seven low tag bits of the waiting tick. The order of port 6 finds the
      // waiting tick PENDING and must hold its ring until port 0 retires it.
      33: begin
        timed = 1;
        back_to_back = 1;
        ops_checked = 1;
        add_frame(0, 1, k2, 2, t0, 9000, 1);
        add_frame(1, 0, k2, 2, t0 + 100 * NS16, 64, 1);
        add_frame(0, 0, k1, 2, t0 + 200 * NS16, 64, 1);
        add_simple(EV_TAG_GAP, t0 + 300 * NS16, 0, 127);
        add_frame(0, 0, k3, 2, t0 + 400 * NS16, 64, 1);
        add_frame(1, 6, k1, 2, t0 + 500 * NS16, 64, 1);
      end
      // Port 0 holds its ring on the long bad tick of port 2 while four orders,
      // a fifth order and a tick queue behind. The order of port 1 finds that
      // tick PENDING and holds its ring. The replica of port 1 is then set
      // back by 1.5 us, so its four ticks carry SOFs before the four orders
      // of port 0. Once the long tick is retracted, the four orders take every
      // retry slot of port 0 waiting on ticks behind the order of port 1, and
      // the fifth order holds port 0. The four waits end when their ticks go
      // stale, and both rings must then drain, with the samples of the fifth
      // order and of the order of port 1.
      34: begin
        bit [63:0] k4, k5, k6;
        timed = 1;
        back_to_back = 1;
        k4 = new_key();
        k5 = new_key();
        k6 = new_key();
        add_frame(0, 3, k5, 2, t0, 64, 1);
        add_frame(0, 2, k1, 2, t0 + 20 * NS16, 9000, 0);
        add_frame(1, 0, k1, 2, t0 + 100 * NS16, 64, 1);
        add_frame(1, 0, k2, 2, t0 + 200 * NS16, 64, 1);
        add_frame(1, 0, k3, 2, t0 + 300 * NS16, 64, 1);
        add_frame(1, 0, k4, 2, t0 + 400 * NS16, 64, 1);
        add_frame(1, 0, k5, 2, t0 + 500 * NS16, 64, 1);
        add_frame(0, 0, k6, 2, t0 + 600 * NS16, 64, 1);
        add_frame(1, 1, k6, 2, t0 + 700 * NS16, 64, 1);
        add_frame(0, 1, k1, 2, t0 + 800 * NS16, 64, 1, 0, 2'd0, 1'b0, 1500 * NS16);
        add_frame(0, 1, k2, 2, t0 + 900 * NS16, 64, 1, 0, 2'd0, 1'b0, 1500 * NS16);
        add_frame(0, 1, k3, 2, t0 + 1000 * NS16, 64, 1, 0, 2'd0, 1'b0, 1500 * NS16);
        add_frame(0, 1, k4, 2, t0 + 1100 * NS16, 64, 1, 0, 2'd0, 1'b0, 1500 * NS16);
        add_simple(EV_DRAIN, t0 + 8400 * NS16, 0, 1000);
      end
      // An order of port 0 retires with a SOF 700 ns after that of a tick of
      // port 0 held in the ring behind a second order, which waits on the
      // long tick of port 2. The replica of port 0 was set back by 1 us
      // between the two orders. 127 frames of port 0 then take tags outside
      // the correlator, so the next tick of port 0 takes the mark of the held
      // tick. The order of port 6 finds that tick PENDING, and the SOF rule
      // ends its wait at once, so its order commit is issued again while the
      // tick stays PENDING, until the long tick of port 2 retires.
      35: begin
        bit [63:0] k4;
        timed = 1;
        back_to_back = 1;
        ops_checked = 1;
        marks_modeled = 1;
        k4 = new_key();
        add_frame(0, 1, k2, 2, t0, 1500, 1);
        add_frame(1, 0, k2, 2, t0 + 100 * NS16, 64, 1);
        add_frame(0, 2, k3, 2, t0 + 250 * NS16, 9000, 1, 0, 2'd0, 1'b0, US16);
        add_frame(1, 0, k3, 2, t0 + 300 * NS16, 64, 1, 0, 2'd0, 1'b0, US16);
        add_frame(0, 0, k1, 2, t0 + 400 * NS16, 64, 1, 0, 2'd0, 1'b0, US16);
        add_simple(EV_TAG_GAP, t0 + 500 * NS16, 0, 127);
        add_frame(0, 0, k4, 2, t0 + 600 * NS16, 64, 1, 0, 2'd0, 1'b0, US16);
        add_frame(1, 6, k1, 2, t0 + 700 * NS16, 64, 1);
      end
      // Ports 0, 1, 2 and 6 are set back by 1.4 us. The order of port 0 holds
      // its ring on the tick of port 1 with a short tick of port 0 (1 us age
      // limit) behind it, and 127 frames of port 0 later the next tick takes
      // the short tick's mark. The order of port 6 finds the short tick PENDING
      // but waits behind an order on the long tick of port 2. Port 0 then
      // retires everything, is set back by another 2.6 us and takes a short
      // and a long tick, both with SOFs before the short tick's. When the
      // order of port 6 reaches its head, the SOF rule holds it until the long
      // tick retires, after the short tick has become reclaimable, so it counts
      // as unmatched and the short tick expires.
      36: begin
        bit [63:0] k4, k5, k6;
        longint unsigned back;
        timed = 1;
        back_to_back = 1;
        ops_checked = 1;
        marks_modeled = 1;
        k4 = new_key();
        k5 = new_key();
        k6 = new_key();
        back = 1400 * NS16;
        add_frame(0, 1, k2, 2, t0, 3000, 1, 0, 2'd0, 1'b0, back);
        add_frame(1, 0, k2, 2, t0 + 100 * NS16, 64, 1, 0, 2'd0, 1'b0, back);
        add_frame(0, 0, k1, 3, t0 + 200 * NS16, 64, 1, 0, 2'd0, 1'b0, back);
        add_simple(EV_TAG_GAP, t0 + 300 * NS16, 0, 127);
        add_frame(0, 0, k3, 2, t0 + 400 * NS16, 64, 1, 0, 2'd0, 1'b0, back);
        add_frame(0, 2, k4, 2, t0 + 450 * NS16, 9000, 1, 0, 2'd0, 1'b0, back);
        add_frame(1, 6, k4, 2, t0 + 500 * NS16, 64, 1, 0, 2'd0, 1'b0, back);
        add_frame(1, 6, k1, 3, t0 + 600 * NS16, 64, 1, 0, 2'd0, 1'b0, back);
        add_frame(0, 0, k5, 2, t0 + 1500 * NS16, 64, 1, 0, 2'd0, 1'b0, 4 * US16);
        add_frame(0, 0, k6, 2, t0 + 1700 * NS16, 9000, 1, 0, 2'd0, 1'b0, 4 * US16);
      end
      // Age limits of 32,767, 32,740 and 32,704 units (groups 6 to 8): the
      // reclaim point lies past half the 16-bit serial range after the tick,
      // so it must not read as passed. Three orders per tick, one unmatched
      // tick per group, and a tick of group 6 sent to the stash by eight
      // fillers on its bucket pair. Nothing expires in the first 2 ms.
      37: begin
        bit [63:0] k_stash;
        int ages[3] = '{32767, 32740, 32704};
        for (int g = 0; g < 3; g++) add_commit(t0 + longint'(g) * NS16, 6 + g, 1, ages[g], 0);
        for (int g = 0; g < 3; g++) begin
          bit [63:0] k_tick, k_lone;
          longint unsigned tb;
          k_tick = new_key();
          k_lone = new_key();
          tb = t0 + 100 * NS16 + longint'(g) * 5 * US16;
          add_frame(0, 0, k_tick, 6 + g, tb, 64, 1);
          add_frame(0, 1, k_lone, 6 + g, tb + 200 * NS16, 64, 1);
          add_frame(1, 4, k_tick, 6 + g, tb + 1000 * NS16, 64, 1);
          add_frame(1, 5, k_tick, 6 + g, tb + 1300 * NS16, 64, 1);
          add_frame(1, 6, k_tick, 6 + g, tb + 1600 * NS16, 64, 1);
        end
        k_stash = new_key();
        for (int i = 0; i < 2 * WAYS; i++) begin
          bit [63:0] k;
          k = {k_stash[63:40] + 24'(i + 1), k_stash[39:0]};
          add_frame(0, i % 4, k, 6, t0 + 20 * US16 + longint'(i) * 100 * NS16, 64, 1);
        end
        add_frame(0, 0, k_stash, 6, t0 + 22 * US16, 64, 1);
        add_frame(1, 7, k_stash, 6, t0 + 23 * US16, 64, 1);
        add_simple(EV_IDLE, t0 + 30 * US16, 0, 1000 * US16);
      end
      38: add_simple(EV_IDLE, now16 + 10 * NS16, 0, 1000 * US16);
      39: add_simple(EV_IDLE, now16 + 10 * NS16, 0, 200 * US16);
      13: random_traffic(frames_total);
      15: add_simple(EV_IDLE, now16 + 100 * NS16, 0, 300 * US16);
      default: ;
    endcase
  endfunction

  // --------------------------------------------------------------------------
  // Random traffic
  // --------------------------------------------------------------------------

  // Ticks on ports 0 to 3 (some as A/B copies), orders on ports 4 to 7; all
  // orders of one key on one port so that first-match has a single order.
  function automatic void random_traffic(int frames_total);
    bit [63:0] keys[$];
    int key_port[$];
    int key_group[$];
    longint unsigned port_free[8];
    longint unsigned t;
    for (int p = 0; p < 8; p++) port_free[p] = now16 + 100 * NS16;
    t = now16 + 100 * NS16;
    for (int n = 0; n < frames_total; n++) begin
      int kind, port, len, group, ki;
      bit good;
      t += longint'($urandom_range(2000, 20)) * NS16;
      kind = $urandom_range(99);
      len  = ($urandom_range(9) < 7) ? 64 : $urandom_range(1500, 65);
      good = $urandom_range(99) < 90;
      if (kind < 45 || keys.size() == 0) begin
        // tick, sometimes with a copy on another feed
        bit [63:0] k;
        if (keys.size() > 0 && $urandom_range(99) < 20) begin
          ki    = $urandom_range(keys.size() - 1);
          k     = keys[ki];
          group = key_group[ki];
        end else begin
          k = new_key();
          if ($urandom_range(99) < 30) k[1:0] = 2'd1;  // crowd one bank
          // groups 0 to 2 mostly, sometimes the 1 us group 3
          group = ($urandom_range(9) == 0) ? 3 : $urandom_range(2);
          keys.push_back(k);
          key_port.push_back(4 + $urandom_range(3));
          key_group.push_back(group);
        end
        port = $urandom_range(3);
        if (port_free[port] > t) continue;
        add_frame(0, port, k, group, t, len, int'(good));
        port_free[port] = t + BYTE16 * longint'(len) + 20 * NS16;
        if ($urandom_range(99) < 30) begin
          int p2;
          longint unsigned t2;
          p2  = (port + 1) % 4;
          t2  = t + longint'($urandom_range(300)) * NS16;
          len = ($urandom_range(1) == 0) ? 64 : $urandom_range(1500, 129);
          if (port_free[p2] <= t2) begin
            add_frame(0, p2, k, group, t2, len, int'($urandom_range(99) < 90));
            port_free[p2] = t2 + BYTE16 * longint'(len) + 20 * NS16;
          end
        end
      end else begin
        // mostly recent keys, so that most orders find a tick
        ki = ($urandom_range(99) < 80) ? keys.size() - 1 -
            $urandom_range(keys.size() < 6 ? keys.size() - 1 : 5) : $urandom_range(keys.size() - 1);
        port = key_port[ki];
        group = key_group[ki];
        if (port_free[port] > t) continue;
        len = ($urandom_range(9) < 8) ? 64 : $urandom_range(400, 65);
        add_frame(1, port, keys[ki], group, t, len, int'(good));
        port_free[port] = t + BYTE16 * longint'(len) + 20 * NS16;
      end
    end
  endfunction

  // Register decode errors
  task automatic case_register_errors();
    bit [31:0] v;
    bit        error;
    bit [15:0] offsets[4] = '{16'h0008, R_STATUS, R_ACTIVE, R_GROUP + 16'h40};
    bit        writes [4] = '{0, 1, 1, 0};
    for (int i = 0; i < 4; i++) begin
      reg_access(writes[i], offsets[i], 32'h1, v, error);
      if (!error) fail($sformatf("access %0d to 0x%h gave no error", writes[i], offsets[i]));
    end
  endtask

  // --------------------------------------------------------------------------
  // Full rate: four tick ports and four order ports of 64-byte frames
  // --------------------------------------------------------------------------

  // 84 bytes on the wire at 0.32 ns a byte is 26.88 ns, in 1/16 ns
  localparam longint unsigned FRAME16 = 430;

  bit free_run = 0;
  int third = 0;

  always @(posedge clk) begin
    if (free_run) begin
      now16 <= now16 + ((third == 2) ? 34 : 33);
      third <= (third == 2) ? 0 : third + 1;
    end
  end

  typedef struct {
    longint unsigned t;
    int              port;
    bit              is_order;
    bit [63:0]       key;
    longint unsigned sof16;
    bit [7:0]        tag;
    bit              good;
  } stream_t;

  stream_t stream           [$];
  bit      stream_sent      [$];

  bit      abort_stream = 0;
  int      abort_after = 0;

  task automatic stream_traffic(int per_port, int group, longint unsigned delay16);
    longint unsigned base;
    longint unsigned late_max;
    longint unsigned start_cycle;
    int stalls;
    bit [31:0] v;

    // counters restart here together with the model's
    reg_write(R_CONTROL, 32'd1);
    zero_counts();

    base = now16 + 200 * NS16;
    for (int i = 0; i < per_port; i++) begin
      for (int p = 0; p < 4; p++) begin
        stream_t e;
        bit [63:0] k;
        k = {32'($urandom), 32'($urandom)};
        e = '{
            t: 0,
            port: p,
            is_order: 0,
            key: k,
            sof16: base + longint'(i) * FRAME16 + longint'(p) * 97,
            tag: 0,
            good: 1
        };
        e.t = e.sof16 + 64 * BYTE16;
        stream.push_back(e);
        e.port = 4 + p;
        e.is_order = 1;
        e.sof16 = e.sof16 + delay16 + longint'(p) * 41;
        e.t = e.sof16 + 64 * BYTE16;
        stream.push_back(e);
      end
    end
    start_cycle = cycle;
    drive_stream(group, stalls, late_max);
    if (abort_stream) begin
      stream.delete();
      stream_sent.delete();
      return;
    end
    settle();
    free_run = 0;

    $display(
        "stream: %0d frames in %0d cycles, %0d descriptor stall cycles, latest descriptor %0d ns late",
        stream.size(), cycle - start_cycle, stalls, late_max / NS16);
    reg_read(R_CYCLES, v);
    for (int b = 0; b < NB; b++) begin
      bit [31:0] ops;
      bit [31:0] peak;
      reg_read(R_OPS + 16'(8 * b), ops);
      reg_read(R_PEAK + 16'(4 * b), peak);
      $display("stream: bank %0d utilization %0d.%02d ops per cycle, stash peak %0d", b, ops / v,
               (ops % v) * 100 / v, peak);
    end
    // the descriptor lane must keep pace: no more than one frame time behind
    if (late_max > FRAME16)
      fail($sformatf("descriptors fell %0d ns behind the line rate", late_max / NS16));
    stream.delete();
    stream_sent.delete();
  endtask

  // Longest wait of one descriptor and of one verdict at the intake, in core
  // cycles, of the last stream
  int desc_wait_max;
  int vrd_wait_max;

  // Descriptors and verdicts of the stream list at their times, with the
  // time base running at the core clock
  task automatic drive_stream(int group, output int stalls, output longint unsigned late_max);
    longint unsigned late;
    stream.sort() with (item.t);
    foreach (stream[i]) begin
      stream[i].tag = tag_next[stream[i].port];
      tag_next[stream[i].port]++;
      stream_sent.push_back(0);
    end

    late_max = 0;
    stalls = 0;
    desc_wait_max = 0;
    vrd_wait_max = 0;
    free_run = 1;
    fork
      begin : descriptors
        int i;
        int waited;
        i = 0;
        @(posedge clk);
        while (i < stream.size() && !abort_stream) begin
          if (now16 >= stream[i].t) begin
            drive_desc(stream[i].is_order, stream[i].port, stream[i].tag, stream[i].key, group,
                       stream[i].sof16, 0, 1);
            @(posedge clk);
            waited = 0;
            while (!desc_ready) begin
              stalls++;
              waited++;
              @(posedge clk);
            end
            if (waited > desc_wait_max) desc_wait_max = waited;
            void'(model_desc(
                stream[i].is_order,
                stream[i].port,
                stream[i].tag,
                stream[i].key,
                group,
                stream[i].sof16,
                0,
                1
            ));
            late = now16 - stream[i].t;
            if (late > late_max) late_max = late;
            stream_sent[i] = 1;
            i++;
          end else begin
            desc_valid <= 1'b0;
            @(posedge clk);
          end
        end
        desc_valid <= 1'b0;
      end
      begin : verdicts
        int i;
        int waited;
        i = 0;
        @(posedge clk);
        while (i < stream.size() && !abort_stream) begin
          if (stream_sent[i] && now16 >= stream[i].t + NS16) begin
            vrd_valid <= 1'b1;
            vrd       <= '0;
            vrd.kind  <= VERDICT_END;
            vrd.port  <= 3'(stream[i].port);
            vrd.tag   <= stream[i].tag;
            vrd.good  <= stream[i].good;
            waited = -1;
            do begin
              @(posedge clk);
              waited++;
            end while (!vrd_ready);
            if (waited > vrd_wait_max) vrd_wait_max = waited;
            model_verdict(stream[i].port, stream[i].tag, stream[i].good);
            i++;
          end else begin
            vrd_valid <= 1'b0;
            @(posedge clk);
          end
        end
        vrd_valid <= 1'b0;
      end
      begin : abort
        if (abort_after > 0) begin
          repeat (abort_after) @(posedge clk);
          abort_stream = 1;
        end
      end
    join
  endtask

  // --------------------------------------------------------------------------
  // Orders for one key at line rate
  // --------------------------------------------------------------------------

  // Intake budget of the verdict lane for a wait on a bank queue
  localparam int INTAKE_WAIT_MAX = 20;

  // One committed tick, then back-to-back 64-byte orders for its key on each
  // order port, one every 26.88 ns a port. Every operation goes to one bucket
  // pair, so the bank must issue them at line rate. Every order gives a
  // sample, and no descriptor or verdict waits past the intake budget.
  task automatic one_key_traffic(int per_port, int ports, int group);
    bit [63:0] k;
    bit [7:0] tag;
    longint unsigned base;
    longint unsigned late_max;
    longint unsigned start_cycle;
    int stalls;

    reg_write(R_CONTROL, 32'd1);
    zero_counts();

    k = new_key();
    send_desc(0, 0, k, group, now16, tag);
    send_verdict(0, tag, 1);
    advance_to(now16 + 500 * NS16);

    base = now16 + 100 * NS16;
    for (int i = 0; i < per_port; i++) begin
      for (int p = 1; p <= ports; p++) begin
        stream_t e;
        e = '{
            t: 0,
            port: p,
            is_order: 1,
            key: k,
            sof16: base + longint'(i) * FRAME16 + longint'(p) * 29,
            tag: 0,
            good: 1
        };
        e.t = e.sof16 + 64 * BYTE16;
        stream.push_back(e);
      end
    end

    start_cycle = cycle;
    drive_stream(group, stalls, late_max);
    settle();
    free_run = 0;

    $display(
        "one key: %0d orders on %0d ports in %0d cycles, %0d descriptor stall cycles, longest waits %0d (descriptor) and %0d (verdict) cycles",
        stream.size(), ports, cycle - start_cycle, stalls, desc_wait_max, vrd_wait_max);
    check_intake("one key", late_max);
    stream.delete();
    stream_sent.delete();
  endtask

  task automatic check_intake(string where, longint unsigned late_max);
    if (desc_wait_max > INTAKE_WAIT_MAX)
      fail($sformatf("%s: a descriptor waited %0d cycles, budget %0d", where, desc_wait_max,
                     INTAKE_WAIT_MAX));
    if (vrd_wait_max > INTAKE_WAIT_MAX)
      fail($sformatf("%s: a verdict waited %0d cycles, budget %0d", where, vrd_wait_max,
                     INTAKE_WAIT_MAX));
    if (late_max > FRAME16)
      fail($sformatf("%s: descriptors fell %0d ns behind the line rate", where, late_max / NS16));
  endtask

  // --------------------------------------------------------------------------
  // Ticks of one key at line rate
  // --------------------------------------------------------------------------

  // Ticks are numbered from 1 in SOF order over every feed port, and with
  // bad_every set each bad_every-th one has a bad FCS
  function automatic stream_t tick_entry(bit [63:0] key, int port, longint unsigned sof16,
                                         int number, int bad_every);
    stream_t e;
    e = '{
        t: sof16 + 64 * BYTE16,
        port: port,
        is_order: 0,
        key: key,
        sof16: sof16,
        tag: 0,
        good: !(bad_every > 0 && number % bad_every == 0)
    };
    return e;
  endfunction

  // Counters read from the core against the figures the stimulus gives under
  // all-match
  task automatic check_key_counts(string where, int duplicates, int retracts, int samples);
    bit [31:0] v;
    int index[5] = '{0, 2, 3, 4, 5};
    string names[5] = '{"unmatched", "table_full", "duplicates", "repeats", "retracts"};
    int want[5];
    want = '{0, 0, duplicates, 0, retracts};
    for (int i = 0; i < 5; i++) begin
      reg_read(R_UNMATCHED + 16'(4 * index[i]), v);
      if (v != 32'(want[i])) fail($sformatf("%s: %s = %0d, want %0d", where, names[i], v, want[i]));
    end
    reg_read(R_SAMPLES, v);
    if (v != 32'(samples)) fail($sformatf("%s: samples = %0d, want %0d", where, v, samples));
  endtask

  // Back-to-back 64-byte ticks of one key on the feed ports, then one order
  // 1 us after the last tick. Each tick is an insert and a tick commit or
  // retract on one bucket pair, and both hold the pair to their write-back,
  // so this loads the bank harder than the orders of one_key_traffic.
  task automatic one_tick_traffic(int per_port, int ports, int group, int bad_every);
    bit [63:0] k;
    stream_t e;
    longint unsigned base;
    longint unsigned last16;
    longint unsigned late_max;
    longint unsigned start_cycle;
    int stalls;
    int ticks;
    int bad;

    reg_write(R_CONTROL, 32'd1);
    zero_counts();

    k = new_key();
    base = now16 + 100 * NS16;
    ticks = 0;
    bad = 0;
    for (int i = 0; i < per_port; i++) begin
      for (int p = 0; p < ports; p++) begin
        last16 = base + longint'(i) * FRAME16 + longint'(p) * 3 * NS16;
        ticks++;
        e = tick_entry(k, p, last16, ticks, bad_every);
        if (!e.good) bad++;
        stream.push_back(e);
      end
    end

    e = '{t: 0, port: NP - 1, is_order: 1, key: k, sof16: last16 + US16, tag: 0, good: 1};
    e.t = e.sof16 + 64 * BYTE16;
    stream.push_back(e);

    start_cycle = cycle;
    drive_stream(group, stalls, late_max);
    settle();
    free_run = 0;

    $display(
        "one tick: %0d ticks (%0d bad) on %0d ports in %0d cycles, %0d descriptor stall cycles, longest waits %0d (descriptor) and %0d (verdict) cycles, latest descriptor %0d ns late",
        ticks, bad, ports, cycle - start_cycle, stalls, desc_wait_max, vrd_wait_max,
        late_max / NS16);
    check_intake("one tick", late_max);
    check_key_counts("one tick", ticks - bad - 1, bad, 1);
    stream.delete();
    stream_sent.delete();
  endtask

  // Ticks of one key on ports 0 and 1 and orders of the key on ports 4 and 5,
  // all back to back, the orders from 200 ns after the first tick. Every
  // order's earliest candidate is the first tick, so under all-match every
  // order gives a sample.
  task automatic one_key_mixed_traffic(int per_port, int group, int bad_every);
    bit [63:0] k;
    stream_t e;
    longint unsigned base;
    longint unsigned late_max;
    longint unsigned start_cycle;
    int stalls;
    int ticks;
    int bad;

    reg_write(R_CONTROL, 32'd1);
    zero_counts();

    k = new_key();
    base = now16 + 100 * NS16;
    ticks = 0;
    bad = 0;
    for (int i = 0; i < per_port; i++) begin
      for (int p = 0; p < 2; p++) begin
        ticks++;
        e = tick_entry(k, p, base + longint'(i) * FRAME16 + longint'(p) * 3 * NS16, ticks,
                       bad_every);
        if (!e.good) bad++;
        stream.push_back(e);
      end
      for (int p = 0; p < 2; p++) begin
        e = '{
            t: 0,
            port: 4 + p,
            is_order: 1,
            key: k,
            sof16: base + 200 * NS16 + longint'(i) * FRAME16 + longint'(p) * 3 * NS16,
            tag: 0,
            good: 1
        };
        e.t = e.sof16 + 64 * BYTE16;
        stream.push_back(e);
      end
    end

    start_cycle = cycle;
    drive_stream(group, stalls, late_max);
    settle();
    free_run = 0;

    $display(
        "one key mixed: %0d ticks (%0d bad) and %0d orders in %0d cycles, %0d descriptor stall cycles, longest waits %0d (descriptor) and %0d (verdict) cycles, latest descriptor %0d ns late",
        ticks, bad, 2 * per_port, cycle - start_cycle, stalls, desc_wait_max, vrd_wait_max,
        late_max / NS16);
    check_intake("one key mixed", late_max);
    check_key_counts("one key mixed", ticks - bad - 1, bad, 2 * per_port);
    stream.delete();
    stream_sent.delete();
  endtask

  // --------------------------------------------------------------------------
  // Back-to-back lookups into one bank
  // --------------------------------------------------------------------------

  // Key i of a burst, in bank 0 with buckets of its own on both halves
  function automatic bit [63:0] burst_key(int i);
    return (64'(i + 1) << 22) | (64'((3 * i + 1) % BPH) << 12) | (64'(i % BPH) << 2);
  endfunction

  // Order descriptors arrive one per cycle, all in bank 0 and each in buckets
  // of its own, so the bank must issue one lookup per cycle and pass every
  // result on, or its queue fills and the intake stalls. Only the sweeps take
  // issue slots, a few in the whole burst, which the queue absorbs.
  // With matched set, a committed tick waits on every key, so every order
  // commit gives a sample. A bank queue too shallow to absorb the sweeps may
  // stall the intake for at most sweep_stalls cycles per sweep of the burst.
  task automatic burst_traffic(int count, int group, bit matched, int sweep_stalls);
    longint unsigned start_cycle;
    longint unsigned sof16;
    int stalls;
    int allowed;
    bit [7:0] tags[$];
    int ports[$];

    reg_write(R_CONTROL, 32'd1);
    zero_counts();

    // Ticks on the burst keys
    if (matched) begin
      for (int i = 0; i < count; i++) begin
        bit [63:0] k;
        bit [ 7:0] tag;
        k = burst_key(i);
        send_desc(0, i % NP, k, group, now16, tag);
        send_verdict(i % NP, tag, 1);
      end
      advance_to(now16 + 1000 * NS16);
    end

    sof16  = now16;
    stalls = 0;
    @(posedge clk);
    start_cycle = cycle;
    for (int i = 0; i < count; i++) begin
      bit [63:0] k;
      int port;
      bit [7:0] tag;
      k = burst_key(i);
      port = i % NP;
      tag = tag_next[port];
      tag_next[port]++;
      drive_desc(1, port, tag, k, group, sof16, 0, 1);
      @(posedge clk);
      while (!desc_ready) begin
        stalls++;
        @(posedge clk);
      end
      void'(model_desc(1, port, tag, k, group, sof16, 0, 1));
      tags.push_back(tag);
      ports.push_back(port);
    end
    desc_valid <= 1'b0;

    // One sweep per bank every 64 core cycles
    allowed = sweep_stalls * int'((cycle - start_cycle + 63) / 64);
    $display("burst: %0d lookups into bank 0 in %0d cycles, %0d descriptor stall cycles", count,
             cycle - start_cycle, stalls);
    if (stalls > allowed)
      fail($sformatf("burst: %0d descriptor stall cycles, want at most %0d", stalls, allowed));

    back_to_back = 1;
    foreach (tags[i]) send_verdict(ports[i], tags[i], 1);
    back_to_back = 0;
    settle();
  endtask

  // --------------------------------------------------------------------------
  // Results held behind a stalled sample output
  // --------------------------------------------------------------------------

  // Result queue depth of a bank, D = P + 2 + (B - 1) with P = L + 4, where L
  // is the number of levels of a four-input tree over 2W + S slots
  function automatic int pipeline_stages();
    int slots;
    int levels;
    slots  = 2 * WAYS + NS;
    levels = 0;
    while (slots > 1) begin
      slots = (slots + 3) / 4;
      levels++;
    end
    return levels + 4;
  endfunction

  function automatic int result_depth();
    return pipeline_stages() + 2 + NB - 1;
  endfunction

  // One tick, then all-match orders on its key with the sample output held
  // low. Their results fill the sample FIFO and then the result queue of the
  // bank, which must stop issuing when its credits run out. Every sample
  // leaves once the output runs again.
  task automatic held_results(int count, int group, int hold_cycles);
    bit [63:0] k;
    bit [7:0] tag;
    bit [7:0] tags[$];
    int ports[$];
    int saved_pct;
    int taken;
    bit holding;

    reg_write(R_CONTROL, 32'd1);
    zero_counts();

    k = new_key();
    send_desc(0, 0, k, group, now16, tag);
    send_verdict(0, tag, 1);
    advance_to(now16 + 1000 * NS16);

    saved_pct = smp_ready_pct;
    smp_ready_pct = 0;
    holding = 1;
    taken = 0;
    fork
      begin
        repeat (hold_cycles) @(posedge clk);
        smp_ready_pct = saved_pct;
        holding = 0;
      end
    join_none

    back_to_back = 1;
    for (int i = 0; i < count; i++) begin
      int port;
      port = 1 + i % (NP - 1);
      advance_to(now16 + 8 * NS16);
      send_desc(1, port, k, group, now16, tag);
      tags.push_back(tag);
      ports.push_back(port);
    end
    foreach (tags[i]) begin
      send_verdict(ports[i], tags[i], 1);
      if (holding) taken++;
    end
    back_to_back = 0;
    while (holding) @(posedge clk);

    // More committed orders than the sample FIFO and the result queue can
    // hold together, so the credits must have run out during the hold
    $display("held results: %0d of %0d order verdicts taken while the sample output was held",
             taken, count);
    if (taken < CFG.sample_fifo_depth + result_depth() + 1)
      fail($sformatf("held results: only %0d verdicts taken during the hold", taken));
    settle();
  endtask

  // --------------------------------------------------------------------------
  // Lookups into one bank through a wait at the merge
  // --------------------------------------------------------------------------

  // Three orders wait in banks 1 to 3. Lookups then arrive in bank 0 at one
  // per cycle, and a quarter of the way through, the verdicts of the three
  // orders arrive back to back, so the merge serves each other bank once
  // while bank 0 streams. Bank 0 must keep issuing through that wait, and a
  // burst between two sweeps leaves nothing else that could stall the intake.
  task automatic merge_wait_traffic(int count, int group);
    bit [63:0] k;
    bit [7:0] tag;
    bit [7:0] wait_tags[3];
    bit [7:0] tags[$];
    int ports[$];
    int stalls;
    longint unsigned start_cycle;
    longint unsigned sof16;

    reg_write(R_CONTROL, 32'd1);
    zero_counts();

    for (int b = 1; b < 4; b++) begin
      k = new_key();
      k[1:0] = 2'(b);
      send_desc(1, b, k, group, now16, wait_tags[b-1]);
    end
    advance_to(now16 + 100 * NS16);

    // The sweep timer of bank 0 is read only to start the burst just after a
    // sweep, so that the burst ends before the next one
    sof16 = now16;
    stalls = 0;
    back_to_back = 1;
    do @(posedge clk); while (int'(u_dut.g_bank[0].u_bank.sweep_timer_q) != 1);
    start_cycle = cycle;
    for (int i = 0; i < count; i++) begin
      int port;
      k = (64'(i + 1) << 22) | (64'((3 * i + 1) % BPH) << 12) | (64'(i % BPH) << 2);
      port = i % NP;
      tag = tag_next[port];
      tag_next[port]++;
      if (i == count / 4) begin
        fork
          for (int b = 1; b < 4; b++) send_verdict(b, wait_tags[b-1], 1);
        join_none
      end
      drive_desc(1, port, tag, k, group, sof16, 0, 1);
      @(posedge clk);
      while (!desc_ready) begin
        stalls++;
        @(posedge clk);
      end
      void'(model_desc(1, port, tag, k, group, sof16, 0, 1));
      tags.push_back(tag);
      ports.push_back(port);
    end
    desc_valid <= 1'b0;
    $display("merge wait: %0d lookups into bank 0 in %0d cycles, %0d descriptor stall cycles",
             count, cycle - start_cycle, stalls);
    if (stalls != 0) fail($sformatf("merge wait: %0d descriptor stall cycles, want 0", stalls));

    foreach (tags[i]) send_verdict(ports[i], tags[i], 1);
    back_to_back = 0;
    settle();
  endtask

  // --------------------------------------------------------------------------
  // Operations right behind a change to their bucket pair
  // --------------------------------------------------------------------------

  function automatic stream_t short_frame(bit is_order, int port, bit [63:0] key,
                                          longint unsigned sof16);
    stream_t e;
    e = '{
        t: sof16 + 64 * BYTE16,
        port: port,
        is_order: is_order,
        key: key,
        sof16: sof16,
        tag: 0,
        good: 1
    };
    return e;
  endfunction

  task automatic run_burst(int group, string where);
    int stalls;
    longint unsigned late_max;
    drive_stream(group, stalls, late_max);
    settle();
    free_run = 0;
    $display("%s: %0d frames, %0d descriptor stall cycles", where, stream.size(), stalls);
    stream.delete();
    stream_sent.delete();
  endtask

  // The bucket pair and the stash of one bank are filled first. In each
  // round a tick, an order, a tick and an order of a new key on that pair
  // follow each other a few ns apart, so each order's lookup is issued while
  // the failed insert ahead of it is still in the pipeline. Both ticks count
  // as table full and both orders as unmatched, with nothing waited for.
  task automatic full_pair_orders(int rounds, int group);
    bit [63:0] k0;
    bit [7:0] tag;
    longint unsigned base;

    reg_write(R_CONTROL, 32'd1);
    zero_counts();

    k0 = new_key();
    for (int i = 0; i < 2 * WAYS + NS; i++) begin
      bit [63:0] k;
      k = {k0[63:40] + 24'(i + 1), k0[39:0]};
      send_desc(0, i % 4, k, group, now16, tag);
      send_verdict(i % 4, tag, 1);
      advance_to(now16 + 100 * NS16);
    end

    base = now16 + 100 * NS16;
    for (int r = 0; r < rounds; r++) begin
      bit [63:0] k;
      longint unsigned b;
      longint unsigned d;
      k = {k0[63:40] + 24'(100 + r), k0[39:0]};
      b = base + longint'(r) * US16 + longint'(r) * 7;
      d = longint'(2 + r % 3) * NS16;
      stream.push_back(short_frame(0, 0, k, b));
      stream.push_back(short_frame(1, 4, k, b + d));
      stream.push_back(short_frame(0, 1, k, b + 2 * d));
      stream.push_back(short_frame(1, 5, k, b + 3 * d));
    end
    run_burst(group, "full pair");
  endtask

  // At the reduced size the left bucket takes only the low bits of
  // key[11:2], so a key that differs from another only above them compares
  // equal to it in the left half and unequal in the right half and the
  // stash. A tick of one key is sent to the right half by a filler in its
  // left bucket, and an order of the other key follows it within a few ns.
  // The order must find no candidate and wait for nothing.
  task automatic alias_orders(int rounds, int group);
    bit [63:0] ticks[$];
    bit [7:0] tag;
    longint unsigned base;

    reg_write(R_CONTROL, 32'd1);
    zero_counts();

    for (int r = 0; r < rounds; r++) begin
      bit [63:0] k;
      bit [63:0] filler;
      k = new_key();
      filler = {k[63:22] + 42'd1, k[21:12] ^ 10'h1, k[11:0]};
      send_desc(0, 2, filler, group, now16, tag);
      send_verdict(2, tag, 1);
      advance_to(now16 + 100 * NS16);
      ticks.push_back(k);
    end

    base = now16 + 100 * NS16;
    foreach (ticks[r]) begin
      longint unsigned b;
      b = base + longint'(r) * US16 + longint'(r) * 7;
      stream.push_back(short_frame(0, 0, ticks[r], b));
      stream.push_back(short_frame(
                       1, 4, ticks[r] ^ (64'(1) << (2 + LBW)), b + longint'(1 + r % 4) * NS16));
    end
    run_burst(group, "alias");
  endtask

  // A committed tick of a 1 us group is left until its deadline plus the
  // guard have passed, so the next insert on its bucket pair takes its way.
  // The bank is first stopped by all-match orders of another key whose
  // samples are held at the output, so that the insert, the commit of the
  // new tick and the lookup of an order for it are queued and then issued
  // back to back. The order must sample the new tick, and only the old tick
  // may count as expired.
  task automatic refill_rounds(int rounds);
    bit [7:0] tag;
    bit [7:0] tags[$];
    int ports[$];
    int saved_pct;
    int held;
    bit holding;

    reg_write(R_CONTROL, 32'd1);
    zero_counts();
    saved_pct = smp_ready_pct;
    held = CFG.sample_fifo_depth + result_depth() + 1;

    for (int r = 0; r < rounds; r++) begin
      bit [63:0] k;
      bit [63:0] k_hold;
      k_hold = new_key();
      k = new_key();
      k[1:0] = k_hold[1:0];
      send_desc(0, 1, k_hold, 2, now16, tag);
      send_verdict(1, tag, 1);
      send_desc(0, 0, k, 3, now16, tag);
      send_verdict(0, tag, 1);
      advance_to(now16 + 6 * US16);

      smp_ready_pct = 0;
      holding = 1;
      fork
        begin
          repeat (600) @(posedge clk);
          smp_ready_pct = 100;
          holding = 0;
        end
      join_none

      back_to_back = 1;
      tags.delete();
      ports.delete();
      for (int i = 0; i < held; i++) begin
        int port;
        port = 5 + i % 3;
        advance_to(now16 + 8 * NS16);
        send_desc(1, port, k_hold, 2, now16, tag);
        tags.push_back(tag);
        ports.push_back(port);
      end
      foreach (tags[i]) send_verdict(ports[i], tags[i], 1);

      advance_to(now16 + 100 * NS16);
      send_desc(0, 0, k, 3, now16, tag);
      send_verdict(0, tag, 1);
      repeat (30) @(posedge clk);
      advance_to(now16 + 100 * NS16);
      send_desc(1, 4, k, 3, now16, tag);
      send_verdict(4, tag, 1);
      if (!holding) fail("refill: sample output released before the last order was sent");
      back_to_back = 0;

      while (holding) @(posedge clk);
      settle();
      smp_ready_pct = saved_pct;
    end
  endtask

  // --------------------------------------------------------------------------
  // Core reset in mid-traffic
  // --------------------------------------------------------------------------

  // group, all-match, age limit: 0 all 20 us, 1 first 100 us, 2 all
  // 100 us, 3 first 1 us, 4 and 5 first 100 us
  int settings[6][3] = '{
      '{0, 1, 313},
      '{1, 0, 1563},
      '{2, 1, 1563},
      '{3, 0, 16},
      '{4, 0, 1563},
      '{5, 0, 1563}
  };

  task automatic setup_groups();
    bit [31:0] v;
    do begin
      reg_read(R_STATUS, v);
    end while (!v[1]);
    for (int i = 0; i < 6; i++) set_group(settings[i][0], settings[i][1] != 0, settings[i][2], 0);
    do_commit();
  endtask

  function automatic void model_reset();
    table_m.delete();
    by_key.delete();
    for (int p = 0; p < NP; p++) begin
      ring_m[p].delete();
      retry_m[p].delete();
      pushed_m[p]  = 0;
      retired_m[p] = 0;
      last_m[p]    = '0;
      for (int m = 0; m < 128; m++) mark_m[p][m] = '{valid: 0, tag: 0, t16: 0, seq: 0};
    end
    expected.delete();
    expected_count = 0;
    zero_counts();
    reclaimed_at = 16'hFFFF;
    for (int n = 0; n < 4; n++) begin
      for (int g = 0; g < 16; g++) begin
        age_m[n][g]   = 0;
        first_m[n][g] = 1;
        fvg_m[n][g]   = 0;
      end
    end
    for (int g = 0; g < 16; g++) begin
      fvg_cur[g]    = 0;
      sh_age[g]     = 0;
      sh_all[g]     = 0;
      sh_restart[g] = 0;
    end
  endfunction

  // Reset while the full-rate stream runs; the first cycle after the release
  // carries a register read, and no descriptor is taken during the table clear
  task automatic core_reset();
    bit [31:0] v;
    bit error;
    rst_n <= 1'b0;
    desc_valid <= 1'b0;
    vrd_valid <= 1'b0;
    free_run = 0;
    abort_stream = 0;
    repeat (4) @(posedge clk);
    if (smp_valid || desc_ready || vrd_ready || busy_slot != '0) fail("interface active in reset");
    model_reset();
    rst_n <= 1'b1;
    reg_access(0, R_STATUS, 0, v, error);
    if (error || v[1]) fail("STATUS after reset: table clear not shown");
    if (desc_ready) fail("descriptor taken during the table clear");
    for (int i = 0; i < 8; i++) begin
      reg_read(R_UNMATCHED + 16'(4 * i), v);
      if (v != 0) fail("counter not cleared by reset");
    end
    setup_groups();
  endtask

  // --------------------------------------------------------------------------
  // 64-bit counter across the low-word wrap
  // --------------------------------------------------------------------------

  localparam logic [15:0] R_SAMPLES_HI = 16'h0034;
  localparam logic [15:0] R_CYCLES_HI = 16'h003C;

  // The sample count is preset two below the wrap, since 2^32 samples do not
  // fit a simulation. Three all-match samples then carry into the high word.
  task automatic counter_high_word();
    bit [63:0] k;
    bit [31:0] lo;
    bit [31:0] hi;
    bit [7:0]  tag;
    longint unsigned t0;
    settle();
    force u_dut.u_regs.wide_lo_q[0] = 32'hFFFF_FFFE;
    @(posedge clk);
    release u_dut.u_regs.wide_lo_q[0];
    c_samples = 32'hFFFF_FFFE;

    // CYCLES_LO first, so a SAMPLES_HI read that skipped its own latch shows
    // the cycle count's high word (zero) instead
    reg_read(R_CYCLES, lo);
    k  = new_key();
    t0 = now16 + 10 * NS16;
    add_frame(0, 0, k, 2, t0, 64, 1);
    add_frame(1, 4, k, 2, t0 + 500 * NS16, 64, 1);
    add_frame(1, 5, k, 2, t0 + 600 * NS16, 64, 1);
    add_frame(1, 6, k, 2, t0 + 700 * NS16, 64, 1);
    run_events();
    check_samples("counter high word");

    reg_read(R_CYCLES, lo);
    reg_read(R_SAMPLES, lo);
    reg_read(R_SAMPLES_HI, hi);
    if ({hi, lo} != 64'h1_0000_0001)
      fail($sformatf("samples after the wrap: 0x%08h_%08h, want 0x00000001_00000001", hi, lo));
    reg_read(R_CYCLES, lo);
    reg_read(R_CYCLES_HI, hi);
    if (hi != 0) fail($sformatf("cycles high word %0d after reading CYCLES_LO", hi));

    // Each LO read latches its own HI word, so another LO read in between
    // leaves the sample count's high word in place
    reg_read(R_SAMPLES, lo);
    reg_read(R_CYCLES, lo);
    reg_read(R_OPS, lo);
    reg_read(R_SAMPLES_HI, hi);
    if (hi != 1) fail($sformatf("samples high word %0d after other LO reads, want 1", hi));
  endtask

  `include "corr_stress.svh"
  `include "corr_line.svh"
  `include "corr_replay.svh"

  // --------------------------------------------------------------------------
  // Main sequence
  // --------------------------------------------------------------------------

  initial begin
    string test;
    int frames_total;
    int plan[$];
    bit [31:0] v;
    if (!$value$plusargs("test=%s", test)) test = "directed";
    if (!$value$plusargs("frames=%d", frames_total)) frames_total = 400;
    model_reset();

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    setup_groups();
    reg_read(R_ACTIVE + 16'(gen_now[1:0]) * 16'h40 + 16'd8, v);
    if (v[14:0] != 15'd1563 || v[16] != 1'b1) fail("active group settings");
    case_register_errors();

    if (test == "directed") begin
      int first, last;
      if (!$value$plusargs("first=%d", first)) first = 0;
      if (!$value$plusargs("last=%d", last)) last = 12;
      for (int c = first; c <= last; c++) plan.push_back(c);
    end else if (test == "stream") begin
      plan.push_back(14);
    end else if (test == "burst") begin
      plan.push_back(25);
    end else if (test == "held") begin
      plan.push_back(26);
    end else if (test == "merge_wait") begin
      plan.push_back(27);
    end else if (test == "one_key") begin
      plan.push_back(40);
    end else if (test == "one_tick") begin
      plan.push_back(41);
    end else if (test == "one_key_mixed") begin
      plan.push_back(42);
    end else if (test == "same_key_random") begin
      plan.push_back(46);
    end else if (test == "bad_ticks") begin
      plan.push_back(47);
    end else if (test == "full_pair") begin
      plan.push_back(48);
    end else if (test == "late_copy") begin
      plan.push_back(49);
    end else if (test == "line_random") begin
      plan.push_back(50);
    end else if (test == "replay_deadline") begin
      plan.push_back(51);
    end else if (test == "replay_pair") begin
      plan.push_back(52);
    end else if (test == "replay_alias") begin
      plan.push_back(53);
    end else if (test == "replay_apart") begin
      plan.push_back(54);
    end else if (test == "reset") begin
      // stream aborted by a core reset, then a directed case on the fresh core
      abort_after = 3000;
      plan = '{14, 16, 0, 8};
    end else begin
      plan.push_back(13);
    end
    plan.push_back(15);

    foreach (plan[i]) begin
      int c;
      c = plan[i];
      if (c == 14) begin
        int per_port, group;
        if (!$value$plusargs("group=%d", group)) group = 0;
        if (!$value$plusargs("per_port=%d", per_port)) per_port = 1000;
        stream_traffic(per_port, group, 3 * US16);
        if (abort_stream) continue;
      end else if (c == 25) begin
        int count, group, matched, sweep_stalls;
        if (!$value$plusargs("group=%d", group)) group = 0;
        if (!$value$plusargs("count=%d", count)) count = 256;
        if (!$value$plusargs("matched=%d", matched)) matched = 0;
        if (!$value$plusargs("sweep_stalls=%d", sweep_stalls)) sweep_stalls = 0;
        burst_traffic(count, group, matched != 0, sweep_stalls);
      end else if (c == 26) begin
        int count, group, hold;
        if (!$value$plusargs("group=%d", group)) group = 2;
        if (!$value$plusargs("count=%d", count)) count = 48;
        if (!$value$plusargs("hold=%d", hold)) hold = 3000;
        held_results(count, group, hold);
      end else if (c == 27) begin
        int count, group;
        if (!$value$plusargs("group=%d", group)) group = 0;
        if (!$value$plusargs("count=%d", count)) count = 48;
        merge_wait_traffic(count, group);
      end else if (c == 40) begin
        int per_port, ports, group;
        if (!$value$plusargs("group=%d", group)) group = 2;
        if (!$value$plusargs("per_port=%d", per_port)) per_port = 2000;
        if (!$value$plusargs("ports=%d", ports)) ports = 1;
        one_key_traffic(per_port, ports, group);
        ops_checked = 1;
      end else if (c == 41 || c == 42) begin
        int per_port, ports, group, bad_every;
        if (!$value$plusargs("group=%d", group)) group = 2;
        if (!$value$plusargs("per_port=%d", per_port)) per_port = 1000;
        if (!$value$plusargs("ports=%d", ports)) ports = 1;
        if (!$value$plusargs("bad_every=%d", bad_every)) bad_every = 0;
        if (c == 41) one_tick_traffic(per_port, ports, group, bad_every);
        else one_key_mixed_traffic(per_port, group, bad_every);
        ops_checked = 1;
      end else if (c == 43) begin
        full_pair_orders(8, 2);
        ops_checked = 1;
      end else if (c == 44) begin
        alias_orders(8, 2);
        ops_checked = 1;
      end else if (c == 45) begin
        refill_rounds(4);
      end else if (c == 46) begin
        int bursts;
        if (!$value$plusargs("bursts=%d", bursts)) bursts = 40;
        same_key_random(bursts);
        ops_checked = 1;
      end else if (c >= 47 && c <= 50) begin
        int per_port, feeds, order_ports, rounds;
        if (!$value$plusargs("per_port=%d", per_port)) per_port = 1000;
        if (!$value$plusargs("feeds=%d", feeds)) feeds = 2;
        if (!$value$plusargs("order_ports=%d", order_ports)) order_ports = 1;
        if (!$value$plusargs("rounds=%d", rounds)) rounds = 1;
        case (c)
          47: bad_ticks_run(per_port, feeds, order_ports, rounds);
          48: full_pair_run(feeds, order_ports, rounds);
          49: late_copy_run(rounds);
          default: line_random_run(rounds);
        endcase
        ops_checked = 1;
      end else if (c >= 51 && c <= 54) begin
        int first, last;
        if (!$value$plusargs("from=%d", first)) first = -3;
        if (!$value$plusargs("to=%d", last)) last = 8;
        replay_sweep(rp_variant_e'(c - 51), first, last);
        ops_checked = 1;
      end else if (c == 23) begin
        counter_high_word();
      end else if (c == 16) begin
        core_reset();
        continue;
      end else begin
        build_case(c, frames_total);
        if (ops_checked) begin
          reg_write(R_CONTROL, 32'd1);
          zero_counts();
        end
        run_events();
      end
      check_counters(case_name(c));
      if (ops_checked) check_bank_ops(case_name(c));

      // The model's WAITS is not the core's after a line-rate run, so the
      // cases after it count from a clear
      if (waits_free) begin
        reg_write(R_CONTROL, 32'd1);
        zero_counts();
      end
      ops_checked   = 0;
      marks_modeled = 0;
      waits_free    = 0;
    end

    if (busy_slot != '0) fail("busy_slot set at the end");
    for (int b = 0; b < NB; b++) begin
      bit [31:0] ops;
      reg_read(R_OPS + 16'(8 * b), ops);
      reg_read(R_PEAK + 16'(4 * b), v);
      $display("bank %0d: %0d operations, stash peak %0d", b, ops, v);
    end

    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED");
    $finish;
  end

endmodule
