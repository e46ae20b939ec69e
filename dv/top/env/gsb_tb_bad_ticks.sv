// ============================================================================
// gsb_tb_bad_ticks.sv : retracted and unstored ticks of one key
// ============================================================================

class gsb_bad_tick_test extends gsb_corr_load_test;

  localparam real FRAME_NS = 84.0 * 0.32;
  localparam real HALF_FRAME_NS = FRAME_NS / 2.0;
  localparam real ORDER_LEAD_NS = 4.0;
  localparam int OFFSET_STEPS = 8;
  localparam int BAD_FRAMES = 1000;

  // Full pair run: the copies of the first tick, the fill and the late ticks
  localparam int FULL_AGE = 3;
  localparam int FULL_BASE = 60000;
  localparam int COPY_FRAMES = 6;
  localparam int LATE_FRAMES = 80;
  localparam real FILL_START_NS = 600.0;
  localparam real LATE_START_NS = 1100.0;
  localparam int RECLAIM_MARGIN_UNITS = 12;
  localparam int DESC_MARGIN_UNITS = 2;

  function new(gsb_env env);
    super.new(env);
  endfunction

  // --------------------------------------------------------------------------
  // Checks
  // --------------------------------------------------------------------------

  // Correlator counters against the stimulus: no sample, every bad tick
  // retracted and every order unmatched
  task automatic check_unpaired(string label, int retracts, int unmatched, int table_full = 0,
                                int duplicates = 0);
    corr_counts_t c = '{default: 0};
    env.read_corr(c);
    $display(
        "%s: RETRACTS %0d of %0d, UNMATCHED %0d of %0d, TABLE_FULL %0d of %0d, DUPLICATES %0d of %0d, SAMPLES %0d, REPEATS %0d, STALE_PENDING %0d",
        label, c.retracts, retracts, c.unmatched, unmatched, c.table_full, table_full,
        c.duplicates, duplicates, c.samples, c.repeats, c.stale);
    if (c.retracts != retracts)
      env.fail($sformatf("%s: RETRACTS %0d, %0d bad ticks sent", label, c.retracts, retracts));
    if (c.unmatched != unmatched)
      env.fail($sformatf("%s: UNMATCHED %0d, expected %0d", label, c.unmatched, unmatched));
    if (c.table_full != table_full)
      env.fail($sformatf("%s: TABLE_FULL %0d, expected %0d", label, c.table_full, table_full));
    if (c.duplicates != duplicates)
      env.fail($sformatf("%s: DUPLICATES %0d, expected %0d", label, c.duplicates, duplicates));
    if (c.samples != 0) env.fail($sformatf("%s: SAMPLES %0d, expected 0", label, c.samples));
    if (c.repeats != 0) env.fail($sformatf("%s: REPEATS %0d, expected 0", label, c.repeats));
    if (c.stale != 0) env.fail($sformatf("%s: STALE_PENDING %0d, expected 0", label, c.stale));
  endtask

  task automatic print_overruns(string label);
    logic  [31:0] overruns = '0;
    string        line = "";
    for (int p = 0; p < env.num_ports; p++) begin
      env.bus.rd(reg_addr(GSB_PORT_BASE(p), GSB_PORT_INGRESS_OVERRUNS), overruns);
      line = {line, $sformatf(" %0d", overruns)};
    end
    $display("%s: INGRESS_OVERRUNS by port so far:%s", label, line);
  endtask

  task automatic finish_unpaired(string label, int retracts, int unmatched, int table_full = 0,
                                 int duplicates = 0);
    env.wait_sent();
    env.drain(6000);
    sb.hists_checked = LOAD_HIST + 1;
    sb.check_all();
    check_ports(label);
    check_unpaired(label, retracts, unmatched, table_full, duplicates);
    check_pair_histograms(label);
  endtask

  // --------------------------------------------------------------------------
  // Scenarios
  // --------------------------------------------------------------------------

  // Ticks of one key with a bad FCS at line rate beside good orders of that
  // key. Case A has two tick ports half a frame apart and one order port,
  // case B one tick port and two order ports half a frame apart.
  task automatic scenario_bad_ticks(string label);
    int           per_port = BAD_FRAMES;
    int           number;
    int           tick_ports            [$];
    int           order_ports           [$];
    realtime      t0;
    frame_queue_t ticks;
    frame_queue_t orders;
    void'($value$plusargs("frames=%d", per_port));
    load_pairs.delete();
    load_bring_up(LOAD_GROUP, LOAD_AGE);
    start_counting();
    number = env.next_number++;

    if (label == "bad_ticks_a") begin
      tick_ports  = {0, 1};
      order_ports = {4};
    end else begin
      tick_ports  = {0};
      order_ports = {4, 5};
    end
    t0 = $realtime + LOAD_START_NS;
    ticks = key_burst("tick_all_v4", number, tick_ports, per_port, t0, HALF_FRAME_NS, ERR_FCS);
    orders =
        key_burst("order_all_v4", number, order_ports, per_port, t0 + ORDER_LEAD_NS, HALF_FRAME_NS);
    $display("%s: %0d bad ticks on %0d ports, %0d good orders on %0d ports, %0d a port", label,
             ticks.size(), tick_ports.size(), orders.size(), order_ports.size(), per_port);
    finish_unpaired(label, ticks.size(), orders.size());
  endtask

  // Bad ticks on port 0 and orders on port 4, once at each of eight order
  // offsets across the tick period, each round with a new key
  task automatic scenario_bad_offsets(string label);
    int           per_port = BAD_FRAMES;
    int           tick_ports            [$] = '{0};
    int           order_ports           [$] = '{4};
    int           retracts = 0;
    int           unmatched = 0;
    frame_queue_t sent;
    void'($value$plusargs("frames=%d", per_port));
    load_pairs.delete();
    load_bring_up(LOAD_GROUP, LOAD_AGE);
    start_counting();

    for (int k = 0; k < OFFSET_STEPS; k++) begin
      int      number = env.next_number++;
      real     offset = real'(k) * FRAME_NS / real'(OFFSET_STEPS);
      realtime t0;
      env.wait_sent();
      t0   = $realtime + ROUND_GAP_NS;
      sent = key_burst("tick_all_v4", number, tick_ports, per_port, t0, 0.0, ERR_FCS);
      retracts += sent.size();
      sent = key_burst("order_all_v4", number, order_ports, per_port, t0 + offset);
      unmatched += sent.size();
      env.wait_sent();
      print_overruns($sformatf("%s offset %.2f ns", label, offset));
    end
    finish_unpaired(label, retracts, unmatched);
  endtask

  // Good ticks of one key on a bucket pair and stash that are full. The
  // first tick of the key and eleven ticks of colliding keys fill the eight
  // ways and the four stash entries of the reduced size. Every later tick
  // of the key then fails its insert, because its own entry has expired
  // but is not yet reclaimable, and its orders find no candidate.
  task automatic scenario_full_pair(string label);
    int                  numbers                   [$];
    int                  tick_ports                [$] = '{0, 1};
    int                  order_ports               [$] = '{4};
    int                  late_frames = LATE_FRAMES;
    int                  stored;
    int                  bank;
    int                  lead;
    logic         [63:0] key;
    realtime             t0;
    realtime             last_desc = 0;
    frame_queue_t        copies;
    frame_queue_t        fill;
    frame_queue_t        late;
    frame_queue_t        orders;
    void'($value$plusargs("frames=%d", late_frames));
    load_pairs.delete();
    load_bring_up(LOAD_GROUP, FULL_AGE);
    start_counting();
    colliding_numbers(FULL_BASE, WAYS_PER_PAIR + STASH_ENTRIES, numbers);
    key = key_hash(64'(numbers[0]), '0, '0, '0);
    bank = int'(key[1:0]);
    t0 = $realtime + LOAD_START_NS;

    // First tick and its copies
    copies = key_burst("tick_all_v4", numbers[0], tick_ports, COPY_FRAMES, t0, HALF_FRAME_NS);

    // Colliding keys, after the copies have committed
    for (int i = 1; i < numbers.size(); i++) begin
      gsb_frame f = env.make_frame("tick_all_v4", numbers[i]);
      env.send(0, f, t0 + FILL_START_NS);
      fill.push_back(f);
    end
    fill.push_front(copies[0]);
    stored = predict_fill(fill, 0);

    // Late ticks of the key, all refused, and orders beside them
    late = key_burst("tick_all_v4", numbers[0], tick_ports, late_frames, t0 + LATE_START_NS,
                     HALF_FRAME_NS);
    orders = key_burst("order_all_v4", numbers[0], order_ports, late_frames,
                       t0 + LATE_START_NS + ORDER_LEAD_NS);
    void'(predict_fill(late, stored));
    env.wait_sent();

    // The premise: the last late tick starts well before the first entry of
    // the pair becomes reclaimable
    lead = int'((d64_of(model.sof_u(copies[0])) + FULL_AGE + 1 + GUARD_UNITS -
                 d64_of(model.sof_u(late[$]))) & 16'hFFFF);
    $display(
        "%s: bank %0d, %0d stored, %0d late ticks, last one %0d units before the first reclaim",
        label, bank, stored, late.size(), lead);
    if (lead < RECLAIM_MARGIN_UNITS || lead >= 32768)
      env.fail($sformatf(
               "%s: last late tick %0d units before the first reclaim, %0d needed",
               label,
               lead,
               RECLAIM_MARGIN_UNITS
               ));

    finish_unpaired(label, 0, orders.size(), late.size(), copies.size() - 1);
    check_stash_peak(bank, STASH_ENTRIES);

    // The same premise at the correlator intake, where a late descriptor
    // shows that the ingress held the tick back
    foreach (env.mon.descs[d])
      if (int'(env.mon.descs[d].d.role) == int'(ROLE_TICK) && env.mon.descs[d].d.key == key)
        last_desc = env.mon.descs[d].t;
    lead = int'((d64_of(model.sof_u(copies[0])) + FULL_AGE + 1 + GUARD_UNITS -
                 d64_of(env.u_at(last_desc))) & 16'hFFFF);
    $display("%s: last tick descriptor %0d units before the first reclaim", label, lead);
    if (lead < DESC_MARGIN_UNITS || lead >= 32768)
      env.fail($sformatf("%s: last tick descriptor %0d units before the first reclaim, %0d needed",
                         label, lead, DESC_MARGIN_UNITS));

    // Keys as the model classified them
    foreach (fill[i])
      if (fill[i].key[21:0] != key[21:0])
        env.fail($sformatf("%s: fill tick outside the pair", label));
  endtask

  task run(string name);
    case (name)
      "bad_ticks_a", "bad_ticks_b": scenario_bad_ticks(name);
      "bad_ticks_offsets":          scenario_bad_offsets(name);
      "full_pair_ticks":            scenario_full_pair(name);
      default:                      super.run(name);
    endcase
  endtask
endclass
