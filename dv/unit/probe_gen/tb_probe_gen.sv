// ============================================================================
// tb_probe_gen.sv : probe generator against a bit-serial frame model
// ============================================================================

module tb_probe_gen;

  import gsb_pkg::*;

  timeunit 1ns; timeprecision 1ps;

  localparam gsb_cfg_t CFG = GSB_CFG_FULL;
  localparam int NP = CFG.num_ports;
  localparam int WATCHDOG_CYCLES = 3_000_000;

  localparam logic [19:0] BASE = 20'h70000;
  localparam logic [19:0] R_CONTROL = BASE + 20'h0000;
  localparam logic [19:0] R_STATUS = BASE + 20'h0004;
  localparam logic [19:0] R_ETHERTYPE = BASE + 20'h0008;

  localparam int F_CONTROL = 0;
  localparam int F_INTERVAL = 1;
  localparam int F_LENGTH = 2;
  localparam int F_DST_LO = 3;
  localparam int F_DST_HI = 4;
  localparam int F_SRC_LO = 5;
  localparam int F_SRC_HI = 6;

  localparam int ORDER[4] = '{7, 15, 23, 31};
  localparam int TAP[4] = '{6, 14, 18, 28};

  function automatic logic [19:0] counter_addr(int lane, int index);
    return BASE + 20'h0100 + 20'(lane * 16 + index * 4);
  endfunction

  function automatic logic [19:0] shadow_addr(int lane, int field);
    return BASE + 20'h8000 + 20'(lane * 32 + field * 4);
  endfunction

  function automatic logic [19:0] active_addr(int slot, int lane, int field);
    return BASE + 20'h1000 + 20'(slot * 256 + lane * 32 + field * 4);
  endfunction

  // --------------------------------------------------------------------------
  // Clock, reset and bookkeeping
  // --------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int cycle = 0;
  int errors = 0;
  string scenario;

  always #1.0417 clk = !clk;
  always @(posedge clk) cycle <= cycle + 1;

  function automatic void check(bit condition, string message);
    if (!condition) begin
      errors++;
      if (errors < 40) $display("ERROR at cycle %0d: %s", cycle, message);
    end
  endfunction

  // --------------------------------------------------------------------------
  // DUT
  // --------------------------------------------------------------------------
  gsb_reg_req_t                  reg_req = '0;
  gsb_reg_rsp_t                  reg_rsp;
  gsb_commit_t                   commit = '0;
  logic          [    GEN_W-1:0] generation = '0;
  logic          [       NP-1:0] port_in_reset = '0;
  logic                          ptx_valid          [NP];
  gsb_ptx_word_t                 ptx_word           [NP];
  logic                          ptx_ready          [NP];
  logic          [NUM_SLOTS-1:0] busy_slot;

  gsb_probe_gen #(
      .CFG(CFG)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .reg_req      (reg_req),
      .reg_rsp      (reg_rsp),
      .commit       (commit),
      .generation   (generation),
      .port_in_reset(port_in_reset),
      .ptx_valid    (ptx_valid),
      .ptx_word     (ptx_word),
      .ptx_ready    (ptx_ready),
      .busy_slot    (busy_slot)
  );

  // --------------------------------------------------------------------------
  // Register bus
  // --------------------------------------------------------------------------
  task automatic reg_access(bit write, logic [19:0] addr, logic [31:0] wdata,
                            output logic [31:0] rdata, output bit error, input bit at_once = 0);
    int waited = 0;
    if (!at_once) @(negedge clk);
    reg_req.valid = 1'b1;
    reg_req.write = write;
    reg_req.addr  = addr;
    reg_req.wdata = wdata;
    do begin
      @(posedge clk);
      #0.1;
      waited++;
    end while (!reg_rsp.ready && waited < REG_TIMEOUT);
    check(reg_rsp.ready, $sformatf("no register answer at %h", addr));
    rdata = reg_rsp.rdata;
    error = reg_rsp.error;
    @(negedge clk);
    reg_req = '0;
  endtask

  task automatic reg_write(logic [19:0] addr, logic [31:0] wdata, bit expect_error = 0);
    logic [31:0] rdata;
    bit          error;
    reg_access(1'b1, addr, wdata, rdata, error);
    check(error == expect_error, $sformatf(
          "write %h error %0d, expected %0d", addr, error, expect_error));
  endtask

  task automatic reg_read(logic [19:0] addr, output logic [31:0] rdata, input bit expect_error = 0);
    bit error;
    reg_access(1'b0, addr, '0, rdata, error);
    check(error == expect_error, $sformatf(
          "read %h error %0d, expected %0d", addr, error, expect_error));
  endtask

  task automatic expect_reg(logic [19:0] addr, logic [31:0] value);
    logic [31:0] rdata;
    reg_read(addr, rdata);
    check(rdata == value, $sformatf("register %h reads %h, expected %h", addr, rdata, value));
  endtask

  // --------------------------------------------------------------------------
  // Settings model: shadow, committed generations, generation history
  // --------------------------------------------------------------------------
  typedef struct {
    bit          enable;
    int          prbs;
    int          stream;
    logic [31:0] interval;
    int          length;
    logic [47:0] dst;
    logic [47:0] src;
  } lane_cfg_t;

  typedef lane_cfg_t gen_cfg_t[NP];

  lane_cfg_t        shadow                     [NP];
  gen_cfg_t         committed                  [int];  // by generation count since reset
  int               gen_count = 0;
  int               gen_change_cycle           [int];  // cycle from which a generation is current
  logic      [15:0] ethertype = ETH_PROBE_DFLT;

  function automatic lane_cfg_t reset_cfg();
    lane_cfg_t c;
    c.enable   = 0;
    c.prbs     = 0;
    c.stream   = 0;
    c.interval = 0;
    c.length   = 64;
    c.dst      = '0;
    c.src      = '0;
    return c;
  endfunction

  function automatic void model_reset_settings();
    gen_cfg_t g;
    foreach (shadow[i]) shadow[i] = reset_cfg();
    foreach (g[i]) g[i] = reset_cfg();
    committed.delete();
    gen_change_cycle.delete();
    gen_count           = 0;
    committed[0]        = g;
    gen_change_cycle[0] = 0;
    ethertype           = ETH_PROBE_DFLT;
  endfunction

  function automatic int gen_at(int at_cycle);
    int g = gen_count;
    while (g > 0 && gen_change_cycle[g] > at_cycle) g--;
    return g;
  endfunction

  task automatic write_lane(int lane, lane_cfg_t c);
    reg_write(shadow_addr(lane, F_CONTROL), 32'(c.enable) | 32'(c.prbs << 4) | 32'(c.stream << 8));
    reg_write(shadow_addr(lane, F_INTERVAL), c.interval);
    reg_write(shadow_addr(lane, F_LENGTH), 32'(c.length));
    reg_write(shadow_addr(lane, F_DST_LO), c.dst[31:0]);
    reg_write(shadow_addr(lane, F_DST_HI), 32'(c.dst[47:32]));
    reg_write(shadow_addr(lane, F_SRC_LO), c.src[31:0]);
    reg_write(shadow_addr(lane, F_SRC_HI), 32'(c.src[47:32]));
    if (c.length < 64) c.length = 64;
    if (c.length > 9216) c.length = 9216;
    shadow[lane] = c;
  endtask

  // Commit as the control unit does: wait for a free slot, then one cycle of
  // commit.valid with the generation already advanced.
  task automatic do_commit();
    logic [GEN_W-1:0] next_gen;
    next_gen = GEN_W'(gen_count + 1);
    @(negedge clk);
    while (busy_slot[gen_slot(next_gen)]) @(negedge clk);
    commit.valid = 1'b1;
    commit.gen   = next_gen;
    generation   = next_gen;
    gen_count++;
    committed[gen_count] = shadow;
    gen_change_cycle[gen_count] = cycle + 1;
    @(negedge clk);
    commit.valid = 1'b0;
  endtask

  function automatic lane_cfg_t random_cfg(int lane, bit enable);
    lane_cfg_t c;
    int pick;
    c.enable = enable;
    c.prbs   = $urandom_range(0, 3);
    c.stream = ($urandom_range(0, 3) == 0) ? $urandom_range(0, 7) : lane;
    pick     = $urandom_range(0, 9);
    if (pick < 6) c.length = $urandom_range(64, 200);
    else if (pick < 9) c.length = $urandom_range(64, 1600);
    else c.length = $urandom_range(8000, 9216);
    c.interval = ($urandom_range(0, 2) == 0) ? 32'($urandom_range(0, 3)) :
        32'($urandom_range(0, 400));
    c.dst = {16'($urandom), 32'($urandom)};
    c.src = {16'($urandom), 32'($urandom)};
    return c;
  endfunction

  // --------------------------------------------------------------------------
  // Backpressure
  // --------------------------------------------------------------------------
  typedef enum {
    READY_ALWAYS,
    READY_RANDOM,
    READY_PORT_RATE
  } ready_mode_e;

  ready_mode_e ready_mode = READY_ALWAYS;
  int          ready_percent = 70;
  int          drain_credit              [NP];
  bit          ready_block               [NP];

  // The port rate model drains 390.625 words per 480 core cycles
  always @(negedge clk) begin
    for (int i = 0; i < NP; i++) begin
      unique case (ready_mode)
        READY_ALWAYS: ptx_ready[i] <= !port_in_reset[i];
        READY_RANDOM: ptx_ready[i] <= !port_in_reset[i] && $urandom_range(0, 99) < ready_percent;
        default: begin
          drain_credit[i] += 390625;
          if (drain_credit[i] >= 480000) begin
            drain_credit[i] -= 480000;
            ptx_ready[i] <= !port_in_reset[i];
          end else begin
            ptx_ready[i] <= 1'b0;
          end
        end
      endcase
      if (ready_block[i]) ptx_ready[i] <= 1'b0;
    end
  end

  // --------------------------------------------------------------------------
  // Frame model
  // --------------------------------------------------------------------------
  typedef struct {
    bit          started;
    int          last_offer;
    int          last_gen;
    int          last_stream;
    int          last_prbs;
    logic [31:0] last_seq;
    logic [30:0] prbs_state;        // bit k is b(n-1-k)
    bit          port_reset_since;
  } stream_t;

  typedef struct {
    int          gen;
    bit          restart;
    logic [31:0] seq;
    logic [30:0] prbs_state;
  } outcome_t;

  stream_t       lane_state       [NP];
  int            frames_seen      [NP];
  int            frames_abandoned [NP];
  int            port_resets      [NP];
  int            frame_bytes_seen [NP] [int];
  int            words_total = 0;
  gsb_ptx_word_t collected        [NP] [$];
  bit            in_frame         [NP];
  int            offer_cycle      [NP];
  bit            offer_seen       [NP];
  int            disabled_from    [NP] [$];
  int            disabled_to      [NP] [$];
  int            starts           [NP] [$];
  int            quiet_checks = 0;

  function automatic bit prbs_bit(ref logic [30:0] state, input int prbs);
    bit value;
    value = state[ORDER[prbs]-1] ^ state[TAP[prbs]-1];
    state = {state[29:0], value};
    return value;
  endfunction

  function automatic logic [63:0] prbs_word(ref logic [30:0] state, input int prbs);
    logic [63:0] word;
    for (int j = 0; j < 64; j++) word[j] = prbs_bit(state, prbs);
    return word;
  endfunction

  function automatic logic [7:0] header_byte(lane_cfg_t c, logic [31:0] seq, int index);
    if (index < 6) return c.dst[8*(5-index)+:8];
    if (index < 12) return c.src[8*(11-index)+:8];
    if (index == 12) return ethertype[15:8];
    if (index == 13) return ethertype[7:0];
    if (index == 14) return 8'(c.stream);
    if (index >= 16 && index < 20) return seq[8*(19-index)+:8];
    return 8'h00;
  endfunction

  // A lane was disabled in some generation current in [from, to]
  function automatic bit disabled_within(int lane, int from, int to);
    foreach (disabled_from[lane][k]) begin
      if (disabled_from[lane][k] <= to && disabled_to[lane][k] >= from) return 1;
    end
    return 0;
  endfunction

  // Compare one frame against settings c; resync takes the PRBS from the
  // first payload word after a port reset.
  function automatic bit frame_matches(int lane, lane_cfg_t c, bit restart, bit resync,
                                       logic [31:0] seq, ref logic [30:0] state, output string why);
    gsb_ptx_word_t        words       [$];
    int                   data_bytes;
    int                   count;
    logic          [63:0] expect_word;
    words      = collected[lane];
    data_bytes = c.length - 4;
    count      = (data_bytes + 7) / 8;
    why        = "";
    if (words.size() != count) begin
      why = $sformatf("%0d words, settings give %0d", words.size(), count);
      return 0;
    end
    if (restart) state = '1;
    for (int k = 0; k < count; k++) begin
      int valid_bytes;
      valid_bytes = (k == count - 1) ? data_bytes - 8 * k : 8;
      if (words[k].sof != (k == 0) || words[k].eof != (k == count - 1) ||
          int'(words[k].bytes) != valid_bytes) begin
        why = $sformatf(
            "word %0d framing sof %0d eof %0d bytes %0d",
            k,
            words[k].sof,
            words[k].eof,
            words[k].bytes
        );
        return 0;
      end
      if (k < 4) begin
        for (int b = 0; b < 8; b++) expect_word[8*b+:8] = header_byte(c, seq, 8 * k + b);
      end else if (resync && k == 4) begin
        expect_word = words[k].data;
        for (int j = 0; j < 31; j++) state[j] = expect_word[63-j];
      end else begin
        expect_word = prbs_word(state, c.prbs);
      end
      for (int b = valid_bytes; b < 8; b++) expect_word[8*b+:8] = 8'h00;
      if (words[k].data != expect_word) begin
        why = $sformatf("word %0d is %h, expected %h", k, words[k].data, expect_word);
        return 0;
      end
    end
    return 1;
  endfunction

  function automatic void check_frame(int lane);
    int       first;
    int       last;
    string    why;
    string    reasons;
    bit       matched;
    outcome_t result;
    first   = gen_at(offer_cycle[lane] - 4);
    last    = gen_at(offer_cycle[lane] - 1);
    matched = 0;
    reasons = "";
    if (lane_state[lane].started && first < lane_state[lane].last_gen)
      first = lane_state[lane].last_gen;
    for (int g = last; g >= first && !matched; g--) begin
      lane_cfg_t c;
      bit must_restart;
      bit may_restart;
      c = committed[g][lane];
      if (!c.enable) continue;
      must_restart = !lane_state[lane].started || c.stream != lane_state[lane].last_stream ||
          c.prbs != lane_state[lane].last_prbs ||
          disabled_within(lane, lane_state[lane].last_offer, offer_cycle[lane] - 6);
      may_restart = must_restart ||
          disabled_within(lane, lane_state[lane].last_offer - 4, offer_cycle[lane] - 2);
      for (int option = int'(must_restart); option <= int'(may_restart) && !matched; option++) begin
        bit r;
        int skips;
        r = option[0];
        skips = lane_state[lane].port_reset_since ? 1 : 0;
        for (int s = 0; s <= skips && !matched; s++) begin
          logic [31:0] seq;
          logic [30:0] state;
          seq   = r ? 32'd0 : lane_state[lane].last_seq + 32'(1 + s);
          state = lane_state[lane].prbs_state;
          if (frame_matches(
                  lane, c, r, !r && lane_state[lane].port_reset_since, seq, state, why
              )) begin
            matched = 1;
            result  = '{gen: g, restart: r, seq: seq, prbs_state: state};
          end else begin
            reasons = {reasons, $sformatf(" [gen %0d restart %0d seq %0d: %s]", g, r, seq, why)};
          end
        end
      end
    end
    check(matched, $sformatf(
          "lane %0d frame %0d offered at %0d matches no settings:%s",
          lane,
          frames_seen[lane],
          offer_cycle[lane],
          reasons
          ));
    if (matched) begin
      lane_state[lane].started = 1;
      lane_state[lane].last_gen = result.gen;
      lane_state[lane].last_stream = committed[result.gen][lane].stream;
      lane_state[lane].last_prbs = committed[result.gen][lane].prbs;
      lane_state[lane].last_seq = result.seq;
      lane_state[lane].prbs_state = result.prbs_state;
      lane_state[lane].port_reset_since = 0;
      frame_bytes_seen[lane][committed[result.gen][lane].length] = 1;
    end
    lane_state[lane].last_offer = offer_cycle[lane];
    starts[lane].push_back(offer_cycle[lane]);
    frames_seen[lane]++;
  endfunction

  function automatic void model_reset_lanes();
    foreach (lane_state[i]) begin
      lane_state[i] = '{default: 0};
      lane_state[i].prbs_state = '1;
      collected[i].delete();
      in_frame[i]   = 0;
      offer_seen[i] = 0;
      disabled_from[i].delete();
      disabled_to[i].delete();
      starts[i].delete();
      frames_seen[i]      = 0;
      frames_abandoned[i] = 0;
      port_resets[i]      = 0;
    end
  endfunction

  // --------------------------------------------------------------------------
  // Monitor
  // --------------------------------------------------------------------------
  logic [NP-1:0] port_in_reset_q = '0;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int i = 0; i < NP; i++) begin
        int g;
        g = gen_at(cycle);
        if (!committed[g][i].enable) begin
          if (disabled_to[i].size() > 0 && disabled_to[i][$] == cycle - 1)
            disabled_to[i][$] = cycle;
          else begin
            disabled_from[i].push_back(cycle);
            disabled_to[i].push_back(cycle);
          end
        end

        if (port_in_reset[i]) begin
          check(!ptx_valid[i], $sformatf("lane %0d offers a word while its port is in reset", i));
          if (!port_in_reset_q[i]) begin
            port_resets[i]++;
            lane_state[i].port_reset_since = 1;
            if (in_frame[i] || offer_seen[i]) frames_abandoned[i]++;
          end
          collected[i].delete();
          in_frame[i]   = 0;
          offer_seen[i] = 0;
          continue;
        end

        // Once a frame has begun, a word is offered in every cycle
        if (in_frame[i]) begin
          check(ptx_valid[i], $sformatf("lane %0d leaves a gap inside a frame", i));
        end

        if (ptx_valid[i] && ptx_word[i].sof && !in_frame[i] && !offer_seen[i]) begin
          offer_seen[i]  = 1;
          offer_cycle[i] = cycle;
        end

        if (ptx_valid[i] && ptx_ready[i]) begin
          words_total++;
          if (ptx_word[i].sof) begin
            check(!in_frame[i], $sformatf("lane %0d start word inside a frame", i));
            collected[i].delete();
            in_frame[i] = 1;
          end
          check(in_frame[i], $sformatf("lane %0d word outside a frame", i));
          collected[i].push_back(ptx_word[i]);
          if (ptx_word[i].eof) begin
            check_frame(i);
            collected[i].delete();
            in_frame[i]   = 0;
            offer_seen[i] = 0;
          end
        end
      end
    end
    port_in_reset_q <= port_in_reset;
  end

  // Offers are held until taken
  logic          held_valid[NP];
  gsb_ptx_word_t held_word [NP];

  always @(posedge clk) begin
    for (int i = 0; i < NP; i++) begin
      if (rst_n && held_valid[i] && !port_in_reset[i]) begin
        check(ptx_valid[i] && ptx_word[i] == held_word[i], $sformatf(
              "lane %0d withdrew or changed a word that was not taken", i));
      end
      held_valid[i] <= rst_n && ptx_valid[i] && !ptx_ready[i];
      held_word[i]  <= ptx_word[i];
    end
  end

  // The slot of every generation that a frame in flight uses stays busy
  always @(posedge clk) begin
    if (rst_n) begin
      for (int i = 0; i < NP; i++) begin
        if (in_frame[i] && !port_in_reset[i]) begin
          int g;
          bit found;
          found = 0;
          for (g = gen_at(offer_cycle[i] - 4); g <= gen_at(offer_cycle[i] - 1); g++) begin
            if (busy_slot[gen_slot(GEN_W'(g))]) found = 1;
          end
          check(found, $sformatf("lane %0d in a frame, but no slot of its generation is busy", i));
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Common steps
  // --------------------------------------------------------------------------
  task automatic wait_frames(int lane, int count, int limit = 200000);
    int target;
    int waited = 0;
    target = frames_seen[lane] + count;
    while (frames_seen[lane] < target && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    check(frames_seen[lane] >= target, $sformatf(
          "lane %0d sent %0d frames, expected %0d", lane, frames_seen[lane], target));
  endtask

  task automatic disable_all_and_drain();
    for (int i = 0; i < NP; i++) begin
      lane_cfg_t c;
      c = shadow[i];
      c.enable = 0;
      reg_write(shadow_addr(i, F_CONTROL), 32'(c.prbs << 4) | 32'(c.stream << 8));
      shadow[i] = c;
    end
    do_commit();
    repeat (3) @(posedge clk);
    for (int n = 0; n < 30000 && busy_slot != '0; n++) @(posedge clk);
    repeat (20) @(posedge clk);
    check(busy_slot == '0, "busy_slot set with every lane disabled");
  endtask

  task automatic check_counters();
    logic [31:0] low;
    logic [31:0] high;
    logic [31:0] value;
    for (int i = 0; i < NP; i++) begin
      reg_read(counter_addr(i, 0), low);
      reg_read(counter_addr(i, 1), high);
      check({high, low} == 64'(frames_seen[i]), $sformatf(
            "lane %0d FRAMES %0d, model %0d", i, {high, low}, frames_seen[i]));
      reg_read(counter_addr(i, 2), value);
      check(value >= 32'(frames_abandoned[i]) && value <= 32'(port_resets[i]), $sformatf(
            "lane %0d ABANDONED %0d, model seen %0d of %0d resets",
            i,
            value,
            frames_abandoned[i],
            port_resets[i]
            ));
      if (lane_state[i].started && port_resets[i] == 0) begin
        reg_read(counter_addr(i, 3), value);
        check(value == lane_state[i].last_seq + 1, $sformatf(
              "lane %0d SEQUENCE %0d, model %0d", i, value, lane_state[i].last_seq + 1));
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Scenarios
  // --------------------------------------------------------------------------
  // Every order on every lane, and lengths of every residue mod 8 and mod 64
  task automatic run_lengths();
    int lengths[$];
    for (int l = 64; l <= 136; l++) lengths.push_back(l);
    lengths.push_back(1518);
    lengths.push_back(1519);
    lengths.push_back(9215);
    lengths.push_back(9216);
    ready_mode = READY_RANDOM;
    for (int p = 0; p < lengths.size(); p += NP) begin
      for (int i = 0; i < NP; i++) begin
        lane_cfg_t c;
        c          = random_cfg(i, 1);
        c.prbs     = (p / NP + i) % 4;
        c.length   = lengths[(p+i)%lengths.size()];
        c.interval = 0;
        write_lane(i, c);
      end
      do_commit();
      for (int i = 0; i < NP; i++) wait_frames(i, 3);
    end
    disable_all_and_drain();
    foreach (lengths[k]) begin
      bit seen = 0;
      for (int i = 0; i < NP; i++) if (frame_bytes_seen[i].exists(lengths[k])) seen = 1;
      check(seen, $sformatf("no frame of %0d bytes was checked", lengths[k]));
    end
    check_counters();
  endtask

  // Random settings committed at random times under random backpressure
  task automatic run_random();
    ready_mode = READY_RANDOM;
    for (int round = 0; round < 60; round++) begin
      int lanes;
      ready_percent = $urandom_range(20, 100);
      lanes = $urandom_range(1, NP);
      for (int k = 0; k < lanes; k++) begin
        int i;
        i = $urandom_range(0, NP - 1);
        write_lane(i, random_cfg(i, $urandom_range(0, 5) != 0));
      end
      do_commit();
      repeat ($urandom_range(10, 3000)) @(posedge clk);
    end
    disable_all_and_drain();
    check_counters();
  endtask

  // Frame starts exactly INTERVAL cycles apart without backpressure, and
  // back-to-back frames at port rate without a gap inside a frame
  task automatic run_rate();
    int intervals[NP] = '{0, 1, 20, 37, 64, 100, 333, 1000};
    ready_mode = READY_ALWAYS;
    for (int i = 0; i < NP; i++) begin
      lane_cfg_t c;
      c = random_cfg(i, 1);
      c.length = 64 + 8 * i;
      c.interval = intervals[i];
      write_lane(i, c);
    end
    do_commit();
    for (int i = 0; i < NP; i++) wait_frames(i, 12);
    for (int i = 0; i < NP; i++) begin
      int words;
      int spacing;
      words   = (64 + 8 * i - 4 + 7) / 8;
      // Start, first offer and one word per cycle: the lane is free again
      // words + 2 cycles after a start.
      spacing = intervals[i] > words + 2 ? intervals[i] : words + 2;
      for (int k = 2; k < starts[i].size(); k++) begin
        check(starts[i][k] - starts[i][k-1] == spacing, $sformatf(
              "lane %0d starts %0d cycles apart, expected %0d",
              i,
              starts[i][k] - starts[i][k-1],
              spacing
              ));
      end
    end
    ready_mode = READY_PORT_RATE;
    for (int i = 0; i < NP; i++) begin
      lane_cfg_t c;
      c = shadow[i];
      c.interval = 0;
      c.length = (i % 2) ? 64 : $urandom_range(65, 300);
      write_lane(i, c);
    end
    do_commit();
    for (int i = 0; i < NP; i++) wait_frames(i, 30);
    disable_all_and_drain();
    check_counters();
  endtask

  // INTERVAL at its largest value: one frame, then no start for the rest of
  // the run. A lane disabled for a generation forgets the interval, so its
  // first frame after it is enabled again starts at once.
  task automatic run_interval_max();
    int quiet = 70000;
    lane_cfg_t c;
    int enabled_at;
    ready_mode = READY_PORT_RATE;
    c = random_cfg(0, 1);
    c.length = 64;
    c.interval = 32'hFFFF_FFFF;
    write_lane(0, c);
    do_commit();
    enabled_at = gen_change_cycle[gen_count];
    wait_frames(0, 1);
    check(starts[0][0] - enabled_at <= 4, $sformatf(
          "first frame offered %0d cycles after the lane was enabled", starts[0][0] - enabled_at));
    repeat (quiet) @(posedge clk);
    check(frames_seen[0] == 1 && !offer_seen[0], $sformatf(
          "%0d frames in %0d cycles at the largest interval", frames_seen[0], quiet));

    c.enable = 0;
    write_lane(0, c);
    do_commit();
    c.enable = 1;
    write_lane(0, c);
    do_commit();
    enabled_at = gen_change_cycle[gen_count];
    wait_frames(0, 1, 100);
    check(frames_seen[0] == 2 && starts[0][$] - enabled_at <= 4, $sformatf(
          "frame after enabling again offered %0d cycles after the lane was enabled",
          starts[0][$] - enabled_at
          ));
    repeat (quiet) @(posedge clk);
    check(frames_seen[0] == 2 && !offer_seen[0], $sformatf(
          "%0d frames after enabling again at the largest interval", frames_seen[0]));
    disable_all_and_drain();
    check_counters();
  endtask

  // Port resets in mid-frame and between frames
  task automatic run_port_reset();
    ready_mode = READY_RANDOM;
    ready_percent = 80;
    for (int i = 0; i < NP; i++) begin
      lane_cfg_t c;
      c = random_cfg(i, 1);
      c.length = (i < 2) ? 9216 : $urandom_range(64, 600);
      c.interval = $urandom_range(0, 50);
      write_lane(i, c);
    end
    do_commit();
    for (int round = 0; round < 24; round++) begin
      int i;
      int hold;
      i = round % NP;
      wait_frames(i, 1);
      // A long frame is certainly in flight a few hundred cycles after a start
      repeat ($urandom_range(1, (i < 2) ? 600 : 60)) @(posedge clk);
      @(negedge clk);
      port_in_reset[i] = 1'b1;
      hold = $urandom_range(1, 40);
      repeat (hold) @(negedge clk);
      port_in_reset[i] = 1'b0;
    end
    for (int i = 0; i < NP; i++) wait_frames(i, 2);
    check(frames_abandoned[0] > 0 || frames_abandoned[1] > 0,
          "no port reset met a frame in flight");

    // Port reset while only the last word of a frame waits for the FIFO
    for (int round = 0; round < 3; round++) begin
      int abandoned_before;
      abandoned_before = frames_abandoned[7];
      @(negedge clk);
      while (!(ptx_valid[7] && ptx_word[7].eof)) @(negedge clk);
      #0.2;
      ready_block[7] = 1;
      ptx_ready[7]   = 1'b0;
      repeat (5) @(negedge clk);
      check(ptx_valid[7] && ptx_word[7].eof, "the last word of lane 7 is no longer offered");
      port_in_reset[7] = 1'b1;
      repeat (3) @(negedge clk);
      port_in_reset[7] = 1'b0;
      ready_block[7]   = 0;
      check(frames_abandoned[7] == abandoned_before + 1, "the held last word was not seen cut");
      wait_frames(7, 2);
    end
    disable_all_and_drain();
    check_counters();
  endtask

  // Core reset in mid-frame: registers return to reset values and the lanes
  // restart their streams
  task automatic run_core_reset();
    logic [31:0] value;
    ready_mode = READY_RANDOM;
    for (int i = 0; i < NP; i++) begin
      lane_cfg_t c;
      c = random_cfg(i, 1);
      c.length = 2000;
      c.interval = 0;
      write_lane(i, c);
    end
    do_commit();
    wait_frames(0, 2);
    repeat (100) @(posedge clk);
    check(ptx_valid[0] || in_frame[0], "no frame in flight at the core reset");
    @(negedge clk);
    rst_n = 1'b0;
    generation = '0;
    commit = '0;
    #0.1;
    for (int i = 0; i < NP; i++) check(!ptx_valid[i], "a word is offered during core reset");
    repeat (5) @(negedge clk);
    model_reset_settings();
    model_reset_lanes();
    rst_n = 1'b1;
    // An access in the first cycle after the reset
    begin
      bit error;
      reg_access(1'b0, R_ETHERTYPE, '0, value, error, 1'b1);
      check(!error && value == 32'h0000_88B5, $sformatf("first read after reset %h", value));
    end
    for (int i = 0; i < NP; i++) begin
      expect_reg(counter_addr(i, 0), 0);
      expect_reg(counter_addr(i, 3), 0);
      expect_reg(shadow_addr(i, F_CONTROL), 0);
      expect_reg(shadow_addr(i, F_LENGTH), 64);
    end
    repeat (50) @(posedge clk);
    for (int i = 0; i < NP; i++) check(frames_seen[i] == 0, "a frame after core reset");
    for (int i = 0; i < NP; i++) write_lane(i, random_cfg(i, 1));
    do_commit();
    for (int i = 0; i < NP; i++) wait_frames(i, 4);
    disable_all_and_drain();
    check_counters();
  endtask

  // Register map: reset values, access errors, clamping, slot read-back and
  // the 64-bit frame counter
  task automatic run_regs();
    logic [31:0] value;
    lane_cfg_t c;
    expect_reg(R_CONTROL, 0);
    expect_reg(R_STATUS, 0);
    expect_reg(R_ETHERTYPE, 32'h0000_88B5);
    reg_write(R_STATUS, 1, 1);
    reg_read(BASE + 20'h000C, value, 1);
    reg_read(BASE + 20'h0180, value, 1);
    reg_read(shadow_addr(0, 7), value, 1);
    reg_read(active_addr(0, 0, 7), value, 1);
    reg_read(BASE + 20'h8100, value, 1);
    reg_read(BASE + 20'h1400, value, 1);
    reg_write(counter_addr(3, 0), 5, 1);
    reg_write(active_addr(1, 2, F_LENGTH), 100, 1);
    for (int n = 0; n < NUM_SLOTS; n++) begin
      for (int i = 0; i < NP; i++) begin
        expect_reg(active_addr(n, i, F_LENGTH), 64);
        expect_reg(active_addr(n, i, F_CONTROL), 0);
      end
    end

    // Clamping and read-back of every field
    reg_write(shadow_addr(5, F_LENGTH), 10);
    expect_reg(shadow_addr(5, F_LENGTH), 64);
    reg_write(shadow_addr(5, F_LENGTH), 32'h0001_0000);
    expect_reg(shadow_addr(5, F_LENGTH), 9216);
    reg_write(shadow_addr(5, F_LENGTH), 9217);
    expect_reg(shadow_addr(5, F_LENGTH), 9216);
    reg_write(shadow_addr(5, F_LENGTH), 777);
    expect_reg(shadow_addr(5, F_LENGTH), 777);
    reg_write(shadow_addr(5, F_CONTROL), 32'hFFFF_FFFF);
    expect_reg(shadow_addr(5, F_CONTROL), 32'h0000_0731);
    reg_write(shadow_addr(5, F_DST_HI), 32'hFFFF_ABCD);
    expect_reg(shadow_addr(5, F_DST_HI), 32'h0000_ABCD);
    reg_write(shadow_addr(5, F_CONTROL), 0);
    reg_write(R_ETHERTYPE, 32'h1234_88B6);
    expect_reg(R_ETHERTYPE, 32'h0000_88B6);
    reg_write(R_ETHERTYPE, 32'h0000_88B5);
    for (int i = 0; i < NP; i++) begin
      c = random_cfg(i, 0);
      write_lane(i, c);
    end
    do_commit();
    for (int i = 0; i < NP; i++) begin
      c = committed[gen_count][i];
      expect_reg(active_addr(gen_count % 4, i, F_CONTROL), 32'(c.prbs << 4) | 32'(c.stream << 8));
      expect_reg(active_addr(gen_count % 4, i, F_INTERVAL), c.interval);
      expect_reg(active_addr(gen_count % 4, i, F_LENGTH), 32'(c.length));
      expect_reg(active_addr(gen_count % 4, i, F_DST_LO), c.dst[31:0]);
      expect_reg(active_addr(gen_count % 4, i, F_DST_HI), 32'(c.dst[47:32]));
      expect_reg(active_addr(gen_count % 4, i, F_SRC_LO), c.src[31:0]);
      expect_reg(active_addr(gen_count % 4, i, F_SRC_HI), 32'(c.src[47:32]));
      expect_reg(active_addr(0, i, F_LENGTH), 64);
    end

    // A new EtherType reaches the header while the lanes are disabled
    reg_write(R_ETHERTYPE, 32'h0000_9001);
    ethertype = 16'h9001;

    // Frame counter across the low-word wrap, from a preset low word
    u_dut.u_regs.frames_lo_q[3] = 32'hFFFF_FFFA;
    frames_seen[3] = -6;
    c = random_cfg(3, 1);
    c.length = 64;
    c.interval = 0;
    write_lane(3, c);
    do_commit();
    wait_frames(3, 16);
    disable_all_and_drain();
    reg_read(counter_addr(3, 0), value);
    check(value == 32'(frames_seen[3]), $sformatf("FRAMES_LO %0d, model %0d", value, frames_seen[3]
          ));
    u_dut.u_regs.frames_hi_q[3] = 32'h5555_5555;
    expect_reg(counter_addr(3, 1), 1);
    reg_read(counter_addr(3, 0), value);
    expect_reg(counter_addr(3, 1), 32'h5555_5555);
    reg_write(R_CONTROL, 1);
    for (int i = 0; i < NP; i++) begin
      expect_reg(counter_addr(i, 0), 0);
      expect_reg(counter_addr(i, 2), 0);
    end
    reg_read(counter_addr(3, 0), value);
    expect_reg(counter_addr(3, 1), 0);
  endtask

  // CONTROL.CLEAR at every phase of the frame ends of lane 0. A frame whose
  // last word is written in the cycle after the write is taken, or earlier,
  // is cleared, so FRAMES counts only the later ones once the lane is drained.
  int clear_cycle;
  bit clear_seen = 0;
  int end_cycles[$];

  always @(posedge clk) begin
    if (reg_req.valid && reg_req.write && reg_req.addr == R_CONTROL) begin
      if (!clear_seen) clear_cycle = cycle;
      clear_seen = 1;
    end
    if (ptx_valid[0] && ptx_ready[0] && ptx_word[0].eof) end_cycles.push_back(cycle);
  end

  task automatic run_clear_edge();
    lane_cfg_t c;
    logic [31:0] value;
    int counted;
    bit cleared_edge = 0;
    bit counted_edge = 0;
    ready_mode = READY_ALWAYS;
    c = random_cfg(0, 1);
    c.length = 64;
    c.interval = 0;
    for (int offset = 0; offset < 24; offset++) begin
      c.enable = 1;
      write_lane(0, c);
      do_commit();
      wait_frames(0, 2);
      repeat (offset) @(negedge clk);
      clear_seen = 0;
      end_cycles.delete();
      reg_write(R_CONTROL, 1);
      disable_all_and_drain();
      counted = 0;
      foreach (end_cycles[k]) begin
        if (end_cycles[k] >= clear_cycle + 2) counted++;
        if (end_cycles[k] == clear_cycle + 1) cleared_edge = 1;
        if (end_cycles[k] == clear_cycle + 2) counted_edge = 1;
      end
      reg_read(counter_addr(0, 0), value);
      check(value == 32'(counted), $sformatf(
            "offset %0d: FRAMES %0d after CLEAR, expected %0d", offset, value, counted));
      c = shadow[0];
    end
    check(cleared_edge && counted_edge, $sformatf(
          "frame ends not placed on both sides of the CLEAR edge (%0d, %0d)",
          cleared_edge,
          counted_edge
          ));
  endtask

  // --------------------------------------------------------------------------
  // Main
  // --------------------------------------------------------------------------
  int unsigned seed = 1;

  initial begin
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "lengths";
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    foreach (drain_credit[i]) drain_credit[i] = 0;
    foreach (held_valid[i]) held_valid[i] = 1'b0;
    foreach (ready_block[i]) ready_block[i] = 0;
    model_reset_settings();
    model_reset_lanes();
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    case (scenario)
      "lengths":      run_lengths();
      "random":       run_random();
      "rate":         run_rate();
      "interval_max": run_interval_max();
      "port_reset":   run_port_reset();
      "core_reset":   run_core_reset();
      "regs":         run_regs();
      "clear_edge":   run_clear_edge();
      default:        check(0, {"unknown scenario ", scenario});
    endcase
    begin
      automatic int total = 0;
      foreach (frames_seen[i]) total += frames_seen[i];
      $display("%s: %0d frames and %0d words checked", scenario, total, words_total);
    end
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "TEST FAILED: %0d errors", errors);
    end
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "TEST FAILED: watchdog");
  end

endmodule
