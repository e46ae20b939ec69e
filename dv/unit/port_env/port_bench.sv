// ============================================================================
// port_bench.sv : port front end testbench with a byte-level model
// ============================================================================

module port_bench;

  timeunit 1ns; timeprecision 1ps;

  import gsb_pkg::*;

  localparam int unsigned PORT = 3;
  localparam int unsigned BASE = (int'(BLK_PORT) << BLK_LSB) + (PORT << PORT_REG_LSB);
  localparam int WATCHDOG_CYCLES = 600_000;
  localparam int FLUSH_WAIT_CYCLES = 2000;

  localparam logic [31:0] CRC_POLY = 32'hEDB8_8320;
  localparam logic [31:0] CRC_RESIDUE = 32'hDEBB_20E3;

  // Register offsets, as in the register table
  localparam int R_CONTROL = 'h000;
  localparam int R_STATUS = 'h004;
  localparam int R_MAX_LENGTH = 'h008;
  localparam int R_PROBE_TYPE = 'h00C;
  localparam int R_FRAMES_LO = 'h040;
  localparam int R_FRAMES_HI = 'h044;
  localparam int R_GOOD_LO = 'h048;
  localparam int R_GOOD_HI = 'h04C;
  localparam int R_BYTES_LO = 'h050;
  localparam int R_BYTES_HI = 'h054;
  localparam int R_FCS = 'h058;
  localparam int R_RUNTS = 'h05C;
  localparam int R_OVERSIZE = 'h060;
  localparam int R_CODE = 'h064;
  localparam int R_PREAMBLE = 'h068;
  localparam int R_GAP = 'h06C;
  localparam int R_OVERRUNS = 'h070;
  localparam int R_TRUNCATED = 'h074;
  localparam int R_RECORD_PEAK = 'h078;

  // --------------------------------------------------------------------------
  // Clocks, resets and the unit
  // --------------------------------------------------------------------------
  logic clk_core = 1'b0;
  logic clk_port = 1'b0;
  logic rst_core_n = 1'b1;
  logic rst_port_n = 1'b1;

  // Both resets assert before the first clock edge
  initial begin
    #0.5;
    rst_core_n = 1'b0;
    rst_port_n = 1'b0;
  end

  always #1.0415 clk_core = !clk_core;
  always #1.28 clk_port = !clk_port;

  logic            [63:0] xgmii_rxd;
  logic            [ 7:0] xgmii_rxc;
  logic            [63:0] xgmii_txd;
  logic            [ 7:0] xgmii_txc;
  gsb_reg_req_t           reg_req;
  gsb_reg_rsp_t           reg_rsp;
  logic                   tc_valid;
  gsb_tc_msg_t            tc_msg;
  logic                   tc_ready;
  logic                   win_valid;
  gsb_window_t            win;
  logic                   win_ready;
  logic                   vrd_valid;
  gsb_verdict_t           vrd;
  logic                   vrd_ready;
  logic                   pword_valid;
  gsb_probe_word_t        pword;
  logic                   ptx_valid;
  gsb_ptx_word_t          ptx_word;
  logic                   ptx_ready;
  logic                   port_in_reset;
  logic                   locked;
  logic                   lock_change;
  logic                   error_event;
  logic            [ 3:0] busy_slot;

  gsb_port #(
      .CFG       (GSB_CFG_FULL),
      .PORT_INDEX(PORT),
      .reg_req_t (gsb_reg_req_t),
      .reg_rsp_t (gsb_reg_rsp_t)
  ) u_dut (
      .clk_core     (clk_core),
      .rst_core_n   (rst_core_n),
      .clk_port     (clk_port),
      .rst_port_n   (rst_port_n),
      .xgmii_rxd    (xgmii_rxd),
      .xgmii_rxc    (xgmii_rxc),
      .xgmii_txd    (xgmii_txd),
      .xgmii_txc    (xgmii_txc),
      .reg_req      (reg_req),
      .reg_rsp      (reg_rsp),
      .tc_valid     (tc_valid),
      .tc_msg       (tc_msg),
      .tc_ready     (tc_ready),
      .win_valid    (win_valid),
      .win          (win),
      .win_ready    (win_ready),
      .vrd_valid    (vrd_valid),
      .vrd          (vrd),
      .vrd_ready    (vrd_ready),
      .pword_valid  (pword_valid),
      .pword        (pword),
      .ptx_valid    (ptx_valid),
      .ptx_word     (ptx_word),
      .ptx_ready    (ptx_ready),
      .port_in_reset(port_in_reset),
      .locked       (locked),
      .lock_change  (lock_change),
      .error_event  (error_event),
      .busy_slot    (busy_slot)
  );

  // Behavioral replica time of the current port cycle (testbench stand-in)
  gsb_ts_t replica_now;
  assign replica_now = u_dut.u_replica.now;

  int errors = 0;
  string scenario;

  function automatic void fail(string msg);
    errors++;
    $display("ERROR t=%0t: %s", $time, msg);
    if (errors > 20) $fatal(1, "TEST FAILED: too many errors");
  endfunction

  // --------------------------------------------------------------------------
  // Bit-serial CRC-32
  // --------------------------------------------------------------------------
  function automatic logic [31:0] crc_byte(logic [31:0] crc, logic [7:0] b);
    /* verilator no_inline_task */
    for (int i = 0; i < 8; i++) begin
      logic fb;
      fb  = crc[0] ^ b[i];
      crc = crc >> 1;
      if (fb) crc = crc ^ CRC_POLY;
    end
    return crc;
  endfunction

  function automatic logic [31:0] crc_of(const ref byte unsigned bytes[$], input int count);
    /* verilator no_inline_task */
    logic [31:0] crc = '1;
    for (int i = 0; i < count; i++) crc = crc_byte(crc, bytes[i]);
    return crc;
  endfunction

  // --------------------------------------------------------------------------
  // XGMII stimulus: a queue of lanes, eight taken every port cycle
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic       c;
    logic [7:0] d;
  } lane_t;

  // The stimulus lives in a class, so its many call sites stay small
  class lane_stream;
    lane_t q[$];

    function void put_idle(int count);
      for (int i = 0; i < count; i++) q.push_back('{1'b1, XGMII_IDLE});
    endfunction

    function void put_ctrl(logic [7:0] d);
      q.push_back('{1'b1, d});
    endfunction

    function void put_data(logic [7:0] d);
      q.push_back('{1'b0, d});
    endfunction

    function void align_to(int lane);
      while ((q.size() % 8) != lane) put_idle(1);
    endfunction

    function void put_preamble();
      put_ctrl(XGMII_START);
      for (int i = 0; i < 6; i++) put_data(PREAMBLE);
      put_data(SFD);
    endfunction

    function void put_frame(const ref byte unsigned bytes[$]);
      put_preamble();
      foreach (bytes[i]) put_data(bytes[i]);
      put_ctrl(XGMII_TERM);
    endfunction

    // Frame body: destination, source, EtherType, payload, FCS
    function void make_frame(ref byte unsigned bytes[$], input int length,
                             input logic [15:0] ethertype, input bit good_fcs);
      logic [31:0] crc;
      bytes.delete();
      for (int i = 0; i < length - 4; i++) begin
        if (i == 12) bytes.push_back(ethertype[15:8]);
        else if (i == 13) bytes.push_back(ethertype[7:0]);
        else bytes.push_back(8'($urandom));
      end
      crc = '1;
      foreach (bytes[i]) crc = crc_byte(crc, bytes[i]);
      crc = ~crc;
      if (!good_fcs) crc[$urandom_range(31, 0)] ^= 1'b1;
      for (int i = 0; i < 4; i++) bytes.push_back(crc[8*i+:8]);
    endfunction

    // A plain frame with the minimum gap of 12 bytes, terminate included
    function void send_frame(int length, logic [15:0] ethertype, bit good_fcs);
      byte unsigned bytes[$];
      make_frame(bytes, length, ethertype, good_fcs);
      put_frame(bytes);
      put_idle(11);
    endfunction
  endclass

  lane_stream stim = new();
  logic       loopback = 1'b0;
  logic       drive_hold = 1'b0;

  function automatic void put_idle(int count);
    stim.put_idle(count);
  endfunction

  function automatic void put_ctrl(logic [7:0] d);
    stim.put_ctrl(d);
  endfunction

  function automatic void put_data(logic [7:0] d);
    stim.put_data(d);
  endfunction

  function automatic void align_to(int lane);
    stim.align_to(lane);
  endfunction

  function automatic void make_frame(ref byte unsigned bytes[$], input int length,
                                     input logic [15:0] ethertype, input bit good_fcs);
    stim.make_frame(bytes, length, ethertype, good_fcs);
  endfunction

  function automatic void put_preamble();
    stim.put_preamble();
  endfunction

  function automatic void put_frame(const ref byte unsigned bytes[$]);
    stim.put_frame(bytes);
  endfunction

  function automatic void send_frame(int length, logic [15:0] ethertype = 16'h0800,
                                     bit good_fcs = 1);
    stim.send_frame(length, ethertype, good_fcs);
  endfunction

  // Driver and model share one port-clock process: the word driven at one
  // edge is modeled at the next, with the replica time of that cycle.
  logic [63:0] driven_d;
  logic [ 7:0] driven_c;
  logic        model_run = 1'b0;
  logic        model_hold = 1'b0;

  always @(posedge clk_port) begin
    logic [63:0] d;
    logic [ 7:0] c;
    if (model_run && !model_hold && rst_port_n && rst_core_n)
      model_word(driven_d, driven_c, replica_now);
    if (loopback) begin
      d = xgmii_txd;
      c = xgmii_txc;
    end else begin
      for (int i = 0; i < 8; i++) begin
        lane_t l;
        l = (stim.q.size() != 0 && !drive_hold) ? stim.q.pop_front() : '{1'b1, XGMII_IDLE};
        d[8*i+:8] = l.d;
        c[i] = l.c;
      end
    end
    xgmii_rxd <= d;
    xgmii_rxc <= c;
    driven_d = d;
    driven_c = c;
  end

  // --------------------------------------------------------------------------
  // Receive model, byte by byte
  // --------------------------------------------------------------------------
  typedef enum {
    M_OUT,
    M_PRE,
    M_IN,
    M_DISC
  } mstate_e;

  typedef struct {
    longint unsigned frames, good, bytes, fcs, runts, oversize, code, preamble, gap;
  } counts_t;

  mstate_e             m_state = M_OUT;
  int                  m_pre_count;
  bit                  m_pre_ok;
  byte unsigned        m_bytes                       [$];
  bit                  m_oversize;
  int                  m_gap = 0;
  int                  m_frame_gap;
  bit                  m_synced = 0;
  bit                  m_enable = 1;
  int                  m_max = 1518;
  logic         [15:0] m_probe_type = ETH_PROBE_DFLT;
  // Settings in force at the accepted start of the current frame
  int                  m_frame_max;
  logic         [15:0] m_frame_probe_type;
  logic         [ 7:0] m_tag = 0;
  logic         [ 7:0] m_gen = 0;
  // Commits announced to the port and not yet reached, oldest first
  typedef struct {
    logic [7:0] gen;
    gsb_time_t  time_c;
  } pending_t;
  pending_t              m_pending_q           [$];
  bit                    m_gap_dont_care = 0;
  gsb_ts_t               m_sof;
  logic            [7:0] m_frame_gen;
  counts_t               m_counts;
  int                    m_frames_seen = 0;
  int                    m_max_length_seen = 0;

  gsb_window_t           exp_win_q             [$];
  gsb_verdict_t          exp_vrd_q             [$];
  gsb_probe_word_t       exp_pword_q           [$];
  bit                    exp_gap_dont_care_q   [$];

  function automatic void model_reset();
    m_state  = M_OUT;
    m_gap    = 0;
    m_synced = 0;
    m_tag    = 0;
    m_pending_q.delete();
  endfunction

  function automatic void model_end(bit terminated, bit code, bit start_in_frame);
    gsb_window_t    w;
    gsb_verdict_t   v;
    gsb_frame_err_t e;
    int             length;
    bit             probe;
    length           = m_bytes.size();
    e                = '0;
    e.bad_preamble   = !m_pre_ok;
    e.oversize       = m_oversize;
    e.code_error     = code;
    e.start_in_frame = start_in_frame;
    e.runt           = terminated && length < 64;
    e.bad_fcs        = terminated && length > 0 && crc_of(m_bytes, length) != CRC_RESIDUE;
    probe            = length >= 14 && {m_bytes[12], m_bytes[13]} == m_frame_probe_type;

    w                = '0;
    w.port           = PORT;
    w.tag            = m_tag;
    w.ts             = m_sof;
    w.gen            = m_frame_gen;
    w.bytes          = (length > 128) ? 8'd128 : 8'(length);
    w.ended          = length <= 128;
    if (length <= 128) w.length = 14'(length);
    for (int i = 0; i < length && i < 128; i++) w.data[8*i+:8] = m_bytes[i];
    exp_win_q.push_back(w);

    v = '0;
    v.kind   = VERDICT_END;
    v.port   = PORT;
    v.tag    = m_tag;
    v.good   = e == '0;
    v.length = 14'(length);
    v.errors = e;
    exp_vrd_q.push_back(v);
    exp_gap_dont_care_q.push_back(m_gap_dont_care);

    if (probe) begin
      for (int k = 0; k * 8 < length; k++) begin
        gsb_probe_word_t p;
        p = '0;
        p.sof = k == 0;
        p.eof = (k + 1) * 8 >= length;
        p.port = PORT;
        p.tag = m_tag;
        p.ts = m_sof;
        p.gen = m_frame_gen;
        p.bytes = 4'((length - 8 * k > 8) ? 8 : length - 8 * k);
        for (int i = 0; i < 8 && 8 * k + i < length; i++) p.data[8*i+:8] = m_bytes[8*k+i];
        if (p.eof) begin
          p.fend.good            = v.good;
          p.fend.length          = 14'(length);
          p.fend.errors          = e;
          p.fend.gap_errors      = 8'(m_frame_gap);
          // The testbench marks a gap count it cannot predict after a reset
          p.fend.errors.reserved = m_gap_dont_care;
        end
        exp_pword_q.push_back(p);
      end
    end

    m_counts.frames++;
    m_counts.bytes += length;
    if (v.good) m_counts.good++;
    if (e.bad_fcs) m_counts.fcs++;
    if (e.runt) m_counts.runts++;
    if (e.oversize) m_counts.oversize++;
    if (e.code_error || e.start_in_frame) m_counts.code++;
    if (e.bad_preamble) m_counts.preamble++;
    if (length > m_max_length_seen) m_max_length_seen = length;
    m_frames_seen++;
    m_tag++;
    m_gap_dont_care = 0;
  endfunction

  function automatic void model_word(logic [63:0] d, logic [7:0] c, gsb_ts_t now);
    bit word_gap = 0;
    bit term_in_word = 0;
    bit started = 0;
    for (int lane = 0; lane < 8; lane++) begin
      logic [7:0] b;
      logic       k;
      b = d[8*lane+:8];
      k = c[lane];
      unique case (m_state)
        M_OUT: begin
          bit cut;
          cut = 0;
          for (int next = lane + 1; next < 8; next++) begin
            if (c[next] && d[8*next+:8] == XGMII_TERM) cut = 1;
          end
          // A terminate later in the start word leaves no frame and one gap
          // error word
          if (k && b == XGMII_START && !term_in_word && cut) begin
            word_gap = 1;
            m_state  = M_DISC;
          end else if (k && b == XGMII_START && !term_in_word) begin
            if (m_synced && m_enable) begin
              m_state     = M_PRE;
              m_pre_count = 0;
              m_pre_ok    = 1;
              m_oversize  = 0;
              m_frame_max = m_max;
              m_frame_probe_type = m_probe_type;
              m_bytes.delete();
              m_sof.u      = now.u + TIME_W'(LANE_OFFSET[lane]);
              m_sof.epoch  = now.epoch;
              m_sof.locked = now.locked;
              started      = 1;
              while (m_pending_q.size() != 0 && m_sof.u >= m_pending_q[0].time_c) begin
                m_gen = m_pending_q[0].gen;
                void'(m_pending_q.pop_front());
              end
              m_frame_gen = m_gen;
            end else begin
              m_state = M_DISC;
            end
          end else if (!k || b == XGMII_ERROR || b == XGMII_TERM || b == XGMII_START) begin
            word_gap = 1;
          end
        end
        M_PRE: begin
          m_pre_count++;
          if (k && b == XGMII_TERM) begin
            m_pre_ok = 0;
            model_end(1, 0, 0);
            m_state      = M_OUT;
            term_in_word = 1;
          end else begin
            if (k || b != ((m_pre_count == 7) ? SFD : PREAMBLE)) m_pre_ok = 0;
            if (m_pre_count == 7) m_state = M_IN;
          end
        end
        M_IN: begin
          if (k) begin
            model_end(b == XGMII_TERM, b != XGMII_TERM && b != XGMII_START, b == XGMII_START);
            if (b == XGMII_TERM) begin
              m_state      = M_OUT;
              term_in_word = 1;
            end else begin
              m_state = M_DISC;
            end
          end else begin
            m_bytes.push_back(b);
            if (m_bytes.size() > m_frame_max) m_oversize = 1;
            if (m_oversize && (m_bytes.size() % 8) == 0) begin
              model_end(0, 0, 0);
              m_state = M_DISC;
            end
          end
        end
        M_DISC: begin
          if (k && b == XGMII_TERM) begin
            m_state      = M_OUT;
            term_in_word = 1;
          end
        end
      endcase
    end
    // The whole start word counts before the frame
    if (started) begin
      m_frame_gap = (m_gap + word_gap > 255) ? 255 : m_gap + word_gap;
      m_counts.gap += m_frame_gap;
      m_gap = 0;
    end else begin
      m_gap = (m_gap + word_gap > 255) ? 255 : m_gap + word_gap;
    end
  endfunction

  // --------------------------------------------------------------------------
  // Output checkers
  // --------------------------------------------------------------------------
  int win_ready_pct = 100;
  int vrd_ready_pct = 100;
  int windows_accepted = 0;
  int verdicts_received = 0;
  int markers_received = 0;
  int flushes_received = 0;
  int verdicts_at_flush = 0;
  logic [7:0] chk_gen = 0;
  logic [7:0] marker_expect_q[$];
  bit checking = 1;
  bit flush_expected = 0;
  int pwords_received = 0;

  // Classifier side of the window and verdict lanes
  port_cls_model u_cls (
      .clk_core     (clk_core),
      .rst_core_n   (rst_core_n),
      .rst_port_n   (rst_port_n),
      .port_in_reset(port_in_reset),
      .win_valid    (win_valid),
      .win          (win),
      .win_ready    (win_ready),
      .vrd_valid    (vrd_valid),
      .vrd          (vrd),
      .vrd_ready    (vrd_ready),
      .win_ready_pct(win_ready_pct),
      .vrd_ready_pct(vrd_ready_pct)
  );

  gsb_window_t     got_win_q            [$];
  gsb_probe_word_t got_pword_q          [$];

  // Expected entries of the frames before the last port reset. The flush
  // token retracts those still waiting, and entries behind them belong to
  // frames after the reset.
  int              retract_windows = 0;
  int              retract_verdicts = 0;
  int              retract_pwords = 0;

  // Long frames deliver their window and probe words before the model has
  // seen their end, so received items wait here for the model.
  function automatic void compare_outputs();
    while (got_win_q.size() != 0 && exp_win_q.size() != 0) begin
      gsb_window_t e;
      gsb_window_t g;
      e = exp_win_q.pop_front();
      g = got_win_q.pop_front();
      if (retract_windows > 0) retract_windows--;
      if (g !== e) begin
        fail($sformatf(
             "window tag %0d/%0d gen %0d/%0d bytes %0d/%0d ended %0d/%0d len %0d/%0d ts %h/%h data %0d",
             g.tag,
             e.tag,
             g.gen,
             e.gen,
             g.bytes,
             e.bytes,
             g.ended,
             e.ended,
             g.length,
             e.length,
             g.ts,
             e.ts,
             g.data == e.data
             ));
      end
    end
    while (got_pword_q.size() != 0 && exp_pword_q.size() != 0) begin
      gsb_probe_word_t e;
      gsb_probe_word_t g;
      e = exp_pword_q.pop_front();
      g = got_pword_q.pop_front();
      if (retract_pwords > 0) retract_pwords--;
      if (!g.eof) g.fend = '0;
      if (e.eof && e.fend.errors.reserved) begin
        e.fend.errors.reserved = 0;
        e.fend.gap_errors      = g.fend.gap_errors;
      end
      if (g !== e) begin
        fail($sformatf(
             "probe word tag %0d/%0d sof %0d/%0d eof %0d/%0d bytes %0d/%0d data %h/%h fend %h/%h",
             g.tag,
             e.tag,
             g.sof,
             e.sof,
             g.eof,
             e.eof,
             g.bytes,
             e.bytes,
             g.data,
             e.data,
             g.fend,
             e.fend
             ));
      end
    end
  endfunction

  always @(posedge clk_core) begin
    if (rst_core_n && checking) begin
      if (win_valid && win_ready) begin
        if (win.marker) begin
          markers_received++;
          if (marker_expect_q.size() == 0) fail($sformatf("unexpected marker gen %0d", win.gen));
          else begin
            logic [7:0] g;
            g = marker_expect_q.pop_front();
            if (win.gen != g) fail($sformatf("marker gen %0d, expected %0d", win.gen, g));
          end
          if (win.port != PORT) fail("marker port");
          chk_gen = win.gen;
        end else begin
          windows_accepted++;
          if (win.gen != chk_gen)
            fail($sformatf("window gen %0d before its marker (%0d)", win.gen, chk_gen));
          got_win_q.push_back(win);
        end
      end

      if (vrd_valid && vrd_ready) begin
        if ($test$plusargs("vrddebug")) begin
          $display("%0t verdict kind %0d tag %0d good %0d length %0d", $time, vrd.kind, vrd.tag,
                   vrd.good, vrd.length);
        end
        if (vrd.kind == VERDICT_FLUSH) begin
          flushes_received++;
          if (!flush_expected) fail("unexpected flush token");
          if (vrd.port != PORT) fail("flush port");
          flush_expected = 0;
          verdicts_at_flush = verdicts_received;
          // Every frame whose window went out without a verdict is retracted
          compare_outputs();
          got_win_q.delete();
          got_pword_q.delete();
          repeat (retract_windows) void'(exp_win_q.pop_front());
          repeat (retract_verdicts) begin
            void'(exp_vrd_q.pop_front());
            void'(exp_gap_dont_care_q.pop_front());
          end
          repeat (retract_pwords) void'(exp_pword_q.pop_front());
          retract_windows   = 0;
          retract_verdicts  = 0;
          retract_pwords    = 0;
          verdicts_received = windows_accepted;
        end else if (exp_vrd_q.size() == 0) begin
          fail($sformatf("unexpected verdict tag %0d", vrd.tag));
        end else begin
          gsb_verdict_t e;
          e = exp_vrd_q.pop_front();
          void'(exp_gap_dont_care_q.pop_front());
          if (retract_verdicts > 0) retract_verdicts--;
          if (verdicts_received >= windows_accepted) fail("verdict before its window");
          verdicts_received++;
          if (vrd !== e) begin
            fail($sformatf(
                 "verdict tag %0d/%0d good %0d/%0d len %0d/%0d err %b/%b",
                 vrd.tag,
                 e.tag,
                 vrd.good,
                 e.good,
                 vrd.length,
                 e.length,
                 vrd.errors,
                 e.errors
                 ));
          end
        end
      end

      if (pword_valid) begin
        pwords_received++;
        if (pword.fend.errors.truncated) begin
          if (!flush_expected) fail("truncated probe word outside a reset");
        end else begin
          got_pword_q.push_back(pword);
        end
      end
      compare_outputs();
    end
  end

  always @(posedge clk_core) begin
    if ($test$plusargs("txdebug") && ptx_valid) begin
      $display("%0t ptx offer ready %0d sof %0d eof %0d full %0d", $time, ptx_ready, ptx_word.sof,
               ptx_word.eof, u_dut.u_ptx_fifo.full);
    end
  end

  always @(posedge clk_port) begin
    if ($test$plusargs("txdebug") && u_dut.u_tx.ptx_pop) begin
      $display("%0t tx pop state %0d sof %0d eof %0d bytes %0d count %0d", $time,
               u_dut.u_tx.state_q, u_dut.u_tx.ptx_word.sof, u_dut.u_tx.ptx_word.eof,
               u_dut.u_tx.ptx_word.bytes, u_dut.u_tx.ptx_count);
    end
  end

  // --------------------------------------------------------------------------
  // Register bus and time/control messages
  // --------------------------------------------------------------------------
  task automatic reg_access(input bit write, input int offset, input logic [31:0] wdata,
                            output logic [31:0] rdata, output logic error);
    reg_req.valid <= 1'b1;
    reg_req.write <= write;
    reg_req.addr  <= 20'(BASE + offset);
    reg_req.wdata <= wdata;
    for (int i = 0; i < 64; i++) begin
      @(posedge clk_core);
      if (reg_rsp.ready) break;
      if (i == 63) fail("register access timeout");
    end
    rdata = reg_rsp.rdata;
    error = reg_rsp.error;
    reg_req.valid <= 1'b0;
    @(posedge clk_core);
  endtask

  task automatic reg_write(int offset, logic [31:0] wdata);
    logic [31:0] rdata;
    logic        error;
    reg_access(1, offset, wdata, rdata, error);
    if (error) fail($sformatf("write error at %h", offset));
  endtask

  task automatic reg_read(int offset, output logic [31:0] rdata);
    logic error;
    reg_access(0, offset, 0, rdata, error);
    if (error) fail($sformatf("read error at %h", offset));
  endtask

  // Driven and checked mid-cycle; the transfer is at the next rising edge
  task automatic send_tc(gsb_tc_msg_t msg);
    @(negedge clk_core);
    tc_msg   = msg;
    tc_valid = 1'b1;
    while (!tc_ready) @(negedge clk_core);
    @(posedge clk_core);
    #0.1;
    tc_valid = 1'b0;
  endtask

  task automatic send_sync(logic [7:0] gen, gsb_time_t u);
    gsb_tc_msg_t msg;
    msg       = '0;
    msg.kind  = TC_SYNC;
    msg.gen   = gen;
    msg.u     = u;
    msg.epoch = 2'd1;
    send_tc(msg);
  endtask

  // Commit with T_c the given time after the current replica time
  task automatic send_commit(logic [7:0] gen, int lead_ns);
    gsb_tc_msg_t msg;
    msg      = '0;
    msg.kind = TC_COMMIT;
    msg.gen  = gen;
    msg.u    = replica_now.u + (TIME_W'(lead_ns) << TIME_FRAC_W);
    m_pending_q.push_back('{gen: gen, time_c: msg.u});
    marker_expect_q.push_back(gen);
    send_tc(msg);
  endtask

  // Bring the port up: wait for the FIFOs, then SYNC and let it land
  task automatic sync_port(logic [7:0] gen);
    while (port_in_reset) @(posedge clk_core);
    send_sync(gen, gsb_time_t'(64'd1000) << TIME_FRAC_W);
    repeat (40) @(posedge clk_port);
    m_gen    = gen;
    chk_gen  = gen;
    m_synced = 1;
    m_pending_q.delete();
  endtask

  task automatic wait_drained();
    int guard = 0;
    while (stim.q.size() != 0) @(posedge clk_port);
    repeat (200) @(posedge clk_port);
    while ((exp_win_q.size() != 0 || exp_vrd_q.size() != 0) && guard < 200000) begin
      @(posedge clk_core);
      guard++;
    end
    repeat (50) @(posedge clk_core);
  endtask

  // --------------------------------------------------------------------------
  // Counter check against the model
  // --------------------------------------------------------------------------
  task automatic check_counters(bit check_gap = 1);
    logic [31:0] lo;
    logic [31:0] hi;
    logic [31:0] value;
    reg_read(R_FRAMES_LO, lo);
    reg_read(R_FRAMES_HI, hi);
    if ({hi, lo} != m_counts.frames)
      fail($sformatf("FRAMES %0d, model %0d", {hi, lo}, m_counts.frames));
    reg_read(R_GOOD_LO, lo);
    reg_read(R_GOOD_HI, hi);
    if ({hi, lo} != m_counts.good)
      fail($sformatf("GOOD_FRAMES %0d, model %0d", {hi, lo}, m_counts.good));
    reg_read(R_BYTES_LO, lo);
    reg_read(R_BYTES_HI, hi);
    if ({hi, lo} != m_counts.bytes)
      fail($sformatf("BYTES %0d, model %0d", {hi, lo}, m_counts.bytes));
    reg_read(R_FCS, value);
    if (value != m_counts.fcs) fail($sformatf("FCS_ERRORS %0d, model %0d", value, m_counts.fcs));
    reg_read(R_RUNTS, value);
    if (value != m_counts.runts) fail($sformatf("RUNTS %0d, model %0d", value, m_counts.runts));
    reg_read(R_OVERSIZE, value);
    if (value != m_counts.oversize)
      fail($sformatf("OVERSIZE %0d, model %0d", value, m_counts.oversize));
    reg_read(R_CODE, value);
    if (value != m_counts.code) fail($sformatf("CODE_ERRORS %0d, model %0d", value, m_counts.code));
    reg_read(R_PREAMBLE, value);
    if (value != m_counts.preamble)
      fail($sformatf("PREAMBLE_ERRORS %0d, model %0d", value, m_counts.preamble));
    if (check_gap) begin
      reg_read(R_GAP, value);
      if (value != m_counts.gap) fail($sformatf("GAP_ERRORS %0d, model %0d", value, m_counts.gap));
    end
    reg_read(R_OVERRUNS, value);
    if (value != 0) fail($sformatf("INGRESS_OVERRUNS %0d, must stay zero", value));
    reg_read(R_TRUNCATED, value);
    if (value != 0) fail($sformatf("INGRESS_TRUNCATED %0d, must stay zero", value));
    $display(
        "counters: frames %0d good %0d bytes %0d fcs %0d runts %0d oversize %0d code %0d preamble %0d gap %0d",
        m_counts.frames, m_counts.good, m_counts.bytes, m_counts.fcs, m_counts.runts,
        m_counts.oversize, m_counts.code, m_counts.preamble, m_counts.gap);
  endtask

  // --------------------------------------------------------------------------
  // Frame accounting against FRAMES, INGRESS_OVERRUNS and INGRESS_TRUNCATED
  // --------------------------------------------------------------------------
  // Every frame the model starts is either delivered, window then verdict, or
  // dropped whole as an ingress overrun. A port or core reset drops frames in
  // ways the lanes cannot show, so an interval that holds a reset is not
  // checked, and the next interval starts from a quiet point.
  localparam int ACCT_DRAIN_CYCLES = 20000;

  int              acct_windows = 0;
  int              acct_verdicts = 0;
  int              acct_truncated = 0;
  bit              acct_reset_seen = 0;
  int              acct_model_base = 0;
  longint unsigned acct_frames_base = 0;
  longint unsigned acct_overruns_base = 0;
  longint unsigned acct_truncated_base = 0;
  int              acct_checked = 0;
  int              acct_skipped = 0;

  always @(posedge clk_core) begin
    if (model_run && (!rst_core_n || !rst_port_n)) acct_reset_seen = 1;
    if (rst_core_n) begin
      if (win_valid && win_ready && !win.marker) acct_windows++;
      if (vrd_valid && vrd_ready && vrd.kind == VERDICT_END) begin
        acct_verdicts++;
        if (vrd.errors.truncated) acct_truncated++;
      end
    end
  end

  task automatic read_frame_counts(output longint unsigned frames,
                                   output longint unsigned overruns,
                                   output longint unsigned truncated);
    logic [31:0] lo;
    logic [31:0] hi;
    logic [31:0] value;
    reg_read(R_FRAMES_LO, lo);
    reg_read(R_FRAMES_HI, hi);
    frames = {hi, lo};
    reg_read(R_OVERRUNS, value);
    overruns = value;
    reg_read(R_TRUNCATED, value);
    truncated = value;
  endtask

  // Called only where nothing is in flight
  task automatic restart_accounting();
    read_frame_counts(acct_frames_base, acct_overruns_base, acct_truncated_base);
    acct_model_base = m_frames_seen;
    acct_windows    = 0;
    acct_verdicts   = 0;
    acct_truncated  = 0;
    acct_reset_seen = 0;
  endtask

  task automatic check_accounting();
    longint unsigned frames;
    longint unsigned overruns;
    longint unsigned truncated;
    int              started;
    int              guard = 0;

    if (acct_reset_seen) begin
      acct_skipped++;
      $display("frame accounting: interval with a reset, not checked");
      restart_accounting();
      return;
    end

    // Verdicts trail their windows
    while (acct_verdicts != acct_windows && guard < ACCT_DRAIN_CYCLES) begin
      @(posedge clk_core);
      guard++;
    end
    repeat (50) @(posedge clk_core);

    read_frame_counts(frames, overruns, truncated);
    frames    = frames - acct_frames_base;
    overruns  = overruns - acct_overruns_base;
    truncated = truncated - acct_truncated_base;
    started   = m_frames_seen - acct_model_base;
    if (acct_windows != acct_verdicts)
      fail($sformatf("%0d windows delivered, %0d verdicts", acct_windows, acct_verdicts));
    if (frames != longint'(acct_verdicts))
      fail($sformatf("FRAMES moved by %0d, %0d frames delivered", frames, acct_verdicts));
    if (overruns != longint'(started - acct_windows))
      fail($sformatf("INGRESS_OVERRUNS moved by %0d, %0d frames started, %0d windows delivered",
                     overruns, started, acct_windows));
    if (truncated != longint'(acct_truncated))
      fail($sformatf("INGRESS_TRUNCATED moved by %0d, %0d truncated verdicts", truncated,
                     acct_truncated));
    $display("frame accounting: %0d started, %0d delivered, %0d cut, %0d overruns", started,
             acct_verdicts, acct_truncated, overruns);
    if (started != 0) acct_checked++;
    restart_accounting();
  endtask

  task automatic check_idle();
    if (exp_win_q.size() != 0) fail($sformatf("%0d windows missing", exp_win_q.size()));
    if (exp_vrd_q.size() != 0) fail($sformatf("%0d verdicts missing", exp_vrd_q.size()));
    if (exp_pword_q.size() != 0) fail($sformatf("%0d probe words missing", exp_pword_q.size()));
    if (got_win_q.size() != 0) fail($sformatf("%0d windows not in the model", got_win_q.size()));
    if (got_pword_q.size() != 0)
      fail($sformatf("%0d probe words not in the model", got_pword_q.size()));
    if (marker_expect_q.size() != 0) fail($sformatf("%0d markers missing", marker_expect_q.size()));
    if (busy_slot != 0) fail($sformatf("busy_slot %b with nothing in flight", busy_slot));
  endtask

  // --------------------------------------------------------------------------
  // Scenarios
  // --------------------------------------------------------------------------
  `include "port_scenarios.svh"

  // --------------------------------------------------------------------------
  // Main
  // --------------------------------------------------------------------------
  int unsigned seed = 1;

  initial begin
    reg_req   = '0;
    tc_valid  = 1'b0;
    tc_msg    = '0;
    ptx_valid = 1'b0;
    ptx_word  = '0;
    m_counts  = '{default: 0};
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "lanes";
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    u_cls.seed_items(seed);
    repeat (5) @(posedge clk_core);
    rst_core_n = 1'b1;
    rst_port_n = 1'b1;
    model_run  = 1'b1;
    run_scenario(scenario);
    check_accounting();
    if (acct_checked == 0) fail("frame accounting checked no interval with frames");
    $display("frame accounting: %0d intervals checked, %0d with a reset not checked", acct_checked,
             acct_skipped);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "TEST FAILED: %0d errors", errors);
    end
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk_port);
    $fatal(1, "TEST FAILED: watchdog");
  end

endmodule
