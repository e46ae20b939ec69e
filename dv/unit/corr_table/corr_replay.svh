// ============================================================================
// corr_replay.svh : late copies freed ahead of an operation's decision
// ============================================================================

// --------------------------------------------------------------------------
// Failed checks and replays
// --------------------------------------------------------------------------

// The banks are read here for coverage only, to show that a run still reaches
// the failed check. Every outcome is checked against the model as usual.
localparam int PROBE_DECIDE = pipeline_stages() - 2;

logic [NB-1:0] bank_flush;
logic [NB-1:0] bank_replaying;
logic [NB-1:0] bank_replay_issue;
logic [NB-1:0] bank_replay_decide;

for (genvar b = 0; b < NB; b++) begin : g_replay_probe
  assign bank_flush[b]         = u_dut.g_bank[b].u_bank.flush;
  assign bank_replaying[b]     = u_dut.g_bank[b].u_bank.replaying;
  assign bank_replay_issue[b]  = u_dut.g_bank[b].u_bank.stage_replay_q[0];
  assign bank_replay_decide[b] = u_dut.g_bank[b].u_bank.stage_replay_q[PROBE_DECIDE];
end

int unsigned   probe_flushes = 0;
int unsigned   probe_replays = 0;
int unsigned   probe_replay_failures = 0;
int unsigned   probe_replay_idle = 0;
bit            probe_recording = 0;
longint        probe_flush_cycles[$];
longint        probe_replay_cycles[$];
logic [NB-1:0] replaying_q = '0;

