// ============================================================================
// gsb_tb_status.sv : counters, interrupts and rate changes at the ports
// ============================================================================

// ----------------------------------------------------------------------------
// Items
// ----------------------------------------------------------------------------

typedef enum int {
  KIND_GOOD,
  KIND_FCS,
  KIND_RUNT,
  KIND_CODE,
  KIND_PREAMBLE,
  KIND_OVERSIZE
} frame_kind_e;

class gsb_port_item;
  rand int max_length;
  rand int frames;

  constraint c_port {
    max_length inside {[256 : 2000]};
    frames inside {[30 : 50]};
  }
endclass

// One received frame of the counter run, with its error and the gap ahead of it
class gsb_error_item;
  int                 max_length;

  rand bit     [31:0] kind_roll;
  rand int            role_pick;
  rand int            group;
  rand int            length_in;
  rand int            length_over;
  rand int            runt_length;
  rand int            error_at;
  rand bit     [31:0] gap_roll;
  rand int            gap_few;
  rand int            gap_many;
  rand int            space;
  rand int            near_pick;
  rand int            near_tail;

  // Drawn in post_randomize
  frame_kind_e        kind;
  int                 length;
  int                 gap_errors;

  gsb_bag             kind_bag;
  gsb_bag             gap_bag;

  constraint c_kind {
    role_pick inside {[0 : 2]};
    group inside {[1 : RANDOM_GROUPS]};
  }

  // Only a code error uses error_at, and such a frame is never oversize
  constraint c_length {
    length_in inside {[64 : max_length]};
    length_over inside {[1 : 600]};
    runt_length inside {[20 : 63]};
    error_at inside {[14 : 4000]};
    error_at < length_in;
    near_pick inside {[0 : 1]};
    near_tail inside {[0 : 15]};
  }

  constraint c_gap {
    gap_few inside {[1 : 4]};
    gap_many inside {[5 : 20]};
    space inside {[0 : 200]};
  }

  // Bags in the order of frame_kind_e
  function new();
    kind_bag = new("frame kinds");
    kind_bag.add("GOOD", 40);
    kind_bag.add("FCS", 12);
    kind_bag.add("RUNT", 10);
    kind_bag.add("CODE", 12);
    kind_bag.add("PREAMBLE", 10);
    kind_bag.add("OVERSIZE", 16);
    gap_bag = new("gap errors");
    gap_bag.add("0", 6);
    gap_bag.add("1-4", 3);
    gap_bag.add("5-20", 1);
  endfunction

  // Half of the oversize frames end within two words of the word in which
  // they pass MAX_LENGTH, so that their terminate often falls in the next
  // XGMII word
  function void post_randomize();
    kind   = frame_kind_e'(kind_bag.draw(kind_roll));
    length = (kind == KIND_OVERSIZE) ? max_length + length_over : length_in;
    if (kind == KIND_OVERSIZE && near_pick == 0) length = 8 * (max_length / 8 + 1) + near_tail;
    case (gap_bag.draw(gap_roll))
      0:       gap_errors = 0;
      1:       gap_errors = gap_few;
      default: gap_errors = gap_many;
    endcase
  endfunction
endclass

class gsb_irq_item;
  int      want_source;

  rand int source;
  rand bit masked_first;
  rand int settle;
  rand int port;

  constraint c_fixed {source == want_source;}

  constraint c_timing {
    settle inside {[16 : 400]};
    port inside {[0 : NUM_PORTS_TB - 1]};
  }
endclass

class gsb_rate_item;
  rand int ppm;
  rand int lead_ns;
  rand int before_ns;
  rand int after_cycles;

  constraint c_rate {
    ppm inside {[-150 : -20], [20 : 150]};
    lead_ns inside {[3000 : 12000]};
    before_ns inside {[300 : 1500]};
    after_cycles inside {[100 : 2000]};
  }
endclass

class gsb_interval_item;
  rand int period;
  rand int pairs;
  rand int spacing;

  constraint c_interval {
    period inside {[3000 : 4500]};
    pairs inside {[80 : 110]};
    spacing inside {[300 : 400]};
  }
endclass

// ----------------------------------------------------------------------------
// Runs
// ----------------------------------------------------------------------------

