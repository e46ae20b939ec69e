// ============================================================================
// tb_port_sys.sv : ports with the real time base and replicas
// ============================================================================

module tb_port_sys;
  import gsb_pkg::*;

  function automatic gsb_cfg_t sys_cfg();
    gsb_cfg_t cfg;
    cfg           = GSB_CFG_FULL;
    cfg.num_ports = 2;
    return cfg;
  endfunction

  localparam gsb_cfg_t CFG = sys_cfg();
  localparam int unsigned NP = CFG.num_ports;

  // Time compares in 2^-16 ns
  localparam longint ONE_NS = 65536;
  localparam longint TOL_UNLOCKED = 8 * ONE_NS;
  localparam longint TOL_LOCKED = ONE_NS;
  localparam logic [INCR_FRAC_W+1:0] CORE_INCR = 42'h215_5555_5555;
  localparam longint CORE_CYCLE_U = longint'(CORE_INCR) >> (INCR_FRAC_W - TIME_FRAC_W);

  // A frame that starts this many port cycles after its TC_SYNC was written
  // must be received. The crossing and the replica coarse set fit in it.
  localparam int unsigned ACCEPT_BOUND = 64;
  localparam longint unsigned WATCHDOG_NS = 400_000;
  localparam int unsigned ID_BYTE = 16;
  localparam logic [31:0] CRC_POLY = 32'hEDB8_8320;

  int errors = 0;
  int seed = 1;
  int start_delay = 2;

  function automatic void fail(string msg);
    errors++;
    $display("ERROR t=%0t: %s", $time, msg);
    if (errors > 20) $fatal(1, "TEST FAILED: too many errors");
  endfunction

  // --------------------------------------------------------------------------
  // Clocks: exact average periods from accumulated real time
  // --------------------------------------------------------------------------
  logic clk_core = 1'b0;
  logic clk_port[NP];
  real port_ppm[NP] = '{100.0, -100.0};

  initial begin
    real edge_time;
    edge_time = 0.0;
    forever begin
      edge_time += 1.0e3 / 480.0 / 2.0;
      #(edge_time - $realtime) clk_core = !clk_core;
    end
  end

  for (genvar p = 0; p < NP; p++) begin : g_clk
    initial begin
      real edge_time;
      real half;
      clk_port[p] = 1'b0;
      half        = 2.56 / 2.0 / (1.0 + port_ppm[p] * 1.0e-6);
      edge_time   = 0.37 * (p + 1);
      forever begin
        edge_time += half;
        #(edge_time - $realtime) clk_port[p] = !clk_port[p];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Design: time base and ports
  // --------------------------------------------------------------------------
  logic                               rst_core_n;
  logic                               rst_port_n      [NP];
  gsb_reg_req_t                       reg_req_idle;
  gsb_reg_rsp_t                       time_rsp;
  gsb_reg_rsp_t                       port_rsp        [NP];
  gsb_commit_t                        commit;
  logic            [       GEN_W-1:0] generation;
  logic                               barrier_pending;
  logic            [          NP-1:0] port_in_reset;
  logic            [          NP-1:0] port_unsynced;
  logic                               tc_valid        [NP];
  gsb_tc_msg_t                        tc_msg          [NP];
  logic                               tc_ready        [NP];
  gsb_ts_t                            now;
  logic                               pps_out;
  gsb_irq_src_t                       irq_src;

  logic            [XGMII_DATA_W-1:0] xgmii_rxd       [NP];
  logic            [XGMII_CTRL_W-1:0] xgmii_rxc       [NP];
  logic            [XGMII_DATA_W-1:0] xgmii_txd       [NP];
  logic            [XGMII_CTRL_W-1:0] xgmii_txc       [NP];
  logic                               win_valid       [NP];
  gsb_window_t                        win             [NP];
  logic                               win_ready       [NP];
  logic                               vrd_valid       [NP];
  gsb_verdict_t                       vrd             [NP];
  logic                               vrd_ready       [NP];
  logic                               pword_valid     [NP];
  gsb_probe_word_t                    pword           [NP];
  logic                               locked          [NP];
  logic                               lock_change     [NP];
  logic            [   NUM_SLOTS-1:0] busy_slot       [NP];

  assign reg_req_idle = '0;

  gsb_time_base #(
      .CFG(CFG)
  ) u_time (
      .clk            (clk_core),
      .rst_n          (rst_core_n),
      .reg_req        (reg_req_idle),
      .reg_rsp        (time_rsp),
      .commit         (commit),
      .generation     (generation),
      .barrier_pending(barrier_pending),
      .port_in_reset  (port_in_reset),
      .tc_valid       (tc_valid),
      .tc_msg         (tc_msg),
      .tc_ready       (tc_ready),
      .port_unsynced  (port_unsynced),
      .now            (now),
      .pps_in         (1'b0),
      .pps_out        (pps_out),
      .irq_src        (irq_src)
  );

  for (genvar p = 0; p < NP; p++) begin : g_port
    gsb_port #(
        .CFG       (CFG),
        .PORT_INDEX(p)
    ) u_port (
        .clk_core     (clk_core),
        .rst_core_n   (rst_core_n),
        .clk_port     (clk_port[p]),
        .rst_port_n   (rst_port_n[p]),
        .xgmii_rxd    (xgmii_rxd[p]),
        .xgmii_rxc    (xgmii_rxc[p]),
        .xgmii_txd    (xgmii_txd[p]),
        .xgmii_txc    (xgmii_txc[p]),
        .reg_req      (reg_req_idle),
        .reg_rsp      (port_rsp[p]),
        .tc_valid     (tc_valid[p]),
        .tc_msg       (tc_msg[p]),
        .tc_ready     (tc_ready[p]),
        .win_valid    (win_valid[p]),
        .win          (win[p]),
        .win_ready    (win_ready[p]),
        .vrd_valid    (vrd_valid[p]),
        .vrd          (vrd[p]),
        .vrd_ready    (vrd_ready[p]),
        .pword_valid  (pword_valid[p]),
        .pword        (pword[p]),
        .ptx_valid    (1'b0),
        .ptx_word     ('0),
        .ptx_ready    (),
        .port_in_reset(port_in_reset[p]),
        .locked       (locked[p]),
        .lock_change  (lock_change[p]),
        .busy_slot    (busy_slot[p])
    );

    // Classifier window rule, every offer taken in its second cycle
    port_cls_model u_cls (
        .clk_core     (clk_core),
        .rst_core_n   (rst_core_n),
        .rst_port_n   (rst_port_n[p]),
        .port_in_reset(port_in_reset[p]),
        .win_valid    (win_valid[p]),
        .win          (win[p]),
        .win_ready    (win_ready[p]),
        .vrd_valid    (vrd_valid[p]),
        .vrd          (vrd[p]),
        .vrd_ready    (vrd_ready[p]),
        .win_ready_pct(100),
        .vrd_ready_pct(100)
    );

    initial begin
      int run_seed;
      run_seed = 1;
      void'($value$plusargs("seed=%d", run_seed));
      u_cls.seed_items(run_seed + 2 * p);
    end
  end

  // --------------------------------------------------------------------------
  // Core time reference: U of the last core edge
  // --------------------------------------------------------------------------
  longint unsigned ref_u = 0;
  realtime         ref_t = 0;

  always @(negedge clk_core) begin
    ref_u = longint'(now.u[63:0]);
    ref_t = $realtime - 1.0e3 / 480.0 / 2.0;
  end

  function automatic longint unsigned core_u_at(realtime t);
    return ref_u + longint'((t - ref_t) * real'(ONE_NS));
  endfunction

  // --------------------------------------------------------------------------
  // Commit and barrier model
  // --------------------------------------------------------------------------
  typedef struct {
    longint unsigned  tc;
    logic [GEN_W-1:0] gen;
  } commit_rec_t;

  commit_rec_t             commits        [ $];
  logic        [   NP-1:0] arrived;
  logic        [GEN_W-1:0] marker_gen_seen[NP];

  initial begin
    commit          = '0;
    generation      = '0;
    barrier_pending = 1'b0;
  end

  // A commit is issued only while no barrier is pending
  task automatic do_commit();
    while (barrier_pending || !rst_core_n) @(posedge clk_core);
    @(negedge clk_core);
    issue_commit();
  endtask

  // Called mid-cycle: commit.valid is high at the next rising edge
  task automatic issue_commit();
    commit_rec_t rec;
    commit.valid = 1'b1;
    commit.gen = generation + 1'b1;
    rec.tc = ref_u + (longint'(CORE_INCR) >> 19);
    rec.gen = commit.gen;
    commits.push_back(rec);
    @(posedge clk_core);
    // A port in reset or without its SYNC in the commit cycle sends no
    // marker for it
    arrived = port_in_reset | port_unsynced;
    #0.1;
    commit.valid    = 1'b0;
    generation      = commit.gen;
    barrier_pending = 1'b1;
  endtask

  // The classifier barrier ends once every port sent its marker, was in
  // reset or had no SYNC
  always @(posedge clk_core) begin
    if (barrier_pending) begin
      for (int p = 0; p < NP; p++) begin
        if (port_in_reset[p] || port_unsynced[p] ||
            (win_valid[p] && win_ready[p] && win[p].marker && win[p].gen == generation)) begin
          arrived[p] = 1'b1;
        end
      end
      if (&arrived) barrier_pending <= 1'b0;
    end
  end

  function automatic logic [GEN_W-1:0] expected_gen(longint unsigned sof_u);
    logic [GEN_W-1:0] gen;
    gen = '0;
    foreach (commits[i]) if (sof_u >= commits[i].tc) gen = commits[i].gen;
    return gen;
  endfunction

  // --------------------------------------------------------------------------
  // XGMII stimulus and sent-frame log
  // --------------------------------------------------------------------------
  typedef struct {
    logic       c;
    logic [7:0] d;
    int         id;
  } lane_t;

  typedef struct {
    int              id;
    realtime         t;
    int              lane;
    int              sync_seq;
    longint unsigned u;
    bit              must_arrive;
    bit              seen;
  } sent_t;

  lane_t               lanes     [NP] [$];
  sent_t               sent      [NP] [$];
  int                  next_id   [NP];
  bit                  traffic_on[NP];
  bit                  hold_idle [NP];
  realtime             sync_time [NP];
  int                  sync_seq  [NP];
  realtime             reset_time[NP];
  bit                  synced_tb [NP];
  logic    [GEN_W-1:0] sync_gen  [NP];
  int                  received  [NP];
  int                  ignored   [NP];

  function automatic logic [31:0] crc_byte(logic [31:0] crc, logic [7:0] b);
    for (int i = 0; i < 8; i++) begin
      logic fb;
      fb  = crc[0] ^ b[i];
      crc = crc >> 1;
      if (fb) crc = crc ^ CRC_POLY;
    end
    return crc;
  endfunction

  function automatic void put(int p, logic c, logic [7:0] d, int id = -1);
    lanes[p].push_back('{c, d, id});
  endfunction

  // One 64-byte frame carrying its id, then a gap of 12 bytes or more
  function automatic void put_frame(int p, int lane, int gap);
    byte unsigned bytes[$];
    logic [31:0] crc;
    int id;
    while ((lanes[p].size() % LANES) != lane) put(p, 1'b1, XGMII_IDLE, -1);
    id = next_id[p]++;
    for (int i = 0; i < MIN_FRAME - 4; i++) begin
      if (i == 12) bytes.push_back(8'h08);
      else if (i == 13) bytes.push_back(8'h00);
      else if (i >= ID_BYTE && i < ID_BYTE + 4) bytes.push_back(8'(id >> (8 * (i - ID_BYTE))));
      else bytes.push_back(8'($urandom));
    end
    crc = '1;
    foreach (bytes[i]) crc = crc_byte(crc, bytes[i]);
    crc = ~crc;
    for (int i = 0; i < 4; i++) bytes.push_back(crc[8*i+:8]);
    put(p, 1'b1, XGMII_START, id);
    for (int i = 0; i < 6; i++) put(p, 1'b0, PREAMBLE);
    put(p, 1'b0, SFD);
    foreach (bytes[i]) put(p, 1'b0, bytes[i]);
    put(p, 1'b1, XGMII_TERM);
    for (int i = 0; i < gap - 1; i++) put(p, 1'b1, XGMII_IDLE, -1);
  endfunction

  for (genvar p = 0; p < NP; p++) begin : g_drive
    int pending_lane = -1;
    int pending_id = 0;
    longint unsigned pending_u = 0;

    initial begin
      xgmii_rxd[p] = {LANES{XGMII_IDLE}};
      xgmii_rxc[p] = '1;
      next_id[p]   = 0;
    end

    always @(posedge clk_port[p]) begin
      lane_t l;
      logic [XGMII_DATA_W-1:0] d;
      logic [XGMII_CTRL_W-1:0] c;

      // The word driven at the previous edge is sampled at this one
      if (pending_lane >= 0) begin
        sent_t s;
        s.id = pending_id;
        s.t = $realtime;
        s.lane = pending_lane;
        s.u = pending_u + longint'(LANE_OFFSET[pending_lane]);
        s.sync_seq = synced_tb[p] ? sync_seq[p] : -1;
        s.must_arrive = synced_tb[p] && rst_port_n[p] && rst_core_n &&
                        ($realtime - sync_time[p]) > ACCEPT_BOUND * 2.56;
        s.seen = 1'b0;
        sent[p].push_back(s);
        pending_lane = -1;
      end

      if (traffic_on[p] && !hold_idle[p] && lanes[p].size() < 2 * LANES) begin
        put_frame(p, ($urandom_range(1) == 1) ? 4 : int'($urandom_range(LANES - 1)),
                  12 + int'($urandom_range(3)) * 8);
      end

      for (int k = 0; k < LANES; k++) begin
        if (!hold_idle[p] && lanes[p].size() > 0) begin
          l = lanes[p].pop_front();
        end else begin
          l = '{1'b1, XGMII_IDLE, -1};
        end
        d[8*k+:8] = l.d;
        c[k]      = l.c;
        if (l.c && l.d == XGMII_START) begin
          pending_lane = k;
          pending_id   = l.id;
          pending_u    = core_u_at($realtime);
        end
      end
      xgmii_rxd[p] <= d;
      xgmii_rxc[p] <= c;
    end
  end

  // --------------------------------------------------------------------------
  // SYNC writes seen at each port boundary
  // --------------------------------------------------------------------------
  for (genvar p = 0; p < NP; p++) begin : g_sync
    always @(posedge clk_core) begin
      // T_c may be one core cycle later than the model's, and the frames are
      // then judged against the announced T_c.
      if (rst_core_n && tc_valid[p] && tc_ready[p] && tc_msg[p].kind == TC_COMMIT) begin
        if (commits.size() == 0 || tc_msg[p].gen != commits[$].gen ||
            longint'(tc_msg[p].u[63:0]) < commits[$].tc ||
            longint'(tc_msg[p].u[63:0]) > commits[$].tc + CORE_CYCLE_U + 2) begin
          fail($sformatf(
               "port %0d TC_COMMIT gen %0d T_c %0d, model gen %0d T_c %0d",
               p,
               tc_msg[p].gen,
               tc_msg[p].u[63:0],
               commits[$].gen,
               commits[$].tc
               ));
        end else begin
          commits[$].tc = longint'(tc_msg[p].u[63:0]);
        end
      end
      if (rst_core_n && tc_valid[p] && tc_ready[p] && tc_msg[p].kind == TC_SYNC) begin
        if (tc_msg[p].gen != generation) begin
          fail($sformatf("port %0d SYNC gen %0d, core generation %0d", p, tc_msg[p].gen, generation
               ));
        end
        if (tc_msg[p].barrier_pending) fail($sformatf("port %0d SYNC with barrier pending", p));
        if (barrier_pending) fail($sformatf("port %0d SYNC sent while a barrier is pending", p));
        sync_time[p] = $realtime;
        $display("t=%0t port %0d SYNC gen %0d", $time, p, tc_msg[p].gen);
        synced_tb[p] = 1'b1;
        sync_seq[p]++;
        sync_gen[p]        = tc_msg[p].gen;
        marker_gen_seen[p] = tc_msg[p].gen;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Window and verdict checks
  // --------------------------------------------------------------------------
  int win_tags[NP][$];
  longint diff_min[NP] = '{0, 0};
  longint diff_max[NP] = '{0, 0};

  for (genvar p = 0; p < NP; p++) begin : g_check
    always @(posedge clk_core) begin
      if (rst_core_n && win_valid[p] && win_ready[p]) begin
        if (int'(win[p].port) != p) begin
          fail($sformatf("port %0d window carries port %0d", p, win[p].port));
        end
        if (win[p].marker) begin
          if (win[p].gen != marker_gen_seen[p] + 1'b1) begin
            fail($sformatf(
                 "port %0d marker gen %0d after gen %0d", p, win[p].gen, marker_gen_seen[p]));
          end
          marker_gen_seen[p] = win[p].gen;
        end else begin
          int id;
          int at;
          longint signed diff;
          longint unsigned sof;
          id = int'({
            win[p].data[8*(ID_BYTE+3)+:8],
            win[p].data[8*(ID_BYTE+2)+:8],
            win[p].data[8*(ID_BYTE+1)+:8],
            win[p].data[8*ID_BYTE+:8]
          });
          sof = longint'(win[p].ts.u[63:0]);
          at = -1;
          foreach (sent[p][i]) if (sent[p][i].id == id) at = i;
          received[p]++;
          win_tags[p].push_back(int'(win[p].tag));
          if (at < 0) begin
            fail($sformatf("port %0d window for unknown frame %0d", p, id));
          end else begin
            sent[p][at].seen = 1'b1;
            diff = longint'(sof - sent[p][at].u);
            if (win[p].ts.locked) begin
              if (diff < diff_min[p]) diff_min[p] = diff;
              if (diff > diff_max[p]) diff_max[p] = diff;
            end
            if (sent[p][at].sync_seq < 0) begin
              fail($sformatf(
                   "port %0d frame %0d started at %0t before its SYNC", p, id, sent[p][at].t));
            end
            if (diff > (win[p].ts.locked ? TOL_LOCKED : TOL_UNLOCKED) ||
                -diff > (win[p].ts.locked ? TOL_LOCKED : TOL_UNLOCKED)) begin
              fail($sformatf(
                   "port %0d frame %0d SOF U %0d, core time %0d (%0d ps off, locked %0d)",
                   p,
                   id,
                   sof,
                   sent[p][at].u,
                   diff * 1000 / ONE_NS,
                   win[p].ts.locked
                   ));
            end
            if (win[p].gen != expected_gen(sof)) begin
              fail($sformatf(
                   "port %0d frame %0d gen %0d, expected %0d (SOF U %0d, last T_c %0d)",
                   p,
                   id,
                   win[p].gen,
                   expected_gen(
                       sof
                   ),
                   sof,
                   (commits.size() > 0) ? commits[$].tc : 0
                   ));
            end
            if (win[p].gen != marker_gen_seen[p]) begin
              fail($sformatf(
                   "port %0d frame %0d gen %0d after marker or SYNC of gen %0d",
                   p,
                   id,
                   win[p].gen,
                   marker_gen_seen[p]
                   ));
            end
          end
        end
      end

      if (rst_core_n && vrd_valid[p] && vrd_ready[p] && vrd[p].kind == VERDICT_END) begin
        if (win_tags[p].size() == 0) begin
          fail($sformatf("port %0d verdict tag %0d without window", p, vrd[p].tag));
        end else if (int'(vrd[p].tag) != win_tags[p][0]) begin
          fail($sformatf(
               "port %0d verdict tag %0d, expected %0d (%0d windows open)",
               p,
               vrd[p].tag,
               win_tags[p][0],
               win_tags[p].size()
               ));
          void'(win_tags[p].pop_front());
        end else begin
          void'(win_tags[p].pop_front());
          if (!vrd[p].good || vrd[p].length != LEN_W'(MIN_FRAME)) begin
            fail($sformatf("port %0d verdict tag %0d bad", p, vrd[p].tag));
          end
        end
      end
      if (rst_core_n && vrd_valid[p] && vrd_ready[p] && vrd[p].kind == VERDICT_FLUSH) begin
        win_tags[p].delete();
      end
    end
  end

  // Frames that had to arrive and did not
  task automatic check_sent(int p, realtime limit);
    while (sent[p].size() > 0 && sent[p][0].t < limit) begin
      if (sent[p][0].must_arrive && !sent[p][0].seen &&
          !(sent[p][0].t > reset_time[p] - 400 && sent[p][0].t <= reset_time[p])) begin
        fail($sformatf("port %0d frame %0d at %0t was not received", p, sent[p][0].id, sent[p][0].t
             ));
      end
      if (!sent[p][0].seen) ignored[p]++;
      void'(sent[p].pop_front());
    end
  endtask

  // --------------------------------------------------------------------------
  // Resets
  // --------------------------------------------------------------------------
  task automatic wait_port(int p, int cycles);
    repeat (cycles) @(posedge clk_port[p]);
  endtask

  // Port reset in mid-frame, the line idle for the last 50 cycles, then a
  // frame whose start arrives start_delay port cycles after the release_time
  task automatic port_reset(int p);
    realtime release_time;
    wait (lanes[p].size() > 40 && lanes[p][0].c == 1'b0);
    @(posedge clk_port[p]);
    rst_port_n[p] <= 1'b0;
    synced_tb[p]  = 1'b0;
    reset_time[p] = $realtime;
    wait_port(p, 100);
    hold_idle[p] = 1'b1;
    lanes[p].delete();
    wait_port(p, 50);
    rst_port_n[p] <= 1'b1;
    release_time = $realtime;
    // The word driven at release_time + (start_delay - 1) is sampled start_delay
    // cycles after the release_time
    if (start_delay > 1) wait_port(p, start_delay - 1);
    put_frame(p, 0, 12);
    hold_idle[p] = 1'b0;
    wait_port(p, 4000);
    check_sent(p, release_time + 3000 * 2.56);
    if (!locked[p] && $realtime - sync_time[p] > 40_000) begin
      fail($sformatf("port %0d not locked 40 us after SYNC", p));
    end
  endtask

  // A commit in the first core cycle after port_in_reset falls, before the
  // port has its SYNC. The barrier and the SYNC must both complete.
  localparam int unsigned RELEASE_COMMIT_BOUND = 4000;

  task automatic release_commit(int p);
    int guard;
    while (barrier_pending) @(posedge clk_core);
    wait (lanes[p].size() > 40 && lanes[p][0].c == 1'b0);
    @(posedge clk_port[p]);
    rst_port_n[p] <= 1'b0;
    synced_tb[p]  = 1'b0;
    reset_time[p] = $realtime;
    wait_port(p, 100);
    hold_idle[p] = 1'b1;
    lanes[p].delete();
    wait_port(p, 50);
    rst_port_n[p] <= 1'b1;
    do @(negedge clk_core); while (port_in_reset[p]);
    issue_commit();
    hold_idle[p] = 1'b0;
    guard = 0;
    while ((barrier_pending || !synced_tb[p]) && guard < RELEASE_COMMIT_BOUND) begin
      @(posedge clk_core);
      guard++;
    end
    if (barrier_pending)
      fail($sformatf("port %0d: barrier still pending %0d core cycles after the release",
                     p, RELEASE_COMMIT_BOUND));
    if (!synced_tb[p])
      fail($sformatf("port %0d has no SYNC %0d core cycles after its release", p,
                     RELEASE_COMMIT_BOUND));
  endtask

  task automatic core_reset();
    realtime release_time;
    wait (lanes[0].size() > 40 && lanes[0][0].c == 1'b0);
    @(posedge clk_core);
    rst_core_n <= 1'b0;
    // A core reset ends every frame without a flush token
    for (int p = 0; p < NP; p++) begin
      synced_tb[p]  = 1'b0;
      reset_time[p] = $realtime;
    end
    repeat (100) @(posedge clk_core);
    for (int p = 0; p < NP; p++) win_tags[p].delete();
    commits.delete();
    generation      = '0;
    barrier_pending = 1'b0;
    rst_core_n <= 1'b1;
    release_time = $realtime;
    for (int p = 0; p < NP; p++) begin
      lanes[p].delete();
      put_frame(p, 0, 12);
    end
    repeat (4000) @(posedge clk_core);
    for (int p = 0; p < NP; p++) check_sent(p, release_time + 3000 * 2.08);
  endtask

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------
  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("start_delay=%d", start_delay));
    void'($urandom(seed));
    rst_core_n = 1'b1;
    for (int p = 0; p < NP; p++) rst_port_n[p] = 1'b1;
    #0.1;
    rst_core_n = 1'b0;
    for (int p = 0; p < NP; p++) begin
      rst_port_n[p]      = 1'b0;
      traffic_on[p]      = 1'b0;
      hold_idle[p]       = 1'b0;
      synced_tb[p]       = 1'b0;
      sync_time[p]       = 0;
      sync_seq[p]        = 0;
      reset_time[p]      = -1.0e9;
      received[p]        = 0;
      ignored[p]         = 0;
      marker_gen_seen[p] = '0;
    end
    #50;
    rst_core_n = 1'b1;
    for (int p = 0; p < NP; p++) rst_port_n[p] = 1'b1;
    for (int p = 0; p < NP; p++) traffic_on[p] = 1'b1;

    // Lock under traffic, with commits along the way
    for (int i = 0; i < 6; i++) begin
      #(4000 + $urandom_range(500));
      do_commit();
    end
    #8000;
    for (int p = 0; p < NP; p++) begin
      if (!locked[p]) fail($sformatf("port %0d not locked %0t after start", p, $realtime));
    end

    if ($test$plusargs("release_commit")) begin
      release_commit(0);
      if (errors == 0) $display("TEST PASSED");
      else $fatal(1, "TEST FAILED: %0d errors", errors);
      $finish;
    end

    // Port reset alone on each port, with commits around it
    fork
      port_reset(0);
      begin
        #(200 + $urandom_range(200));
        do_commit();
      end
    join
    do_commit();
    fork
      port_reset(1);
      begin
        #(300 + $urandom_range(300));
        do_commit();
      end
    join
    do_commit();

    // Core reset alone
    core_reset();
    for (int i = 0; i < 3; i++) begin
      #(1000 + $urandom_range(500));
      do_commit();
    end
    #40_000;
    for (int p = 0; p < NP; p++) begin
      if (!locked[p]) fail($sformatf("port %0d not locked 40 us after the core reset", p));
      check_sent(p, $realtime - 2000);
      $display("port %0d: %0d frames received, %0d ignored around resets", p, received[p],
               ignored[p]);
      $display("port %0d: locked SOF error %0d to %0d ps", p, diff_min[p] * 1000 / ONE_NS,
               diff_max[p] * 1000 / ONE_NS);
      if (received[p] < 1000) fail($sformatf("port %0d received only %0d frames", p, received[p]));
    end

    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED: %0d errors", errors);
    $finish;
  end

  initial begin
    #(WATCHDOG_NS * 1ns);
    $fatal(1, "TEST FAILED: watchdog");
  end

endmodule