// Every sample is taken before the edge, so replaying_q and the first stage's
// replay flag both describe the cycle before the last one
always @(posedge clk) begin
  if (rst_n) begin
    probe_flushes += $countones(bank_flush);
    probe_replays += $countones(bank_replay_issue);
    probe_replay_failures += $countones(bank_flush & bank_replay_decide);
    probe_replay_idle += $countones(replaying_q & ~bank_replay_issue);
    if (probe_recording) begin
      repeat ($countones(bank_flush)) probe_flush_cycles.push_back(longint'(cycle));
      repeat ($countones(bank_replay_issue)) probe_replay_cycles.push_back(longint'(cycle));
    end
  end
  replaying_q <= bank_replaying;
end

// --------------------------------------------------------------------------
// Rounds
// --------------------------------------------------------------------------

typedef enum int {
  RP_DEADLINE,
  RP_PAIR,
  RP_ALIAS,
  RP_APART
} rp_variant_e;

typedef struct {
  bit              is_order;
  int              port;
  bit [63:0]       key;
  int              group;
  longint unsigned sof16;
  longint unsigned desc16;
  longint unsigned verdict16;
  int              after;          // frame whose verdict this one follows, or -1
  int              gap;            // core cycles after that verdict
  bit [7:0]        tag;
  longint          desc_due;
  longint          verdict_due;
  bit              desc_sent;
  longint          verdict_cycle;
  bit              sampled;
} rp_frame_t;

typedef struct {
  int offset;
  int tick;
  int order;
  int tick2;
  int order2;
} rp_round_t;

rp_frame_t rp_frames[$];
rp_round_t rp_rounds[$];

function automatic int rp_add(bit is_order, int port, bit [63:0] key, int group,
                              longint unsigned sof16, int length);
  rp_frame_t f;
  f           = '{default: 0};
  f.is_order  = is_order;
  f.port      = port;
  f.key       = key;
  f.group     = group;
  f.sof16     = sof16;
  f.desc16    = sof16 + BYTE16 * longint'(length < 128 ? length : 128);
  f.verdict16 = sof16 + BYTE16 * longint'(length) + NS16;
  f.after     = -1;
  f.tag       = tag_next[port];
  tag_next[port]++;
  rp_frames.push_back(f);
  return rp_frames.size() - 1;
endfunction

// Tick E of 9,000 bytes, its 64-byte copy L 500 ns later on another port, and
// an order O 1.3 us after E. L commits long before E and O's lookup finds it
// VALID. O is a long frame whose verdict is sent offset core cycles after E's
// (before it when negative), so E's tick commit frees L as its later copy just
// ahead of O's order commit. The tick E keeps is no candidate of O: under
// RP_DEADLINE and RP_PAIR its 1 us deadline (group 3) has passed at O's SOF,
// and under RP_ALIAS L and O carry a key that differs from E's in key[20]
// alone, which at the reduced size only the right half drops. E is inserted
// first and goes left, L goes right, where it compares equal to E's key.
// Serially, O samples L when its verdict comes first and counts unmatched
// otherwise.
//
// RP_PAIR adds a second trio on a key with E's buckets. Its tick commit
// follows the later of E's and O's verdicts by two cycles and its order
// commit follows by two more, so both are replayed behind a failed O.
//
// RP_APART gives O a key of its own in E's bank, so O counts unmatched and
// E frees L whatever their order, and nothing can fail a check. It checks
// tick and order commits of one bank one lane cycle apart.
function automatic void rp_round(rp_variant_e variant, int offset, longint unsigned s);
  rp_round_t r;
  bit [63:0] k;
  bit [63:0] k_copy;
  int group;

  k      = new_key();
  k_copy = (variant == RP_ALIAS) ? k ^ (64'(1) << 20) : k;
  group  = (variant == RP_ALIAS) ? 1 : 3;

  r.offset = offset;
  r.tick = rp_add(0, 0, k, group, s, 9000);
  void'(rp_add(0, 1, k_copy, group, s + 500 * NS16, 64));
  if (variant == RP_APART) begin
    bit [63:0] k_order;
    k_order = new_key();
    k_order[1:0] = k[1:0];
    r.order = rp_add(1, 2, k_order, group, s + 1300 * NS16, 64);
  end else begin
    r.order = rp_add(1, 2, k_copy, group, s + 1300 * NS16, 64);
  end
  rp_frames[r.order].after = r.tick;
  rp_frames[r.order].gap = offset;

  r.tick2  = -1;
  r.order2 = -1;
  if (variant == RP_PAIR) begin
    bit [63:0] k2;
    k2 = {k[63:22] + 42'd1, k[21:0]};
    r.tick2 = rp_add(0, 3, k2, group, s + 20 * NS16, 9000);
    void'(rp_add(0, 4, k2, group, s + 520 * NS16, 64));
    r.order2 = rp_add(1, 5, k2, group, s + 1320 * NS16, 64);
    rp_frames[r.tick2].after = (offset > 0) ? r.order : r.tick;
    rp_frames[r.tick2].gap = 2;
    rp_frames[r.order2].after = r.tick2;
    rp_frames[r.order2].gap = 2;
  end
  rp_rounds.push_back(r);
endfunction

// --------------------------------------------------------------------------
// Driver
// --------------------------------------------------------------------------

// Descriptors and verdicts at their core cycles, with the time base running
// at the core clock. A verdict that follows another is due a fixed number of
// cycles after that one's due cycle, whatever the rounding of the times.
task automatic rp_drive(output int stalls);
  longint c0;
  longint unsigned n0;
  int desc_order[$];
  int verdict_order[$];

  c0 = longint'(cycle);
  n0 = now16;
  foreach (rp_frames[i]) begin
    rp_frames[i].desc_due = c0 + longint'(core_cycles(rp_frames[i].desc16 - n0)) + 1;
    if (rp_frames[i].after < 0)
      rp_frames[i].verdict_due = c0 + longint'(core_cycles(rp_frames[i].verdict16 - n0)) + 1;
    else
      rp_frames[i].verdict_due = rp_frames[rp_frames[i].after].verdict_due + rp_frames[i].gap;
    desc_order.push_back(i);
    verdict_order.push_back(i);
  end
  desc_order.sort() with (rp_frames[item].desc_due * 4096 + item);
  verdict_order.sort() with (rp_frames[item].verdict_due * 4096 + item);

  stalls = 0;
  desc_wait_max = 0;
  vrd_wait_max = 0;
  probe_recording = 1;
  free_run = 1;
  fork
    begin : descriptors
      foreach (desc_order[n]) begin
        int i;
        int waited;
        rp_frame_t f;
        i = desc_order[n];
        f = rp_frames[i];
        while (longint'(cycle) < f.desc_due) @(posedge clk);
        @(negedge clk);
        drive_desc(f.is_order, f.port, f.tag, f.key, f.group, f.sof16, 0, 1);
        @(posedge clk);
        waited = 0;
        while (!desc_ready) begin
          stalls++;
          waited++;
          @(posedge clk);
        end
        desc_valid <= 1'b0;
        if (waited > desc_wait_max) desc_wait_max = waited;
        void'(model_desc(f.is_order, f.port, f.tag, f.key, f.group, f.sof16, 0, 1));
        rp_frames[i].desc_sent = 1;
      end
    end
    begin : verdicts
      foreach (verdict_order[n]) begin
        int i;
        int waited;
        int unsigned samples;
        i = verdict_order[n];
        while (longint'(cycle) < rp_frames[i].verdict_due || !rp_frames[i].desc_sent)
          @(posedge clk);
        // Driven at the falling edge, because a wait on the rising edge that
        // starts in the cycle of the previous handshake can end in that same
        // cycle, and the verdict then never meets a clock edge
        @(negedge clk);
        vrd_valid <= 1'b1;
        vrd       <= '0;
        vrd.kind  <= VERDICT_END;
        vrd.port  <= 3'(rp_frames[i].port);
        vrd.tag   <= rp_frames[i].tag;
        vrd.good  <= 1'b1;
        waited = -1;
        do begin
          @(posedge clk);
          waited++;
        end while (!vrd_ready);
        vrd_valid <= 1'b0;
        if (waited > vrd_wait_max) vrd_wait_max = waited;
        rp_frames[i].verdict_cycle = longint'(cycle);
        samples = c_samples;
        model_verdict(rp_frames[i].port, rp_frames[i].tag, 1'b1);
        rp_frames[i].sampled = c_samples != samples;
      end
    end
  join
  settle();
  free_run = 0;
  probe_recording = 0;

  // The core's time stops here, so the model reclaims up to the same time
  m_reclaim();
endtask

// --------------------------------------------------------------------------
// Sweep
// --------------------------------------------------------------------------

function automatic int rp_count(longint at[$], longint from, longint to);
  int n;
  n = 0;
  foreach (at[i]) if (at[i] >= from && at[i] <= to) n++;
  return n;
endfunction

// One round per offset of O's verdict from E's, from first to last core
// cycles. Samples and counters are checked by the caller, and here the intake
// budget and the probe.
task automatic replay_sweep(rp_variant_e variant, int first, int last);
  string where;
  longint unsigned s;
  int stalls;
  int unsigned flushes;
  int unsigned replays;
  int unsigned failures;
  int unsigned idle;
  int deepest;

  where = case_name(51 + int'(variant));
  reg_write(R_CONTROL, 32'd1);
  zero_counts();
  rp_frames.delete();
  rp_rounds.delete();
  probe_flush_cycles.delete();
  probe_replay_cycles.delete();

  s = now16 + 500 * NS16;
  for (int k = first; k <= last; k++) begin
    // The verdict lane takes one verdict per cycle
    if (k == 0) continue;
    rp_round(variant, k, s);
    s += 4 * US16;
  end

  flushes  = probe_flushes;
  replays  = probe_replays;
  failures = probe_replay_failures;
  idle     = probe_replay_idle;
  rp_drive(stalls);
  flushes  = probe_flushes - flushes;
  replays  = probe_replays - replays;
  failures = probe_replay_failures - failures;
  idle     = probe_replay_idle - idle;

  // Per round, the failed checks and replays from the first of its verdicts
  // until 64 cycles after the last
  deepest = 0;
  foreach (rp_rounds[n]) begin
    rp_round_t r;
    longint from;
    longint to;
    int round_flushes;
    int round_replays;
    string second;
    r    = rp_rounds[n];
    from = rp_frames[r.tick].verdict_cycle;
    to   = rp_frames[r.tick].verdict_cycle;
    if (rp_frames[r.order].verdict_cycle < from) from = rp_frames[r.order].verdict_cycle;
    if (rp_frames[r.order].verdict_cycle > to) to = rp_frames[r.order].verdict_cycle;
    second = "";
    if (r.order2 >= 0) begin
      to = rp_frames[r.order2].verdict_cycle;
      second = $sformatf(", second order %s", rp_frames[r.order2].sampled ? "sampled" : "unmatched");
    end
    round_flushes = rp_count(probe_flush_cycles, from, to + 64);
    round_replays = rp_count(probe_replay_cycles, from, to + 64);
    if (round_replays > deepest) deepest = round_replays;
    $display("%s: offset %0d, order verdict %0d cycles after the tick verdict, order %s%s, %0d failed checks, %0d operations replayed",
             where, r.offset, rp_frames[r.order].verdict_cycle - rp_frames[r.tick].verdict_cycle,
             rp_frames[r.order].sampled ? "sampled" : "unmatched", second, round_flushes,
             round_replays);
  end
  $display("%s: %0d rounds, %0d failed checks, %0d operations replayed, %0d replay cycles without an issue, %0d replayed operations failed",
           where, rp_rounds.size(), flushes, replays, idle, failures);
  $display("%s: %0d descriptor stall cycles, longest waits %0d (descriptor) and %0d (verdict) cycles",
           where, stalls, desc_wait_max, vrd_wait_max);

  check_intake(where, 0);
  if (variant != RP_APART && flushes == 0) fail($sformatf("%s: no decision check failed", where));
  if (variant != RP_APART && replays == 0) fail($sformatf("%s: no operation was replayed", where));
  if (failures != 0) fail($sformatf("%s: %0d replayed operations failed their check", where, failures));

  // A failed order commit of the first trio takes the second trio's tick
  // commit and order commit into its replay, three operations in all
  if (variant == RP_PAIR && deepest < 3)
    fail($sformatf("%s: no replay took the second tick commit, at most %0d operations", where,
                   deepest));

  rp_frames.delete();
  rp_rounds.delete();
endtask