class gsb_status_test extends gsb_reset_test;

  // Histograms of the reduced build
  localparam int CFG_HISTS_TB = 4;

  function new(gsb_env env);
    super.new(env);
  endfunction

  task automatic compare(string what, logic [63:0] seen, logic [63:0] expected);
    if (seen !== expected) env.fail($sformatf("%s %0d, expected %0d", what, seen, expected));
    else $display("%s %0d", what, seen);
  endtask

  // --------------------------------------------------------------------------
  // Port and classifier counters
  // --------------------------------------------------------------------------

  typedef struct {
    longint frames;
    longint good;
    longint bytes;
    longint fcs;
    longint runts;
    longint oversize;
    longint code;
    longint preamble;
    longint gap;
  } port_counts_t;

  // Frames of every kind on every port with its own MAX_LENGTH, then every
  // port and classifier counter against the counts of the stimulus
  task automatic scenario_port_counters();
    gsb_config_item cfg = new();
    gsb_port_item   port_items    [NUM_PORTS_TB];
    gsb_error_item  error_item = new();
    port_counts_t   expected      [NUM_PORTS_TB];
    longint         role_counts   [4];
    longint         misses = 0;
    longint         demoted = 0;
    gsb_frame       sent          [$];
    int             same_word_terms = 0;
    int             next_word_terms = 0;
    int             later_word_terms = 0;
    logic    [63:0] value;
    logic    [31:0] word;
    item = new();

    cfg.srandom($urandom());
    item.srandom($urandom());
    error_item.srandom($urandom());
    foreach (cfg.groups[g]) cfg.groups[g].srandom($urandom());
    if (cfg.randomize() == 0) env.fail("settings item did not randomize");

    env.reset_all();
    env.wait_ready();
    env.anchor_time();
    configure_random(cfg);
    env.wait_locked();
    env.base_gen_of_run = env.generation;

    // Static settings change only while the receiver is off
    for (int p = 0; p < NUM_PORTS_TB; p++) begin
      port_items[p] = new();
      port_items[p].srandom($urandom());
      if (port_items[p].randomize() == 0) env.fail("port item did not randomize");
      env.bus.wr(reg_addr(GSB_PORT_BASE(p), GSB_PORT_CONTROL), GSB_PORT_CONTROL_TX_ENABLE);
      env.bus.wr(reg_addr(GSB_PORT_BASE(p), GSB_PORT_MAX_LENGTH), 32'(port_items[p].max_length));
      env.bus.wr(reg_addr(GSB_PORT_BASE(p), GSB_PORT_CONTROL),
                 GSB_PORT_CONTROL_TX_ENABLE | GSB_PORT_CONTROL_RX_ENABLE);
      $display("port %0d: MAX_LENGTH %0d, %0d frames", p, port_items[p].max_length,
               port_items[p].frames);
    end
    env.clear_counters();

    // Stimulus
    foreach (role_counts[r]) role_counts[r] = 0;
    for (int p = 0; p < NUM_PORTS_TB; p++) begin
      realtime t = $realtime + 300.0;
      expected[p] = '{default: 0};
      for (int i = 0; i < port_items[p].frames; i++) begin
        gsb_frame f;
        int       role;
        int       group;
        int       reported;
        int       cut;
        error_item.max_length = port_items[p].max_length;
        if (error_item.randomize() == 0) env.fail("error item did not randomize");
        role  = (error_item.role_pick == 0) ? int'(ROLE_TICK) :
                (error_item.role_pick == 1) ? int'(ROLE_ORDER) : int'(ROLE_IGNORE);
        group = (role == int'(ROLE_IGNORE)) ? 0 : error_item.group;
        item.want_role  = role;
        item.want_group = group;
        item.want_port  = p;
        item.number     = env.next_number++;
        if (item.randomize() == 0) env.fail("frame item did not randomize");
        item.length = error_item.length;
        item.err    = ERR_NONE;
        f = build_frame(item);

        // Errors
        case (error_item.kind)
          KIND_FCS: begin
            f.data[f.data.size()-1] = f.data[f.data.size()-1] ^ 8'h3C;
            f.err = ERR_FCS;
          end
          KIND_RUNT: begin
            bytes_t short_data = new[error_item.runt_length];
            foreach (short_data[b]) short_data[b] = f.data[b];
            set_fcs(short_data);
            f.data = short_data;
            f.err  = ERR_RUNT;
          end
          KIND_CODE: begin
            f.err      = ERR_CODE;
            f.error_at = (error_item.error_at < f.data.size()) ? error_item.error_at :
                f.data.size() - 1;
          end
          KIND_PREAMBLE: f.err = ERR_PREAMBLE;
          default: ;
        endcase
        f.length     = f.data.size();
        f.gap_errors = error_item.gap_errors;

        // A frame past MAX_LENGTH ends with the eight-byte word in which it
        // first exceeds it, or at its own terminate inside that word
        cut = 8 * (port_items[p].max_length / 8 + 1);
        reported = (f.err == ERR_CODE) ? f.error_at : f.length;
        if (f.length > port_items[p].max_length && f.length > cut) reported = cut;

        expected[p].frames++;
        expected[p].bytes += reported;
        expected[p].gap += error_item.gap_errors;
        if (f.length > port_items[p].max_length) expected[p].oversize++;
        case (f.err)
          ERR_FCS:      expected[p].fcs++;
          ERR_RUNT:     expected[p].runts++;
          ERR_CODE:     expected[p].code++;
          ERR_PREAMBLE: expected[p].preamble++;
          default: if (f.length <= port_items[p].max_length) expected[p].good++;
        endcase

        // Classification under the committed settings
        classify(env.active[env.generation], f);
        role_counts[f.role]++;
        if (f.rule < 0) misses++;
        if (f.demoted) demoted++;

        env.send(p, f, t, f.gap);
        sent.push_back(f);
        t += real'(f.length + 20 + 2 * 8 * error_item.gap_errors) * LANE_NS +
            real'(error_item.space);
      end
    end

    // Every gap error word is reported with the frame after it, so each port
    // ends with one good frame
    for (int p = 0; p < NUM_PORTS_TB; p++) begin
      gsb_frame f;
      item.want_role  = int'(ROLE_IGNORE);
      item.want_group = 0;
      item.want_port  = p;
      item.number     = 0;
      if (item.randomize() == 0) env.fail("frame item did not randomize");
      item.length = 64 + item.length % (port_items[p].max_length - 64 - 127);
      item.err    = ERR_NONE;
      f = build_frame(item);
      classify(env.active[env.generation], f);
      role_counts[f.role]++;
      if (f.rule < 0) misses++;
      if (f.demoted) demoted++;
      expected[p].frames++;
      expected[p].good++;
      expected[p].bytes += f.length;
      env.send(p, f, 0, f.gap);
    end
    env.drain(6000);

    // Oversize frames whose terminate lies in a later XGMII word than their
    // end, counted from each frame's start lane. The rest of such a frame,
    // terminate included, adds no gap error.
    foreach (sent[i]) begin
      gsb_frame f = sent[i];
      int       cut = 8 * (port_items[f.port].max_length / 8 + 1);
      int       end_word = (f.lane + 8 + cut - 1) / 8;
      int       term_word = (f.lane + 8 + f.length) / 8;
      if (f.length < cut) continue;
      if (term_word == end_word + 1) next_word_terms++;
      else if (term_word == end_word) same_word_terms++;
      else later_word_terms++;
    end
    $display("port_counters: oversize terminates %0d in the end word, %0d in the next, %0d later",
             same_word_terms, next_word_terms, later_word_terms);
    if (next_word_terms == 0)
      env.fail("no oversize frame with its terminate in the XGMII word after its end");

    // Port counters
    for (int p = 0; p < NUM_PORTS_TB; p++) begin
      string name = $sformatf("port %0d", p);
      env.bus.rd64(reg_addr(GSB_PORT_BASE(p), GSB_PORT_FRAMES_LO), value);
      compare({name, " FRAMES"}, value, expected[p].frames);
      env.bus.rd64(reg_addr(GSB_PORT_BASE(p), GSB_PORT_GOOD_FRAMES_LO), value);
      compare({name, " GOOD_FRAMES"}, value, expected[p].good);
      env.bus.rd64(reg_addr(GSB_PORT_BASE(p), GSB_PORT_BYTES_LO), value);
      compare({name, " BYTES"}, value, expected[p].bytes);
      env.bus.rd(reg_addr(GSB_PORT_BASE(p), GSB_PORT_FCS_ERRORS), word);
      compare({name, " FCS_ERRORS"}, 64'(word), expected[p].fcs);
      env.bus.rd(reg_addr(GSB_PORT_BASE(p), GSB_PORT_RUNTS), word);
      compare({name, " RUNTS"}, 64'(word), expected[p].runts);
      env.bus.rd(reg_addr(GSB_PORT_BASE(p), GSB_PORT_OVERSIZE), word);
      compare({name, " OVERSIZE"}, 64'(word), expected[p].oversize);
      env.bus.rd(reg_addr(GSB_PORT_BASE(p), GSB_PORT_CODE_ERRORS), word);
      compare({name, " CODE_ERRORS"}, 64'(word), expected[p].code);
      env.bus.rd(reg_addr(GSB_PORT_BASE(p), GSB_PORT_PREAMBLE_ERRORS), word);
      compare({name, " PREAMBLE_ERRORS"}, 64'(word), expected[p].preamble);
      env.bus.rd(reg_addr(GSB_PORT_BASE(p), GSB_PORT_GAP_ERRORS), word);
      compare({name, " GAP_ERRORS"}, 64'(word), expected[p].gap);
      env.bus.rd(reg_addr(GSB_PORT_BASE(p), GSB_PORT_INGRESS_OVERRUNS), word);
      compare({name, " INGRESS_OVERRUNS"}, 64'(word), 0);
      env.bus.rd(reg_addr(GSB_PORT_BASE(p), GSB_PORT_INGRESS_TRUNCATED), word);
      compare({name, " INGRESS_TRUNCATED"}, 64'(word), 0);
    end

    // Classifier counters
    env.bus.rd(reg_addr(GSB_BLK_CLASSIFY, GSB_CLS_TICK_COUNT), word);
    compare("classifier TICK_COUNT", 64'(word), role_counts[int'(ROLE_TICK)]);
    env.bus.rd(reg_addr(GSB_BLK_CLASSIFY, GSB_CLS_ORDER_COUNT), word);
    compare("classifier ORDER_COUNT", 64'(word), role_counts[int'(ROLE_ORDER)]);
    env.bus.rd(reg_addr(GSB_BLK_CLASSIFY, GSB_CLS_PROBE_COUNT), word);
    compare("classifier PROBE_COUNT", 64'(word), role_counts[int'(ROLE_PROBE)]);
    env.bus.rd(reg_addr(GSB_BLK_CLASSIFY, GSB_CLS_IGNORE_COUNT), word);
    compare("classifier IGNORE_COUNT", 64'(word), role_counts[int'(ROLE_IGNORE)]);
    env.bus.rd(reg_addr(GSB_BLK_CLASSIFY, GSB_CLS_MISS_COUNT), word);
    compare("classifier MISS_COUNT", 64'(word), misses);
    env.bus.rd(reg_addr(GSB_BLK_CLASSIFY, GSB_CLS_DEMOTE_COUNT), word);
    compare("classifier DEMOTE_COUNT", 64'(word), demoted);

    // The frame item's own length and error are replaced above
    check_bag("port_counters", error_item.kind_bag);
    check_bag("port_counters", error_item.gap_bag);
    check_bag("port_counters", item.vlan_bag);
    check_bag("port_counters", item.l3_bag);
    check_bag("port_counters", item.gap_bag);
    check_bag("port_counters", cfg.mask_bag);
    $display("port_counters: %0d frames", sent.size() + NUM_PORTS_TB);
  endtask

  // --------------------------------------------------------------------------
  // Interrupt sources at irq
  // --------------------------------------------------------------------------

  localparam int IRQ_DELAY_MAX = 12;

  typedef enum int {
    SRC_COMMIT,
    SRC_SWAP,
    SRC_PPS,
    SRC_PORT_RESET,
    SRC_DECODE,
    SRC_UNIT_ERROR
  } irq_trigger_e;

  task automatic read_irq(output logic [31:0] status);
    env.bus.rd(reg_addr(GSB_BLK_CONTROL, GSB_CTRL_IRQ_STATUS), status);
  endtask

  // irq must hold the given level from the given cycle count on
  task automatic expect_irq(string what, logic level, int cycles_max);
    int cycles = 0;
    while (env.ctl.irq !== level && cycles < cycles_max) begin
      @(posedge env.ctl.clk_core);
      cycles++;
    end
    if (env.ctl.irq !== level)
      env.fail($sformatf("%s: irq is %b %0d cycles on, expected %b", what, env.ctl.irq, cycles_max,
                         level));
  endtask

  task automatic trigger(irq_trigger_e source, int port, output logic [31:0] bits);
    logic    [31:0] value;
    logic    [ 1:0] resp;
    realtime        edge_time;
    case (source)
      SRC_COMMIT: begin
        env.commit();
        env.wait_barrier();
        bits = GSB_IRQ_COMMIT_DONE;
      end
      SRC_SWAP: begin
        env.swap_and_scan();
        bits = GSB_IRQ_HIST_SWAP | GSB_IRQ_QUANTILE_READY;
      end
      SRC_PPS: begin
        env.pps_pulse(edge_time);
        bits = GSB_IRQ_TIME_EVENT;
      end
      SRC_PORT_RESET: begin
        env.ctl.rst_port_n[port] = 1'b0;
        repeat (100) @(posedge env.pcs[port].vif.clk);
        env.ctl.rst_port_n[port] = 1'b1;
        env.wait_locked();
        bits = GSB_IRQ_LOCK_CHANGE;
      end
      SRC_DECODE: begin
        env.bus.read(20'hC0000, value, resp);
        if (resp != RESP_DECERR) env.fail($sformatf("read of block 0xC: response %0d", resp));
        bits = GSB_IRQ_ERROR;
      end
      default: begin
        // A write to a read-only register is answered by its unit
        env.bus.write(reg_addr(GSB_BLK_CORR, GSB_CORR_UNMATCHED), 32'h1, resp);
        if (resp != RESP_SLVERR)
          env.fail($sformatf("write of read-only UNMATCHED: response %0d", resp));
        bits = GSB_IRQ_ERROR;
      end
    endcase
  endtask

  task automatic scenario_irq_sources();
    irq_trigger_e sources[$];
    gsb_irq_item  irq_item = new();
    logic  [31:0] status;
    logic  [31:0] bits;
    irq_item.srandom($urandom());

    env.bring_up();
    env.clear_counters();

    // Bring-up leaves lock, commit and capture events behind
    env.bus.wr(reg_addr(GSB_BLK_CONTROL, GSB_CTRL_IRQ_ENABLE), 32'h0);
    env.bus.wr(reg_addr(GSB_BLK_CONTROL, GSB_CTRL_ERROR_STATUS), 32'hFFFF_FFFF);
    env.bus.wr(reg_addr(GSB_BLK_CONTROL, GSB_CTRL_IRQ_STATUS), 32'hFFFF_FFFF);
    repeat (20) @(posedge env.ctl.clk_core);
    read_irq(status);
    if (status != 0) env.fail($sformatf("IRQ_STATUS 0x%08h after clearing every bit", status));
    expect_irq("all clear", 1'b0, IRQ_DELAY_MAX);

    for (int s = SRC_COMMIT; s <= SRC_UNIT_ERROR; s++) sources.push_back(irq_trigger_e'(s));
    for (int s = SRC_COMMIT; s <= SRC_UNIT_ERROR; s++) sources.push_back(irq_trigger_e'(s));
    sources.shuffle();

    foreach (sources[i]) begin
      string what;
      irq_item.want_source = int'(sources[i]);
      if (irq_item.randomize() == 0) env.fail("interrupt item did not randomize");
      what = sources[i].name();
      if (irq_item.masked_first) what = {what, " masked"};

      // Every source enabled, or none until the status has been read
      env.bus.wr(reg_addr(GSB_BLK_CONTROL, GSB_CTRL_IRQ_ENABLE),
                 irq_item.masked_first ? 32'h0 : 32'h1FF);
      trigger(sources[i], irq_item.port, bits);
      repeat (irq_item.settle) @(posedge env.ctl.clk_core);
      read_irq(status);
      if (status != bits)
        env.fail($sformatf("%s: IRQ_STATUS 0x%08h, expected 0x%08h", what, status, bits));
      if (irq_item.masked_first) begin
        expect_irq({what, " while disabled"}, 1'b0, 0);
        env.bus.wr(reg_addr(GSB_BLK_CONTROL, GSB_CTRL_IRQ_ENABLE), bits);
        expect_irq({what, " once enabled"}, 1'b1, IRQ_DELAY_MAX);
      end else expect_irq(what, 1'b1, 0);

      // Writing 1 to the other bits, or 0 to its own, leaves the bits set
      env.bus.wr(reg_addr(GSB_BLK_CONTROL, GSB_CTRL_IRQ_STATUS), ~bits);
      read_irq(status);
      if (status != bits)
        env.fail($sformatf("%s: IRQ_STATUS 0x%08h after writing 1 to the other bits", what,
                           status));
      expect_irq({what, " after a write to the other bits"}, 1'b1, 0);

      // Clear, and the error cause behind the error bit first
      if (bits == GSB_IRQ_ERROR)
        env.bus.wr(reg_addr(GSB_BLK_CONTROL, GSB_CTRL_ERROR_STATUS), 32'hFFFF_FFFF);
      env.bus.wr(reg_addr(GSB_BLK_CONTROL, GSB_CTRL_IRQ_STATUS), bits);
      expect_irq({what, " after clearing"}, 1'b0, IRQ_DELAY_MAX);
      read_irq(status);
      if (status != 0) env.fail($sformatf("%s: IRQ_STATUS 0x%08h after clearing", what, status));
      $display("%s: IRQ_STATUS 0x%03h, irq followed it", what, bits);
    end
  endtask

  // --------------------------------------------------------------------------
  // Rate change
  // --------------------------------------------------------------------------

  localparam logic [41:0] INCR_NOMINAL = 42'h215_5555_5555;
  localparam int FRACTION_DROP = 24;

  task automatic read_capture(output logic [79:0] u);
    logic [31:0] lo;
    logic [31:0] hi;
    logic [31:0] frac;
    env.bus.rd(reg_addr(GSB_BLK_TIME, GSB_TIME_CAP_U_NS_LO), lo);
    env.bus.rd(reg_addr(GSB_BLK_TIME, GSB_TIME_CAP_U_NS_HI), hi);
    env.bus.rd(reg_addr(GSB_BLK_TIME, GSB_TIME_CAP_U_FRAC), frac);
    u = {hi, lo, frac[15:0]};
  endtask

  task automatic read_incr(output logic [41:0] incr);
    logic [31:0] lo;
    logic [31:0] hi;
    env.bus.rd(reg_addr(GSB_BLK_TIME, GSB_TIME_INCR_LO), lo);
    env.bus.rd(reg_addr(GSB_BLK_TIME, GSB_TIME_INCR_HI), hi);
    incr = {hi[9:0], lo};
  endtask

  // U counts from zero at the core reset, so while the increment has stayed
  // nominal the U of core cycle c is c increments, presented with 16 of its
  // 40 fraction bits. The cycle is found from the testbench's estimate of U,
  // which is off by far less than one cycle.
  function automatic longint nominal_cycle(real u);
    return longint'(u * 1099511627776.0 / real'(INCR_NOMINAL));
  endfunction

  function automatic logic [79:0] nominal_u(longint c);
    return 80'((128'(c) * 128'(INCR_NOMINAL)) >> FRACTION_DROP);
  endfunction

  // The capture of cycle c would differ if the two increments were taken off
  // after the detecting cycle's U had been truncated
  function automatic bit rounding_shows(longint c);
    logic [127:0] detect = 128'(c + 2) * 128'(INCR_NOMINAL);
    logic [127:0] two = 128'(INCR_NOMINAL) << 1;
    return detect[FRACTION_DROP-1:0] < two[FRACTION_DROP-1:0];
  endfunction

  // Presented U of cycle n after the anchor cycle, whose U with 40 fraction
  // bits is start
  function automatic logic [79:0] predict_u(longint n, logic [127:0] start, logic [41:0] old_incr,
                                           logic [41:0] new_incr, logic [127:0] u_apply,
                                           bit applied);
    logic [127:0] k;
    logic [127:0] value;
    if (!applied) value = start + 128'(n) * 128'(old_incr);
    else begin
      // Cycle k is the first at or after U_apply, and seven more cycles
      // still advance by the old increment
      k = (u_apply <= start) ? 128'd0 : (u_apply - start + 128'(old_incr) - 1) / 128'(old_incr);
      value = start + (k + 7) * 128'(old_incr) + (128'(n) - k - 7) * 128'(new_incr);
    end
    return 80'(value >> FRACTION_DROP);
  endfunction

  task automatic check_capture_u(string what, realtime edge_time, logic [127:0] start,
                                 logic [41:0] new_incr, logic [127:0] u_apply, bit applied,
                                 output logic [79:0] seen);
    longint      n = longint'((edge_time - env.anchor_edge) / CORE_PERIOD);
    logic [79:0] expected;
    read_capture(seen);
    expected = predict_u(n, start, INCR_NOMINAL, new_incr, u_apply, applied);
    if (seen != expected)
      env.fail($sformatf("%s: CAP_U 0x%020h %0d cycles after the anchor, expected 0x%020h", what,
                         seen, n, expected));
    else $display("%s: CAP_U 0x%020h, %0d cycles after the anchor, as predicted", what, seen, n);
  endtask

  task automatic scenario_rate();
    gsb_rate_item   rate_item = new();
    logic    [41:0] new_incr;
    logic    [41:0] incr;
    logic    [79:0] u0;
    logic   [127:0] start;
    longint         c0;
    logic    [79:0] seen;
    logic   [127:0] u_apply;
    logic    [31:0] value;
    longint         w_apply;
    real            u_now;
    real            w_now;
    realtime        edge_time;
    realtime        apply_time;
    rate_item.srandom($urandom());
    if (rate_item.randomize() == 0) env.fail("rate item did not randomize");

    env.bring_up();
    env.clear_counters();
    u0 = 80'(longint'(env.anchor_u * 65536.0));
    c0 = nominal_cycle(env.anchor_u);
    if (u0 != nominal_u(c0))
      env.fail($sformatf("bring-up CAP_U 0x%020h, U of core cycle %0d 0x%020h", u0, c0,
                         nominal_u(c0)));
    start = 128'(c0) * 128'(INCR_NOMINAL);
    read_incr(incr);
    compare("INCR before the change", 64'(incr), 64'(INCR_NOMINAL));

    // Program and arm
    new_incr = 42'(longint'(real'(INCR_NOMINAL) * (1.0 + real'(rate_item.ppm) * 1.0e-6)));
    env.snapshot_time(u_now, w_now);
    w_apply = longint'(w_now) + rate_item.lead_ns;
    u_apply = 128'(w_apply) << 40;
    apply_time = env.time_of_u(real'(w_apply));
    $display("rate: %0d ppm, increment 0x%011h, applied at W %0d ns", rate_item.ppm, new_incr,
             w_apply);
    env.bus.wr(reg_addr(GSB_BLK_TIME, GSB_TIME_RATE_INCR_LO), new_incr[31:0]);
    env.bus.wr(reg_addr(GSB_BLK_TIME, GSB_TIME_RATE_INCR_HI), 32'(new_incr[41:32]));
    env.bus.wr(reg_addr(GSB_BLK_TIME, GSB_TIME_RATE_TIME_LO), 32'(w_apply));
    env.bus.wr(reg_addr(GSB_BLK_TIME, GSB_TIME_RATE_TIME_HI), 32'(w_apply >> 32));
    env.bus.wr(reg_addr(GSB_BLK_TIME, GSB_TIME_RATE_ARM), GSB_TIME_ARM);
    env.bus.rd(reg_addr(GSB_BLK_TIME, GSB_TIME_STATUS), value);
    if ((value & GSB_TIME_STATUS_RATE_ARMED) == 0) env.fail("STATUS.RATE_ARMED clear after arming");

    // A capture before the change follows the old increment
    while ($realtime < apply_time - real'(rate_item.before_ns)) @(posedge env.ctl.clk_core);
    env.pps_pulse(edge_time);
    check_capture_u("capture before the change", edge_time, start, new_incr, u_apply, 1'b0, seen);
    env.bus.rd(reg_addr(GSB_BLK_TIME, GSB_TIME_EVENT), value);
    if ((value & GSB_TIME_EVENT_RATE_APPLIED) != 0) env.fail("EVENT.RATE_APPLIED before U_apply");

    // And one after it the new increment from the eighth cycle on
    while ($realtime < apply_time + real'(rate_item.after_cycles) * CORE_PERIOD)
      @(posedge env.ctl.clk_core);
    env.pps_pulse(edge_time);
    check_capture_u("capture after the change", edge_time, start, new_incr, u_apply, 1'b1, seen);
    read_incr(incr);
    compare("INCR after the change", 64'(incr), 64'(new_incr));
    env.bus.rd(reg_addr(GSB_BLK_TIME, GSB_TIME_STATUS), value);
    if ((value & GSB_TIME_STATUS_RATE_ARMED) != 0) env.fail("STATUS.RATE_ARMED set after U_apply");
    env.bus.rd(reg_addr(GSB_BLK_TIME, GSB_TIME_EVENT), value);
    if ((value & GSB_TIME_EVENT_RATE_APPLIED) == 0) env.fail("EVENT.RATE_APPLIED not set");
    env.bus.wr(reg_addr(GSB_BLK_TIME, GSB_TIME_EVENT), value);

    // The model follows the new rate from the second capture
    env.anchor_edge = edge_time;
    env.anchor_u    = real'(seen[79:16]) + real'(seen[15:0]) / 65536.0;
    env.u_rate      = real'(new_incr) / 1099511627776.0 / CORE_PERIOD;

    // Replicas keep lock through the change, and timestamps and latencies
    // follow the new rate
    for (int p = 0; p < NUM_PORTS_TB; p++) begin
      env.bus.rd(reg_addr(GSB_PORT_BASE(p), GSB_PORT_STATUS), value);
      if ((value & GSB_PORT_STATUS_LOCKED) == 0)
        env.fail($sformatf("port %0d replica unlocked after the rate change", p));
    end
    mixed_traffic(40, 400.0);
    env.drain();
    for (int p = 0; p < NUM_PORTS_TB; p++) begin
      env.bus.rd(reg_addr(GSB_PORT_BASE(p), GSB_PORT_STATUS), value);
      if ((value & GSB_PORT_STATUS_LOCKED) == 0)
        env.fail($sformatf("port %0d replica unlocked after the traffic", p));
    end
    sb.check_all();
  endtask

  // --------------------------------------------------------------------------
  // Wall time below zero
  // --------------------------------------------------------------------------

  task automatic read_words80(logic [31:0] lo_offset, logic [31:0] frac_offset,
                              output logic [79:0] value);
    logic [31:0] lo;
    logic [31:0] hi;
    logic [31:0] frac;
    env.bus.rd(reg_addr(GSB_BLK_TIME, lo_offset), lo);
    env.bus.rd(reg_addr(GSB_BLK_TIME, lo_offset + 4), hi);
    env.bus.rd(reg_addr(GSB_BLK_TIME, frac_offset), frac);
    value = {hi, lo, frac[15:0]};
  endtask

  function automatic real signed80(logic [79:0] value);
    return real'(longint'(value[79:16])) + real'(value[15:0]) / 65536.0;
  endfunction

  // A snapshot while W is below zero: W = U + OFFSET of the epoch, as
  // 80-bit two's complement values, and inside the expected interval
  task automatic check_negative_snapshot(string what, int epoch, logic [79:0] offset,
                                         real w_low, real w_high);
    logic [79:0] u;
    logic [79:0] w;
    logic [31:0] value;
    read_words80(GSB_TIME_U_NS_LO, GSB_TIME_U_FRAC, u);
    read_words80(GSB_TIME_W_NS_LO, GSB_TIME_W_FRAC, w);
    env.bus.rd(reg_addr(GSB_BLK_TIME, GSB_TIME_SNAP_EPOCH), value);
    if (int'(value[1:0]) != epoch) env.fail($sformatf("%s: SNAP_EPOCH %0d, expected %0d", what, value[1:0], epoch));
    if (w != u + offset)
      env.fail($sformatf("%s: W 0x%020h, U 0x%020h plus OFFSET 0x%020h", what, w, u, offset));
    if (signed80(w) < w_low || signed80(w) > w_high)
      env.fail($sformatf("%s: W %.4f ns, expected %.1f to %.1f", what, signed80(w), w_low, w_high));
    else $display("%s: W %.4f ns (0x%020h)", what, signed80(w), w);
  endtask

  // A pps_in capture while W is below zero. CAP_U must be the U of the
  // core edge before the input edge, exactly as that cycle presented it.
  task automatic negative_capture(string what, int epoch, logic [79:0] offset, ref int shows);
    realtime     edge_time;
    real         cap_u;
    real         cap_w;
    int          cap_epoch;
    logic [79:0] u;
    logic [79:0] w;
    longint      c;
    env.pps_pulse(edge_time);
    env.check_capture(cap_u, cap_w, cap_epoch);
    read_words80(GSB_TIME_CAP_U_NS_LO, GSB_TIME_CAP_U_FRAC, u);
    read_words80(GSB_TIME_CAP_W_NS_LO, GSB_TIME_CAP_W_FRAC, w);
    c = nominal_cycle(env.u_at(edge_time));
    if (cap_epoch != epoch) env.fail($sformatf("%s: CAP_EPOCH %0d, expected %0d", what, cap_epoch, epoch));
    if (w != u + offset)
      env.fail($sformatf("%s: CAP_W 0x%020h, CAP_U 0x%020h plus OFFSET 0x%020h", what, w, u, offset));
    if (!w[79]) env.fail($sformatf("%s: CAP_W 0x%020h not below zero", what, w));
    if (cap_u - env.u_at(edge_time) > 0.01 || env.u_at(edge_time) - cap_u > 0.01)
      env.fail($sformatf("%s: CAP_U %.4f, U of the core edge before pps_in %.4f", what, cap_u,
                         env.u_at(edge_time)));
    if (u != nominal_u(c))
      env.fail($sformatf("%s: CAP_U 0x%020h, U of core cycle %0d 0x%020h", what, u, c,
                         nominal_u(c)));
    if (rounding_shows(c)) shows++;
    $display("%s: CAP_U 0x%020h (cycle %0d), CAP_W %.4f ns", what, u, c, signed80(w));
  endtask

  // Steps take W below zero. pps_out must rise at -1 s and at 0 s, a step
  // must apply at a STEP_TIME below zero, and the snapshot and the captures
  // must read W in two's complement.
  task automatic scenario_wall_negative();
    real            u_now;
    real            w_now;
    real            w_step;
    real            offset;
    real            first_offset;
    real            seconds          [2];
    realtime        t_apply;
    realtime        t_second         [2];
    longint         delta;
    longint         total;
    logic    [79:0] offset_bits;
    logic    [79:0] offset_read;
    logic    [31:0] value;
    int             width = 50;
    int             shows = 0;
    int             captures = 0;
    env.bring_up();
    fork
      watch_pps();
    join_none
    env.bus.wr(reg_addr(GSB_BLK_TIME, GSB_TIME_PPS_WIDTH), 32'(width));

    // Step W to 8 us before -1 s
    env.snapshot_time(u_now, w_now);
    w_step = $floor(w_now) + 2000.0;
    delta  = longint'(-1.0e9 - 8000.0 - w_step);
    total  = delta;
    arm_step(w_step, delta);
    offset       = real'(delta);
    first_offset = offset;
    offset_bits  = {delta, 16'h0};
    seconds[0]   = -1.0e9;
    t_apply      = next_core_edge(env.time_of_u(w_step));
    t_second[0]  = next_core_edge(env.time_of_u(seconds[0] - offset));
    while ($realtime < t_apply + 1500.0) @(posedge env.ctl.clk_core);
    read_words80(GSB_TIME_OFFSET_LO(1), GSB_TIME_OFFSET_FRAC(1), offset_read);
    if (offset_read != offset_bits)
      env.fail($sformatf("OFFSET[1] 0x%020h, expected 0x%020h", offset_read, offset_bits));
    check_negative_snapshot("first step", 1, offset_bits, -1.0e9 - 8000.0, -1.0e9);
    negative_capture("capture below -1 s", 1, offset_bits, shows);
    captures++;

    // Step from below -1 s to 6 us before 0, armed at a STEP_TIME below zero
    while ($realtime < t_second[0] + 2000.0) @(posedge env.ctl.clk_core);
    env.snapshot_time(u_now, w_now);
    w_step = $floor(w_now) + 3000.0;
    delta  = longint'(-6000.0 - w_step);
    total += delta;
    arm_step(w_step, delta);
    t_apply = next_core_edge(env.time_of_u(w_step - offset));
    $display("second step armed at W %.0f ns, U_apply %.1f ns", w_step, w_step - offset);
    while ($realtime < t_apply - 40.0 * CORE_PERIOD) @(posedge env.ctl.clk_core);
    env.bus.rd(reg_addr(GSB_BLK_TIME, GSB_TIME_STATUS), value);
    if (GSB_TIME_STATUS_EPOCH(value) != 1 || (value & GSB_TIME_STATUS_STEP_ARMED) == 0)
      env.fail($sformatf("time STATUS 0x%08h 40 cycles before a step armed below zero", value));
    while ($realtime < t_apply + 40.0 * CORE_PERIOD) @(posedge env.ctl.clk_core);
    env.bus.rd(reg_addr(GSB_BLK_TIME, GSB_TIME_STATUS), value);
    if (GSB_TIME_STATUS_EPOCH(value) != 2 || (value & GSB_TIME_STATUS_STEP_ARMED) != 0)
      env.fail($sformatf("time STATUS 0x%08h 40 cycles after a step armed below zero", value));
    offset      = real'(total);
    offset_bits = {total, 16'h0};
    seconds[1]  = 0.0;
    t_second[1] = next_core_edge(env.time_of_u(seconds[1] - offset));
    check_negative_snapshot("second step", 2, offset_bits, -6000.0, 0.0);

    // Captures until the order of rounding has shown at least twice
    while ((shows < 2 || captures < 3) && captures < 10 && $realtime < t_second[1] - 1000.0) begin
      repeat ($urandom_range(1, 40)) @(posedge env.ctl.clk_core);
      negative_capture($sformatf("capture %0d below 0", captures), 2, offset_bits, shows);
      captures++;
    end
    $display("wall_negative: %0d captures, %0d of them would differ with U truncated first",
             captures, shows);
    if (shows < 2) env.fail($sformatf("only %0d captures tell the order of rounding", shows));

    // One pulse at each whole second, 5 cycles after the first cycle at or past it
    while ($realtime < t_second[1] + 2000.0) @(posedge env.ctl.clk_core);
    foreach (pps_rises[k]) begin
      real u_rise = env.u_at(pps_rises[k]);
      $display("pps_out rise %0d at %.1f ns, W %.1f ns", k, pps_rises[k],
               u_rise + ((pps_rises[k] >= t_apply) ? offset : first_offset));
    end
    foreach (t_second[k]) begin
      bit found = 0;
      foreach (pps_rises[r])
        if (pps_rises[r] > t_second[k] + 4.5 * CORE_PERIOD &&
            pps_rises[r] < t_second[k] + 5.5 * CORE_PERIOD)
          found = 1;
      if (!found) env.fail($sformatf("no pps_out rise 5 core cycles after W %.0f ns", seconds[k]));
      else $display("pps_out rose 5 core cycles after W %.0f ns", seconds[k]);
    end
    if (pps_rises.size() != 2 || pps_falls.size() != 2)
      env.fail($sformatf("pps_out: %0d rises and %0d falls around two whole seconds",
                         pps_rises.size(), pps_falls.size()));
    env.bus.rd(reg_addr(GSB_BLK_TIME, GSB_TIME_EVENT), value);
    if ((value & GSB_TIME_EVENT_PPS_OUT) == 0) env.fail("EVENT.PPS_OUT not set by a pulse");
    env.snapshot_time(u_now, w_now);
    $display("wall_negative: W %.1f ns at the end", w_now);
  endtask

  // --------------------------------------------------------------------------
  // Interval timer swaps
  // --------------------------------------------------------------------------

  localparam int SWAP_SLACK_CYCLES = 100;
  localparam int POLL_CYCLES = 24;

  longint interval_totals[MAX_HISTS];
  int     last_interval;
  longint last_swap_cycle;
  int     timer_swaps;

  function automatic longint core_cycle();
    return longint'($realtime / CORE_PERIOD);
  endfunction

  // A newly frozen interval must follow the last one, and its counts are
  // added to the run's totals
  task automatic poll_frozen(int period, bit timed);
    logic [31:0] status;
    logic [31:0] interval;
    logic [31:0] lo;
    logic [31:0] hi;
    longint      now;
    env.bus.rd(reg_addr(GSB_BLK_HIST, GSB_HIST_STATUS), status);
    env.bus.rd(reg_addr(GSB_BLK_HIST, GSB_HIST_FROZEN_INTERVAL), interval);
    if (!status[1] || int'(interval[15:0]) == last_interval) return;
    now = core_cycle();
    if (int'(interval[15:0]) != ((last_interval + 1) & 16'hFFFF))
      env.fail($sformatf("frozen interval %0d after interval %0d", interval[15:0], last_interval));
    if (timed) begin
      if (now - last_swap_cycle > period + SWAP_SLACK_CYCLES)
        env.fail($sformatf("interval %0d frozen %0d cycles after the last, period %0d",
                           interval[15:0], now - last_swap_cycle, period));
      if (timer_swaps > 0 && now - last_swap_cycle < period - SWAP_SLACK_CYCLES)
        env.fail($sformatf("interval %0d frozen %0d cycles after the last, period %0d",
                           interval[15:0], now - last_swap_cycle, period));
      timer_swaps++;
    end
    for (int h = 0; h < CFG_HISTS_TB; h++) begin
      env.bus.rd(reg_addr(GSB_BLK_HIST, GSB_HIST_STAT_COUNT_LO(h)), lo);
      env.bus.rd(reg_addr(GSB_BLK_HIST, GSB_HIST_STAT_COUNT_HI(h)), hi);
      interval_totals[h] += longint'({hi[15:0], lo});
    end
    $display("interval %0d frozen at cycle %0d", interval[15:0], now);
    last_interval   = int'(interval[15:0]);
    last_swap_cycle = now;
  endtask

  task automatic scenario_interval_swap();
    gsb_interval_item interval_item = new();
    logic      [31:0] value;
    corr_counts_t     c = '{default: 0};
    bit               polling = 1;
    longint           total = 0;
    interval_item.srandom($urandom());
    if (interval_item.randomize() == 0) env.fail("interval item did not randomize");

    env.bring_up();
    env.clear_counters();
    foreach (interval_totals[h]) interval_totals[h] = 0;
    // The next interval to freeze is the active one
    env.bus.rd(reg_addr(GSB_BLK_ROUTER, GSB_ROUTER_STATUS), value);
    last_interval = int'((value[31:16] - 16'd1) & 16'hFFFF);
    timer_swaps = 0;
    $display("interval_swap: period %0d cycles, %0d pairs %0d ns apart", interval_item.period,
             interval_item.pairs, interval_item.spacing);

    // Timer on, traffic across several intervals
    env.bus.wr(reg_addr(GSB_BLK_ROUTER, GSB_ROUTER_INTERVAL_PERIOD), 32'(interval_item.period));
    last_swap_cycle = core_cycle();
    mixed_traffic(interval_item.pairs, real'(interval_item.spacing));
    fork
      begin
        env.drain();
        polling = 0;
      end
      while (polling) begin
        poll_frozen(interval_item.period, 1'b1);
        repeat (POLL_CYCLES) @(posedge env.ctl.clk_core);
      end
    join

    // Timer off, then the last interval is closed by command
    env.bus.wr(reg_addr(GSB_BLK_ROUTER, GSB_ROUTER_INTERVAL_PERIOD), 32'h0);
    repeat (POLL_CYCLES) @(posedge env.ctl.clk_core);
    poll_frozen(interval_item.period, 1'b1);
    repeat (3 * interval_item.period) @(posedge env.ctl.clk_core);
    env.bus.rd(reg_addr(GSB_BLK_HIST, GSB_HIST_FROZEN_INTERVAL), value);
    if (int'(value[15:0]) != last_interval)
      env.fail($sformatf("interval %0d frozen after the timer was turned off", value[15:0]));
    env.bus.rd(reg_addr(GSB_BLK_ROUTER, GSB_ROUTER_SWAPS), value);
    compare("router SWAPS of the timer", 64'(value), 64'(timer_swaps));
    if (timer_swaps < 2) env.fail($sformatf("only %0d timer swaps in the run", timer_swaps));
    env.swap_and_scan();
    poll_frozen(interval_item.period, 1'b0);

    // Every sample in exactly one interval of its histogram
    sb.check_all(0);
    for (int h = 0; h < sb.hists_checked; h++) sb.check_frozen(h);
    env.read_corr(c);
    for (int h = 0; h < CFG_HISTS_TB; h++) total += interval_totals[h];
    for (int h = 2; h < CFG_HISTS_TB; h++)
      compare($sformatf("histogram %0d count over the intervals", h), interval_totals[h], 0);
    compare("histogram counts over the intervals", total, c.samples);
    if (total < sb.model.exp_samples_min || total > sb.model.exp_samples_max)
      env.fail($sformatf("histogram counts %0d over the intervals, model %0d to %0d", total,
                         sb.model.exp_samples_min, sb.model.exp_samples_max));
    $display("interval_swap: %0d timer swaps, %0d samples", timer_swaps, total);
  endtask

  // --------------------------------------------------------------------------
  // Commits without a map change
  // --------------------------------------------------------------------------

  localparam int SCAN_START_CYCLES = 200;
  localparam int ACCEPT_CYCLES = 100;

  typedef struct {
    int generation;
    int interval;
    int bank;
    bit split;
    int swaps;
    int frozen_interval;
  } bank_state_t;

  task automatic read_bank_state(output bank_state_t state);
    logic [31:0] value;
    env.bus.rd(reg_addr(GSB_BLK_CONTROL, GSB_CTRL_GENERATION), value);
    state.generation = int'(value[7:0]);
    env.bus.rd(reg_addr(GSB_BLK_ROUTER, GSB_ROUTER_STATUS), value);
    state.interval = int'(GSB_ROUTER_STATUS_INTERVAL(value));
    state.bank     = int'(value[0]);
    state.split    = value[2];
    env.bus.rd(reg_addr(GSB_BLK_ROUTER, GSB_ROUTER_SWAPS), value);
    state.swaps = int'(value);
    env.bus.rd(reg_addr(GSB_BLK_HIST, GSB_HIST_FROZEN_INTERVAL), value);
    state.frozen_interval = int'(value[15:0]);
  endtask

  // No commit swaps the banks: same interval, bank and swap count
  task automatic expect_no_swap(string step, bank_state_t earlier, bank_state_t now);
    compare({step, ": router INTERVAL"}, 64'(now.interval), 64'(earlier.interval));
    compare({step, ": router ACTIVE_BANK"}, 64'(now.bank), 64'(earlier.bank));
    compare({step, ": router SPLIT_ACTIVE"}, 64'(now.split), 64'(0));
    compare({step, ": router SWAPS"}, 64'(now.swaps), 64'(earlier.swaps));
    compare({step, ": FROZEN_INTERVAL"}, 64'(now.frozen_interval), 64'(earlier.frozen_interval));
  endtask

  // The router is read first, so that a freeze sent at the end of a split
  // has reached the engine by the time SCAN_BUSY is read
  task automatic wait_banks_idle();
    logic [31:0] hist_status = '0;
    logic [31:0] router_status = '0;
    int          idle_reads = 0;
    for (int i = 0; i < 3000; i++) begin
      env.bus.rd(reg_addr(GSB_BLK_ROUTER, GSB_ROUTER_STATUS), router_status);
      env.bus.rd(reg_addr(GSB_BLK_HIST, GSB_HIST_STATUS), hist_status);
      if ((hist_status & GSB_HIST_STATUS_SCAN_BUSY) == 0 &&
          (router_status & (GSB_ROUTER_STATUS_SPLIT_ACTIVE | GSB_ROUTER_STATUS_SWAP_PENDING)) == 0)
        idle_reads++;
      else idle_reads = 0;
      if (idle_reads == 2) return;
      repeat (50) @(posedge env.ctl.clk_core);
    end
    env.fail("banks not idle");
  endtask

  // Every ring threshold and quantile fraction, then a check that MAP_DIRTY
  // stayed clear
  task automatic write_plain_settings();
    logic [31:0] status;
    for (int r = 0; r < RINGS; r++)
      env.bus.wr(reg_addr(GSB_BLK_ROUTER, GSB_ROUTER_THRESHOLD(r)), $urandom);
    for (int k = 0; k < 4; k++)
      env.bus.wr(reg_addr(GSB_BLK_HIST, GSB_HIST_QUANTILE_FRACTION(k)),
                 32'($urandom_range(65535, 1)));
    env.bus.rd(reg_addr(GSB_BLK_CONTROL, GSB_CTRL_COMMIT_STATUS), status);
    if ((status & GSB_CTRL_COMMIT_MAP_DIRTY) != 0)
      env.fail($sformatf("COMMIT_STATUS 0x%08h: MAP_DIRTY set by thresholds and fractions",
                         status));
  endtask

  task automatic histogram_total(output longint total);
    logic [31:0] lo;
    logic [31:0] hi;
    total = 0;
    for (int h = 0; h < CFG_HISTS_TB; h++) begin
      env.bus.rd(reg_addr(GSB_BLK_HIST, GSB_HIST_STAT_COUNT_LO(h)), lo);
      env.bus.rd(reg_addr(GSB_BLK_HIST, GSB_HIST_STAT_COUNT_HI(h)), hi);
      total += longint'({hi[15:0], lo});
    end
  endtask

  // Thresholds and quantile fractions are committed without a swap, also
  // while the scanner is busy, and a map written with its own value swaps
  task automatic scenario_no_map_swap();
    bank_state_t  start;
    bank_state_t  now;
    bank_state_t  before_map;
    corr_counts_t c = '{default: 0};
    logic  [31:0] value;
    logic  [31:0] status;
    longint       total;
    int           plain_gen;
    int           old_samples = 0;
    int           new_samples = 0;

    env.bring_up();
    wait_banks_idle();
    env.clear_counters();
    read_bank_state(start);

    // Samples on both sides of a threshold and fraction commit
    mixed_traffic(40, 300.0);
    env.drain();
    write_plain_settings();
    env.commit();
    env.wait_barrier();
    plain_gen = env.generation;
    read_bank_state(now);
    compare("GENERATION after the threshold commit", 64'(now.generation), 64'(plain_gen));
    expect_no_swap("threshold commit", start, now);
    mixed_traffic(40, 300.0);
    env.drain();
    read_bank_state(now);
    expect_no_swap("traffic after the threshold commit", start, now);
    foreach (env.mon.samples[i]) begin
      if (int'(env.mon.samples[i].s.gen) == plain_gen) new_samples++;
      else old_samples++;
    end
    $display("no_map_swap: %0d samples before the commit, %0d after", old_samples,
             new_samples);
    if (old_samples == 0 || new_samples == 0)
      env.fail("no samples on one side of the threshold commit");

    // One interval holds both generations
    env.swap_and_scan();
    env.bus.rd(reg_addr(GSB_BLK_HIST, GSB_HIST_FROZEN_INTERVAL), value);
    compare("FROZEN_INTERVAL after the command swap", 64'(value[15:0]), 64'(start.interval));
    env.read_corr(c);
    histogram_total(total);
    compare("histogram counts of the interval", total, c.samples);

    // A command swap starts a scan, and a threshold and fraction commit
    // issued during it is accepted at once
    env.bus.wr(reg_addr(GSB_BLK_ROUTER, GSB_ROUTER_CONTROL), GSB_ROUTER_CONTROL_SWAP);
    for (int i = 0; i < SCAN_START_CYCLES; i++) begin
      env.bus.rd(reg_addr(GSB_BLK_HIST, GSB_HIST_STATUS), status);
      if ((status & GSB_HIST_STATUS_SCAN_BUSY) != 0) break;
      @(posedge env.ctl.clk_core);
    end
    if ((status & GSB_HIST_STATUS_SCAN_BUSY) == 0) env.fail("command swap started no scan");
    repeat (20) @(posedge env.ctl.clk_core);
    read_bank_state(before_map);
    write_plain_settings();
    env.commit();
    repeat (ACCEPT_CYCLES) @(posedge env.ctl.clk_core);
    env.bus.rd(reg_addr(GSB_BLK_HIST, GSB_HIST_STATUS), status);
    read_bank_state(now);
    if ((status & GSB_HIST_STATUS_SCAN_BUSY) == 0)
      env.fail("scan ended before the commit could be checked");
    compare("GENERATION during the scan", 64'(now.generation), 64'(env.generation));
    env.bus.rd(reg_addr(GSB_BLK_CONTROL, GSB_CTRL_COMMIT_STATUS), value);
    if ((value & (GSB_CTRL_COMMIT_PENDING | GSB_CTRL_COMMIT_HELD_SCAN)) != 0)
      env.fail($sformatf("COMMIT_STATUS 0x%08h: commit held during the scan", value));
    env.bus.rd(reg_addr(GSB_BLK_CONTROL, GSB_CTRL_COMMIT_LATENCY), value);
    if (value[15:0] > 64 || value[15:0] == 0)
      env.fail($sformatf("COMMIT_LATENCY %0d during the scan, limit 64", value[15:0]));
    env.wait_barrier();
    wait_banks_idle();
    read_bank_state(now);
    expect_no_swap("commit during the scan", before_map, now);

    // A map written with the value it holds sets MAP_DIRTY, and its commit
    // opens the next interval and freezes the old one once it has drained
    env.set_map(1, 0, 1'b1);
    env.bus.rd(reg_addr(GSB_BLK_CONTROL, GSB_CTRL_COMMIT_STATUS), status);
    if ((status & GSB_CTRL_COMMIT_MAP_DIRTY) == 0)
      env.fail($sformatf("COMMIT_STATUS 0x%08h: MAP_DIRTY clear after a MAP write", status));
    env.commit();
    env.wait_barrier();
    wait_banks_idle();
    read_bank_state(now);
    compare("map commit: router SWAPS", 64'(now.swaps), 64'(before_map.swaps + 1));
    compare("map commit: router INTERVAL", 64'(now.interval),
            64'((before_map.interval + 1) & 16'hFFFF));
    compare("map commit: router ACTIVE_BANK", 64'(now.bank), 64'(1 - before_map.bank));
    compare("map commit: FROZEN_INTERVAL", 64'(now.frozen_interval), 64'(before_map.interval));
    env.bus.rd(reg_addr(GSB_BLK_ROUTER, GSB_ROUTER_STATUS), value);
    compare("map commit: router SPLIT_GEN", 64'(GSB_ROUTER_STATUS_SPLIT_GEN(value)),
            64'(env.generation));

    // Traffic in the new interval, then the whole run against the model
    mixed_traffic(30, 300.0);
    env.drain();
    sb.check_all();
  endtask

  task run(string name);
    case (name)
      "no_map_swap":   scenario_no_map_swap();
      "interval_swap": scenario_interval_swap();
      "port_counters": scenario_port_counters();
      "irq_sources":   scenario_irq_sources();
      "rate":          scenario_rate();
      "wall_negative": scenario_wall_negative();
      default:         super.run(name);
    endcase
  endtask
endclass
