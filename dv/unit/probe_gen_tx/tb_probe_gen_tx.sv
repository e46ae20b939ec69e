// ============================================================================
// tb_probe_gen_tx.sv : probe generator through the port transmit path
// ============================================================================

module tb_probe_gen_tx #(
    parameter bit USE_PORT = 1'b0
);

  import gsb_pkg::*;

  timeunit 1ns; timeprecision 1ps;

  localparam gsb_cfg_t CFG = GSB_CFG_FULL;
  localparam int NP = CFG.num_ports;
  localparam int PORTS = 2;
  localparam int WATCHDOG_CYCLES = 2_000_000;
  localparam int PTX_CW = $clog2(CFG.ptx_fifo_depth + 1);
  localparam gsb_time_t PERIOD_U = TIME_W'(167772);
  localparam int STAMP_TOLERANCE_U = 4;

  localparam logic [19:0] BASE = 20'h70000;

  localparam int ORDER[4] = '{7, 15, 23, 31};
  localparam int TAP[4] = '{6, 14, 18, 28};

  function automatic logic [19:0] shadow_addr(int lane, int field);
    return BASE + 20'h8000 + 20'(lane * 32 + field * 4);
  endfunction

  // --------------------------------------------------------------------------
  // Clocks, resets and bookkeeping
  // --------------------------------------------------------------------------
  logic              clk_core = 1'b0;
  logic              clk_port = 1'b0;
  logic              rst_core_n = 1'b0;
  logic  [PORTS-1:0] rst_port_n = '0;
  int                cycle = 0;
  int                errors = 0;
  string             scenario;

  always #1.0417 clk_core = !clk_core;
  always #1.28 clk_port = !clk_port;
  always @(posedge clk_core) cycle <= cycle + 1;

  function automatic void check(bit condition, string message);
    if (!condition) begin
      errors++;
      if (errors < 40) $display("ERROR at %0t: %s", $time, message);
    end
  endfunction

  // --------------------------------------------------------------------------
  // Generator
  // --------------------------------------------------------------------------
  gsb_reg_req_t                  reg_req = '0;
  gsb_reg_rsp_t                  reg_rsp;
  gsb_commit_t                   commit = '0;
  logic          [    GEN_W-1:0] generation = '0;
  logic          [       NP-1:0] port_in_reset;
  logic                          ptx_valid       [NP];
  gsb_ptx_word_t                 ptx_word        [NP];
  logic                          ptx_ready       [NP];
  logic          [NUM_SLOTS-1:0] busy_slot;

  gsb_probe_gen #(
      .CFG(CFG)
  ) u_gen (
      .clk          (clk_core),
      .rst_n        (rst_core_n),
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
  // Ports: transmit FIFO and transmit path, wired as in the port front end
  // --------------------------------------------------------------------------
  gsb_ts_t                 now            [PORTS];
  logic      [EPOCH_W-1:0] epoch_set      [PORTS];
  logic      [EPOCH_W-1:0] epoch_before   [PORTS];
  gsb_time_t               epoch_changed_u[PORTS];
  logic      [       63:0] xgmii_txd      [PORTS];
  logic      [        7:0] xgmii_txc      [PORTS];

  for (genvar p = 0; p < PORTS; p++) begin : g_port
    if (USE_PORT) begin : g_front_end
      gsb_reg_rsp_t                    reg_rsp_unused;
      logic                            tc_ready_unused;
      logic                            win_valid_unused;
      gsb_window_t                     win_unused;
      logic                            vrd_valid_unused;
      gsb_verdict_t                    vrd_unused;
      logic                            pword_valid_unused;
      gsb_probe_word_t                 pword_unused;
      logic                            locked_unused;
      logic                            lock_change_unused;
      logic                            error_event_unused;
      logic            [NUM_SLOTS-1:0] busy_slot_unused;

      gsb_port #(
          .CFG       (CFG),
          .PORT_INDEX(p)
      ) u_port (
          .clk_core     (clk_core),
          .rst_core_n   (rst_core_n),
          .clk_port     (clk_port),
          .rst_port_n   (rst_port_n[p]),
          .xgmii_rxd    ({LANES{XGMII_IDLE}}),
          .xgmii_rxc    ('1),
          .xgmii_txd    (xgmii_txd[p]),
          .xgmii_txc    (xgmii_txc[p]),
          .reg_req      ('0),
          .reg_rsp      (reg_rsp_unused),
          .tc_valid     (1'b0),
          .tc_msg       ('0),
          .tc_ready     (tc_ready_unused),
          .win_valid    (win_valid_unused),
          .win          (win_unused),
          .win_ready    (1'b1),
          .vrd_valid    (vrd_valid_unused),
          .vrd          (vrd_unused),
          .vrd_ready    (1'b1),
          .pword_valid  (pword_valid_unused),
          .pword        (pword_unused),
          .ptx_valid    (ptx_valid[p]),
          .ptx_word     (ptx_word[p]),
          .ptx_ready    (ptx_ready[p]),
          .port_in_reset(port_in_reset[p]),
          .locked       (locked_unused),
          .lock_change  (lock_change_unused),
          .error_event  (error_event_unused),
          .busy_slot    (busy_slot_unused)
      );

      // The port's own replica, which counts 2.56 ns a cycle without a SYNC
      assign now[p] = u_port.u_replica.now;
    end else begin : g_harness
      logic                       both_rst_n;
      logic                       port_rst_n;
      logic                       port_rst_core_n;
      logic                       port_up;
      logic                       in_reset_q;
      logic                       full;
      logic                       head_valid;
      gsb_ptx_word_t              head;
      logic          [PTX_CW-1:0] head_count;
      logic                       pop;

      assign both_rst_n = rst_port_n[p] & rst_core_n;

      gsb_reset_sync u_port_reset (
          .clk       (clk_port),
          .rst_n     (both_rst_n),
          .rst_sync_n(port_rst_n)
      );

      gsb_reset_sync u_port_reset_core (
          .clk       (clk_core),
          .rst_n     (rst_port_n[p]),
          .rst_sync_n(port_rst_core_n)
      );

      gsb_sync #(
          .WIDTH      (1),
          .RESET_VALUE(1'b0)
      ) u_port_up_sync (
          .clk  (clk_core),
          .rst_n(rst_core_n),
          .d    (port_rst_core_n),
          .q    (port_up)
      );

      always_ff @(posedge clk_core or negedge rst_core_n) begin
        if (!rst_core_n) begin
          in_reset_q <= 1'b1;
        end else if (!port_up) begin
          in_reset_q <= 1'b1;
        end else if (!full) begin
          in_reset_q <= 1'b0;
        end
      end

      assign port_in_reset[p] = in_reset_q;
      assign ptx_ready[p]     = !full;

      gsb_async_fifo #(
          .T    (gsb_ptx_word_t),
          .DEPTH(CFG.ptx_fifo_depth)
      ) u_fifo (
          .wclk    (clk_core),
          .wrst_n  (rst_core_n),
          .push    (ptx_valid[p]),
          .wdata   (ptx_word[p]),
          .full    (full),
          .wr_free (),
          .rclk    (clk_port),
          .rrst_n  (rst_port_n[p]),
          .pop     (pop),
          .valid   (head_valid),
          .rdata   (head),
          .rd_count(head_count)
      );

      gsb_port_tx #(
          .CFG   (CFG),
          .PTX_CW(PTX_CW)
      ) u_tx (
          .clk      (clk_port),
          .rst_n    (port_rst_n),
          .now      (now[p]),
          .tx_enable(1'b1),
          .ptx_valid(head_valid),
          .ptx_word (head),
          .ptx_count(head_count),
          .ptx_pop  (pop),
          .xgmii_txd(xgmii_txd[p]),
          .xgmii_txc(xgmii_txc[p])
      );

      // Testbench replica: a fixed 2.56 ns per port cycle
      gsb_time_t replica_u = TIME_W'(64'd1_000_000) << TIME_FRAC_W;

      always @(posedge clk_port) replica_u <= replica_u + PERIOD_U;

      assign now[p] = '{u: replica_u, epoch: epoch_set[p], locked: 1'b1};

    end
  end

  for (genvar p = PORTS; p < NP; p++) begin : g_unused
    assign port_in_reset[p] = 1'b0;
    assign ptx_ready[p]     = 1'b0;
  end

  // --------------------------------------------------------------------------
  // Register bus and commit
  // --------------------------------------------------------------------------
  task automatic reg_write(logic [19:0] addr, logic [31:0] wdata);
    int waited = 0;
    @(negedge clk_core);
    reg_req.valid = 1'b1;
    reg_req.write = 1'b1;
    reg_req.addr  = addr;
    reg_req.wdata = wdata;
    do begin
      @(posedge clk_core);
      #0.1;
      waited++;
    end while (!reg_rsp.ready && waited < REG_TIMEOUT);
    check(reg_rsp.ready && !reg_rsp.error, $sformatf("write %h not accepted", addr));
    @(negedge clk_core);
    reg_req = '0;
  endtask

  task automatic reg_read(logic [19:0] addr, output logic [31:0] rdata, input bit at_once = 0);
    int waited = 0;
    if (!at_once) @(negedge clk_core);
    reg_req.valid = 1'b1;
    reg_req.write = 1'b0;
    reg_req.addr  = addr;
    do begin
      @(posedge clk_core);
      #0.1;
      waited++;
    end while (!reg_rsp.ready && waited < REG_TIMEOUT);
    check(reg_rsp.ready && !reg_rsp.error, $sformatf("read %h not answered", addr));
    rdata = reg_rsp.rdata;
    @(negedge clk_core);
    reg_req = '0;
  endtask

  task automatic do_commit();
    logic [GEN_W-1:0] next_gen;
    next_gen = generation + 1'b1;
    @(negedge clk_core);
    while (busy_slot[gen_slot(next_gen)]) @(negedge clk_core);
    commit.valid = 1'b1;
    commit.gen   = next_gen;
    generation   = next_gen;
    @(negedge clk_core);
    commit.valid = 1'b0;
  endtask

  // --------------------------------------------------------------------------
  // Stream model per port
  // --------------------------------------------------------------------------
  typedef struct {
    bit          enable;
    int          prbs;
    int          stream;
    int          length;
    logic [47:0] dst;
    logic [47:0] src;
  } lane_cfg_t;

  lane_cfg_t        lane_cfg    [PORTS];
  bit               seq_started [PORTS];
  logic      [31:0] next_seq    [PORTS];
  logic      [30:0] prbs_state  [PORTS];
  bit               resync      [PORTS];
  int               good_frames [PORTS];
  int               cut_frames  [PORTS];
  int               lengths_sent[PORTS] [int];

  task automatic set_lane(int lane, lane_cfg_t c);
    reg_write(shadow_addr(lane, 0), 32'(c.enable) | 32'(c.prbs << 4) | 32'(c.stream << 8));
    reg_write(shadow_addr(lane, 1), 0);
    reg_write(shadow_addr(lane, 2), 32'(c.length));
    reg_write(shadow_addr(lane, 3), c.dst[31:0]);
    reg_write(shadow_addr(lane, 4), 32'(c.dst[47:32]));
    reg_write(shadow_addr(lane, 5), c.src[31:0]);
    reg_write(shadow_addr(lane, 6), 32'(c.src[47:32]));
  endtask

  // Change settings only between streams: disable, drain, then enable
  task automatic start_streams(lane_cfg_t c[PORTS]);
    for (int p = 0; p < PORTS; p++) begin
      lane_cfg_t off;
      off = lane_cfg[p];
      off.enable = 0;
      set_lane(p, off);
    end
    do_commit();
    repeat (3) @(posedge clk_core);
    while (busy_slot != '0) @(posedge clk_core);
    wait_port_idle();
    for (int p = 0; p < PORTS; p++) begin
      set_lane(p, c[p]);
      lane_cfg[p]    = c[p];
      seq_started[p] = 0;
      next_seq[p]    = 0;
      prbs_state[p]  = '1;
      resync[p]      = 0;
    end
    do_commit();
  endtask

  function automatic logic [63:0] prbs_word(ref logic [30:0] state, input int prbs);
    logic [63:0] word;
    for (int j = 0; j < 64; j++) begin
      word[j] = state[ORDER[prbs]-1] ^ state[TAP[prbs]-1];
      state   = {state[29:0], word[j]};
    end
    return word;
  endfunction

  function automatic logic [31:0] crc32(byte unsigned bytes[$], int count);
    logic [31:0] crc = '1;
    for (int i = 0; i < count; i++) begin
      crc ^= 32'(bytes[i]);
      for (int b = 0; b < 8; b++) crc = crc[0] ? (crc >> 1) ^ 32'hEDB8_8320 : crc >> 1;
    end
    return ~crc;
  endfunction

  // A frame that ended with a terminate and nothing else: it must be whole
  function automatic void check_good_frame(int p, byte unsigned bytes[$], gsb_ts_t sof);
    lane_cfg_t        c;
    int               length;
    logic      [31:0] fcs;
    logic      [31:0] seq;
    logic      [63:0] stamp;
    logic      [63:0] payload;
    logic      [63:0] difference;
    c      = lane_cfg[p];
    length = bytes.size();
    check(length == c.length, $sformatf(
          "port %0d frame of %0d bytes, expected %0d", p, length, c.length));
    if (length < 64) return;
    fcs = crc32(bytes, length - 4);
    check({bytes[length-1], bytes[length-2], bytes[length-3], bytes[length-4]} == fcs, $sformatf(
          "port %0d FCS wrong", p));
    for (int i = 0; i < 6; i++) begin
      check(bytes[i] == c.dst[8*(5-i)+:8], $sformatf("port %0d destination byte %0d", p, i));
      check(bytes[6+i] == c.src[8*(5-i)+:8], $sformatf("port %0d source byte %0d", p, i));
    end
    check({bytes[12], bytes[13]} == ETH_PROBE_DFLT, $sformatf("port %0d EtherType", p));
    check(bytes[14] == 8'(c.stream), $sformatf("port %0d stream byte %h", p, bytes[14]));
    // The port takes the flags with the time, seven cycles before the start
    check(
        bytes[15] == {5'b0, sof.epoch, sof.locked} ||
              (sof.u - epoch_changed_u[p] <= 8 * PERIOD_U &&
               bytes[15] == {5'b0, epoch_before[p], sof.locked}),
        $sformatf(
        "port %0d flags %h, expected epoch %0d locked %0d", p, bytes[15], sof.epoch, sof.locked));
    seq = {bytes[16], bytes[17], bytes[18], bytes[19]};
    if (resync[p]) begin
      check(seq > next_seq[p] && seq <= next_seq[p] + 2, $sformatf(
            "port %0d sequence %0d after a cut, expected %0d or %0d",
            p,
            seq,
            next_seq[p] + 1,
            next_seq[p] + 2
            ));
    end else begin
      check(seq == next_seq[p], $sformatf("port %0d sequence %0d, expected %0d", p, seq, next_seq[p]
            ));
    end
    next_seq[p] = seq + 1;
    for (int i = 0; i < 8; i++) stamp[8*(7-i)+:8] = bytes[20+i];
    difference = stamp - sof.u[63:0];
    check($signed(difference) <= STAMP_TOLERANCE_U && $signed(difference) >= -STAMP_TOLERANCE_U,
          $sformatf("port %0d transmit time %h, start character at %h", p, stamp, sof.u[63:0]));
    for (int i = 28; i < 32; i++)
    check(bytes[i] == 0, $sformatf("port %0d byte %0d not zero", p, i));
    for (int k = 0; 32 + 8 * k < length - 4; k++) begin
      for (int b = 0; b < 8; b++) payload[8*b+:8] = (32 + 8 * k + b < length) ? bytes[32+8*k+b] : 0;
      if (resync[p] && k == 0) begin
        for (int j = 0; j < 31; j++) prbs_state[p][j] = payload[63-j];
      end else begin
        logic [63:0] expect_word;
        expect_word = prbs_word(prbs_state[p], c.prbs);
        for (int b = 0; b < 8; b++) begin
          if (32 + 8 * k + b < length - 4) begin
            check(payload[8*b+:8] == expect_word[8*b+:8], $sformatf(
                  "port %0d payload byte %0d is %h, expected %h",
                  p,
                  32 + 8 * k + b,
                  payload[8*b+:8],
                  expect_word[8*b+:8]
                  ));
          end
        end
      end
    end
    resync[p] = 0;
    good_frames[p]++;
    lengths_sent[p][length] = 1;
  endfunction

  // --------------------------------------------------------------------------
  // XGMII transmit monitor
  // --------------------------------------------------------------------------
  typedef enum {
    M_IDLE,
    M_PREAMBLE,
    M_DATA
  } mon_state_e;

  mon_state_e   mon_state      [PORTS];
  byte unsigned mon_bytes      [PORTS] [$];
  gsb_ts_t      mon_sof        [PORTS];
  int           mon_pre        [PORTS];
  int           mon_gap        [PORTS];
  bit           mon_bad        [PORTS];
  bit           monitor_on = 0;

  function automatic void frame_cut(int p, string how);
    cut_frames[p]++;
    resync[p] = 1;
    mon_bytes[p].delete();
    mon_state[p] = M_IDLE;
    mon_gap[p]   = 0;
    if ($test$plusargs("verbose")) $display("%0t port %0d frame cut: %s", $time, p, how);
  endfunction

  for (genvar p = 0; p < PORTS; p++) begin : g_monitor
    always @(posedge clk_port) begin
      if (monitor_on) begin
        for (int lane = 0; lane < 8; lane++) begin
          logic [7:0] b;
          logic       k;
          b = xgmii_txd[p][8*lane+:8];
          k = xgmii_txc[p][lane];
          unique case (mon_state[p])
            M_IDLE: begin
              if (k && b == XGMII_START) begin
                check(lane == 0, $sformatf("port %0d start in lane %0d", p, lane));
                check(mon_gap[p] >= 12, $sformatf("port %0d gap of %0d bytes", p, mon_gap[p]));
                mon_state[p] = M_PREAMBLE;
                mon_pre[p]   = 0;
                mon_sof[p]   = now[p];
                mon_bad[p]   = 0;
                mon_bytes[p].delete();
              end else begin
                check(k && (b == XGMII_IDLE || b == XGMII_TERM), $sformatf(
                      "port %0d %0s %h between frames", p, k ? "control" : "data", b));
                mon_gap[p]++;
              end
            end
            M_PREAMBLE: begin
              mon_pre[p]++;
              if (k) begin
                frame_cut(p, $sformatf("control %h in the preamble", b));
                mon_gap[p] = 1;
              end else begin
                check(b == ((mon_pre[p] == 7) ? SFD : PREAMBLE), $sformatf("port %0d preamble", p));
                if (mon_pre[p] == 7) mon_state[p] = M_DATA;
              end
            end
            default: begin
              if (!k) begin
                mon_bytes[p].push_back(b);
              end else if (b == XGMII_TERM) begin
                check_good_frame(p, mon_bytes[p], mon_sof[p]);
                mon_bytes[p].delete();
                mon_state[p] = M_IDLE;
                mon_gap[p]   = 1;
              end else begin
                // An error character or an idle inside the frame cuts it;
                // it must never end with a terminate after that
                frame_cut(p, $sformatf("control %h after %0d bytes", b, mon_bytes[p].size()));
                mon_gap[p] = (b == XGMII_ERROR) ? 0 : 1;
              end
            end
          endcase
        end
      end
    end
  end

  task automatic wait_port_idle();
    int quiet = 0;
    while (quiet < 40) begin
      @(posedge clk_port);
      quiet = (mon_state[0] == M_IDLE && mon_state[1] == M_IDLE) ? quiet + 1 : 0;
    end
  endtask

  task automatic wait_good(int p, int count, int limit = 400000);
    int target;
    int waited = 0;
    target = good_frames[p] + count;
    while (good_frames[p] < target && waited < limit) begin
      @(posedge clk_port);
      waited++;
    end
    check(good_frames[p] >= target, $sformatf(
          "port %0d sent %0d good frames, expected %0d", p, good_frames[p], target));
  endtask

  function automatic lane_cfg_t make_cfg(int p, int length, int prbs);
    lane_cfg_t c;
    c.enable = 1;
    c.prbs   = prbs;
    c.stream = 5 - p;
    c.length = length;
    c.dst    = {16'($urandom), 32'($urandom)};
    c.src    = {16'($urandom), 32'($urandom)};
    return c;
  endfunction

  task automatic reset_model();
    for (int p = 0; p < PORTS; p++) begin
      lane_cfg[p]  = '{default: 0};
      mon_state[p] = M_IDLE;
      mon_bytes[p].delete();
      mon_gap[p]     = 100;
      seq_started[p] = 0;
      next_seq[p]    = 0;
      prbs_state[p]  = '1;
      resync[p]      = 0;
    end
  endtask

  // --------------------------------------------------------------------------
  // Scenarios
  // --------------------------------------------------------------------------
  // Back-to-back frames of many lengths at line rate: no cut frame at all
  task automatic run_frames();
    int lengths[] = '{64, 65, 66, 67, 68, 69, 70, 71, 72, 127, 128, 129, 1518, 9216, 9215};
    for (int k = 0; k < lengths.size(); k++) begin
      lane_cfg_t c[PORTS];
      for (int p = 0; p < PORTS; p++)
      c[p] = make_cfg(p, lengths[(k+p)%lengths.size()], (k + p) % 4);
      start_streams(c);
      for (int p = 0; p < PORTS; p++) wait_good(p, (lengths[(k+p)%lengths.size()] > 2000) ? 3 : 12);
      // A step of the epoch between frames shows in the flags byte
      @(posedge clk_port);
      epoch_before[k%PORTS]    = epoch_set[k%PORTS];
      epoch_changed_u[k%PORTS] = now[k%PORTS].u;
      epoch_set[k%PORTS]       = EPOCH_W'(k);
    end
    for (int p = 0; p < PORTS; p++) begin
      check(cut_frames[p] == 0, $sformatf(
            "port %0d cut %0d frames without a reset", p, cut_frames[p]));
      foreach (lengths[k])
      check(lengths_sent[p].exists(lengths[k]), $sformatf(
            "port %0d sent no %0d-byte frame", p, lengths[k]));
    end
  endtask

  // Port reset in mid-frame: the frame is cut, the other port carries on,
  // and the lane starts cleanly when the port is back
  task automatic run_port_reset();
    lane_cfg_t        c     [PORTS];
    logic      [31:0] value;
    int               other;
    c[0] = make_cfg(0, 9216, 3);
    c[1] = make_cfg(1, 300, 1);
    start_streams(c);
    for (int round = 0; round < 4; round++) begin
      wait_good(0, 1);
      other = good_frames[1];
      repeat ($urandom_range(20, 900)) @(posedge clk_port);
      check(mon_state[0] == M_DATA, "port 0 not inside a frame at the reset");
      @(negedge clk_port);
      rst_port_n[0] = 1'b0;
      repeat ($urandom_range(1, 30)) @(negedge clk_port);
      rst_port_n[0] = 1'b1;
      // The core side sees a short reset a few cycles after it has ended
      for (int n = 0; n < 50 && !port_in_reset[0]; n++) @(posedge clk_core);
      check(port_in_reset[0], "the port reset never reached the core side");
      // An access in the first core cycle after the port is out of reset
      while (port_in_reset[0]) @(posedge clk_core);
      reg_read(BASE + 20'h0108, value);
      check(value == 32'(round + 1), $sformatf(
            "ABANDONED %0d after %0d port resets", value, round + 1));
      wait_good(0, 2);
      check(good_frames[1] > other + 5, "port 1 stopped during the reset of port 0");
    end
    check(cut_frames[0] == 4, $sformatf("port 0 cut %0d frames, expected 4", cut_frames[0]));
    check(cut_frames[1] == 0, $sformatf("port 1 cut %0d frames", cut_frames[1]));
  endtask

  // Core reset in mid-frame: the port domain is reset with it and the frame
  // is cut; after reprogramming, streams restart from sequence 0
  task automatic run_core_reset();
    lane_cfg_t c[PORTS];
    logic [31:0] value;
    c[0] = make_cfg(0, 4000, 2);
    c[1] = make_cfg(1, 2500, 0);
    start_streams(c);
    wait_good(0, 2);
    wait_good(1, 2);
    repeat (200) @(posedge clk_port);
    check(mon_state[0] == M_DATA && mon_state[1] == M_DATA, "ports not inside frames");
    @(negedge clk_core);
    rst_core_n = 1'b0;
    generation = '0;
    commit = '0;
    repeat (8) @(negedge clk_core);
    rst_core_n = 1'b1;
    // An access in the first core cycle after the reset
    reg_read(BASE + 20'h0100, value, 1);
    check(value == 0, "FRAMES not cleared by the core reset");
    repeat (100) @(posedge clk_port);
    check(cut_frames[0] == 1 && cut_frames[1] == 1, $sformatf(
          "%0d and %0d frames cut", cut_frames[0], cut_frames[1]));
    for (int p = 0; p < PORTS; p++) lane_cfg[p] = '{default: 0};
    c[0] = make_cfg(0, 200, 3);
    c[1] = make_cfg(1, 64, 3);
    start_streams(c);
    wait_good(0, 10);
    wait_good(1, 10);
  endtask

  // --------------------------------------------------------------------------
  // Main
  // --------------------------------------------------------------------------
  int unsigned seed = 1;

  initial begin
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "frames";
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    for (int p = 0; p < PORTS; p++) begin
      epoch_set[p]       = '0;
      epoch_before[p]    = '0;
      epoch_changed_u[p] = '0;
      good_frames[p]     = 0;
      cut_frames[p]      = 0;
    end
    reset_model();
    repeat (5) @(negedge clk_core);
    rst_core_n = 1'b1;
    rst_port_n = '1;
    repeat (20) @(negedge clk_core);
    monitor_on = 1;
    case (scenario)
      "frames":     run_frames();
      "port_reset": run_port_reset();
      "core_reset": run_core_reset();
      default:      check(0, {"unknown scenario ", scenario});
    endcase
    $display("%s: %0d and %0d good frames, %0d and %0d cut", scenario, good_frames[0],
             good_frames[1], cut_frames[0], cut_frames[1]);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "TEST FAILED: %0d errors", errors);
    end
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk_core);
    $fatal(1, "TEST FAILED: watchdog");
  end

endmodule
