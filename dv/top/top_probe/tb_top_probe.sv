// ============================================================================
// tb_top_probe.sv : probe generator and checker top-level testbench
// ============================================================================

module tb_top_probe (
    input bit enable
);

  timeunit 1ns; timeprecision 1fs;

  import gsb_pkg::*;
  import gsb_tb_pkg::*;
  import gsb_tb_io_pkg::*;

  localparam int NP = 8;
  localparam int RINGS = 4;

  // --------------------------------------------------------------------------
  // Register offsets
  // --------------------------------------------------------------------------

  localparam logic [19:0] R_STATUS = 20'h004;
  localparam logic [19:0] R_SAMPLES = 20'h010;
  localparam logic [19:0] R_DMA_SAMPLES = 20'h018;
  localparam logic [19:0] R_BELOW = 20'h01C;
  localparam logic [19:0] R_MAP = 20'h8000;
  localparam logic [19:0] R_THRESHOLD = 20'h8080;

  localparam logic [19:0] D_CONTROL = 20'h000;
  localparam logic [19:0] D_STATUS = 20'h004;
  localparam logic [19:0] D_IRQ = 20'h008;
  localparam logic [19:0] D_STRAY = 20'h00C;
  localparam logic [19:0] D_RING = 20'h100;
  localparam logic [19:0] D_ENABLE = 20'h00;
  localparam logic [19:0] D_SIZE = 20'h04;
  localparam logic [19:0] D_BASE_LO = 20'h08;
  localparam logic [19:0] D_BASE_HI = 20'h0C;
  localparam logic [19:0] D_WRITE_INDEX = 20'h10;
  localparam logic [19:0] D_READ_INDEX = 20'h14;
  localparam logic [19:0] D_FLUSH = 20'h18;
  localparam logic [19:0] D_IRQ_COUNT = 20'h1C;
  localparam logic [19:0] D_IRQ_TIMEOUT = 20'h20;
  localparam logic [19:0] D_RECORD_NUMBER = 20'h24;
  localparam logic [19:0] D_WRITTEN_LO = 20'h30;
  localparam logic [19:0] D_WRITTEN_HI = 20'h34;
  localparam logic [19:0] D_DROP_FULL = 20'h38;
  localparam logic [19:0] D_DROP_STAGING = 20'h3C;
  localparam logic [19:0] D_DROP_STOPPED = 20'h40;
  localparam logic [19:0] D_ERRORS = 20'h44;

  // --------------------------------------------------------------------------
  // Clocks and resets
  // --------------------------------------------------------------------------

  logic            clk_core = 1'b0;
  logic            rst_core_n = 1'b0;
  logic   [NP-1:0] clk_port = '0;
  logic   [NP-1:0] rst_port_n = '0;
  logic            pps_out;
  logic            irq;

  int              ppm               [NP] = '{100, -100, 37, -64, 81, -12, -93, 55};
  longint          port_half_fs      [NP];
  real             port_period       [NP];

  initial begin
    wait (enable);
    #0.6ns;
    forever begin
      clk_core = ~clk_core;
      #(CORE_HALF_FS * 1fs);
    end
  end

  for (genvar p = 0; p < NP; p++) begin : g_port_clock
    initial begin
      wait (enable);
      port_half_fs[p] = longint'(1280000.0 / (1.0 + real'(ppm[p]) * 1.0e-6));
      port_period[p]  = 2.0 * real'(port_half_fs[p]) * 1.0e-6;
      #(0.1ns + real'(p) * 0.05ns);
      forever begin
        clk_port[p] = ~clk_port[p];
        #(port_half_fs[p] * 1fs);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Interfaces and design
  // --------------------------------------------------------------------------

  gsb_axil_if axil (.clk(clk_core));
  gsb_axi_wr_if axi (.clk(clk_core));
  logic [NP-1:0][63:0] xgmii_rxd;
  logic [NP-1:0][7:0] xgmii_rxc;
  logic [NP-1:0][63:0] xgmii_txd;
  logic [NP-1:0][7:0] xgmii_txc;
  virtual gsb_xgmii_if xgmii_vif[NP];

  assign axi.rst_n = rst_core_n;

  for (genvar p = 0; p < NP; p++) begin : g_xgmii
    gsb_xgmii_if u_if (.clk(clk_port[p]));
    assign xgmii_rxd[p] = u_if.rxd;
    assign xgmii_rxc[p] = u_if.rxc;
    assign u_if.txd = xgmii_txd[p];
    assign u_if.txc = xgmii_txc[p];
    assign u_if.rst_n = rst_port_n[p];
    initial xgmii_vif[p] = u_if;
  end

  // The design is placed in tb_top_small, which connects it to this
  // harness while the harness is enabled.

  localparam logic [19:0] A_PGEN = 20'h70000;
  localparam logic [19:0] A_PCHK = 20'hA0000;
  localparam logic [19:0] G_STATUS = 20'h004;
  localparam logic [19:0] G_FRAMES = 20'h100;
  localparam logic [19:0] G_ABANDONED = 20'h108;
  localparam logic [19:0] G_LANE = 20'h8000;
  localparam logic [19:0] C_STATUS = 20'h004;
  localparam logic [19:0] C_STREAM_COUNT = 20'h100;
  localparam logic [19:0] C_LANE_COUNT = 20'h400;
  localparam logic [19:0] C_STREAM = 20'h8000;
  localparam logic [19:0] C_LOCK_RUN = 20'h008;
  localparam logic [19:0] C_LOCK_WINDOW = 20'h00C;
  localparam logic [19:0] C_LOCK_THRESHOLD = 20'h010;
  localparam logic [19:0] A_IRQ_ENABLE = 20'h00030;
  localparam int HISTS = 4;

  // --------------------------------------------------------------------------
  // Cycle watchdog
  // --------------------------------------------------------------------------

  longint core_cycles;
  longint watchdog_limit = 600000;

  always @(posedge clk_core) begin
    core_cycles <= core_cycles + 1;
    if (core_cycles > watchdog_limit) $fatal(1, "watchdog: %0d core cycles", core_cycles);
  end

  // --------------------------------------------------------------------------
  // Environment
  // --------------------------------------------------------------------------

  typedef struct {
    bit  enable;
    int  port;      // transmit port of the lane, receive port of the stream
    int  dest;
    int  kind;
    int  length;
    int  interval;
    real delay;
  } link_t;

  typedef struct {
    int      port;
    realtime start;
    realtime stop;
  } window_t;

  gsb_axil            bus;
  gsb_xc_pcs          pcs               [NP];
  gsb_templates       templates;
  gsb_axi_mem         mem;
  gsb_xconnect        xc;
  int                 errors;
  string              test_name;
  int                 seed;
  int                 generation;
  bit                 dma_present;

  link_t              links             [NP];  // indexed by stream, lane s on port links[s].port
  gsb_probe_tx_model  tx_model          [NP];
  gsb_prbs_lane_model lane_model        [NP];
  gsb_seq_model       seq_model         [NP];
  gsb_probe_coverage  io_cov = new();
  window_t            unsure            [ $];  // receive frames here may be ignored by a reset
  window_t            rx_resets         [ $];
  window_t            relocking         [ $];  // port reset until its replica reads locked
  int                 abandoned_model   [NP];
  int                 max_length        [NP];

  // Samples of the model per stream
  int                 samples           [NP];
  real                lat_min           [NP];
  real                lat_max           [NP];
  real                worst_error;
  bit                 check_delay = 1;
  longint             slack_bits        [NP];
  int                 slack_frames      [NP];
  real                worst_wire_error;
  real                worst_start_error;
  int                 displaced         [NP];
  longint             checked_records;

  // PROBE_EVENT and lane lock observations
  typedef enum int {
    EXPECT_NONE,
    EXPECT_QUIET,
    EXPECT_GAIN,
    EXPECT_LOSS,
    EXPECT_BOTH
  } probe_expect_e;

  typedef struct {
    string         label;
    probe_expect_e want;
    bit            lanes;  // checker STATUS, else IRQ_STATUS
    realtime       start;
    realtime       stop;
    logic [31:0]   value;
    int            clear_index;
  } probe_read_t;

  typedef struct {
    realtime start;
    realtime stop;
  } span_t;

  typedef struct {
    int      port;
    realtime start;
    realtime stop;
    longint  gains;
    longint  losses;
    bit      locked;
    int      source;
    int      index;
    int      word;
  } lock_event_t;

  typedef struct {
    string   label;
    realtime at;
    bit      irq;
    bit      enable;
    int      clear_index;
  } pin_sample_t;

  typedef struct {
    realtime start;
    realtime stop;
    bit      enable;
  } enable_write_t;

  typedef struct {
    realtime at;
    bit      value;
  } pin_change_t;

  // A setting written between frames applies to the frames that start
  // after at. One written in mid-frame applies from a payload word chosen
  // within its write span, from at to stop.
  typedef struct {
    realtime at;
    realtime stop;
    int      run_words;
    int      window_words;
    int      error_bits;
    bit      mid_frame;
  } lock_setting_t;

  typedef struct {
    int      setting;
    int      port;
    realtime sof;
    int      word;
  } lock_choice_t;

  typedef struct {
    longint checked;
    longint errors;
    longint unlocked;
    longint gains;
    longint losses;
    bit     locked;
  } lane_counts_t;

  // A lock change shows at the ports from the port clock edge that samples
  // the last byte of its deciding word until LOCK_CYCLES core cycles later.
  // While a commit barrier is pending the port's records may also wait in
  // the record FIFO, for up to BARRIER_CYCLES.
  localparam int LOCK_CYCLES = 64;
  localparam int BARRIER_CYCLES = 130;
  localparam int IRQ_CYCLES = 12;
  localparam int PROBE_EVENT = 7;

  // A wait of the assembler leaves up to 106 records in the FIFO, which
  // drain at 0.186 per core cycle while a probe frame arrives. Words taken
  // up to BACKLOG_CYCLES after a barrier can therefore still be late.
  localparam int BACKLOG_CYCLES = 600;

  // A frame whose receive SOF lies this close to a commit time may carry
  // either generation (one core cycle of handshake and the replica error)
  localparam real TC_MARGIN = 2.0 * CORE_PERIOD + 1.5;
  localparam int COMMIT_LEAD = 32;

  probe_read_t        probe_reads       [ $];
  span_t              irq_clears        [ $];
  lock_event_t        lock_events       [ $];
  pin_sample_t        pin_samples       [ $];
  bit                 irq_enabled;
  enable_write_t      enable_writes     [ $];
  pin_change_t        irq_changes       [ $];
  span_t              barriers          [ $];
  lock_setting_t      lock_settings     [ $];
  lock_choice_t       lock_choices      [ $];
  span_t              full_spans        [ $];  // three barriers certainly pending
  realtime            commit_start;
  realtime            pin_from;
  realtime            poll_gap;
  realtime            clear_due = -1.0;
  realtime            slowest_old;
  realtime            slowest_new;

  // Commits timed from COMMIT_LATENCY or bracketed by the COMMIT writes
  // around them, and the generations they open. T_c lies from t_c to
  // t_c_late.
  typedef struct {
    int          gen;
    realtime     write_done;
    realtime     t_c;
    realtime     t_c_late;
    bit [NP-1:0] streams_off;
    bit          map;
    bit          polled;
  } commit_t;

  typedef struct {
    realtime     start;
    realtime     stop;
    logic [31:0] value;
  } status_read_t;

  typedef struct {
    int stream;
    int gen_early;
    int gen_late;
  } sample_gen_t;

  typedef struct {
    int     first_gen;
    int     last_gen;
    longint count [HISTS];
    int     low   [HISTS];
    int     high  [HISTS];
  } interval_t;

  typedef struct {
    int source;
    int index;
    int word;  // -1 for a frame without a lock loss
    bit locked;
  } lock_expect_t;

  bit                 time_commits;
  int                 base_gen;
  longint             commits_accepted;
  int                 frozen_base;
  commit_t            commits           [ $];
  status_read_t       status_reads      [ $];
  span_t              pending_spans     [ $];
  bit                 watch_commits;
  bit                 poll_stop;
  bit      [  NP-1:0] checker_off;
  sample_gen_t        sample_gens       [ $];
  interval_t          intervals         [ $];
  int                 map_gens          [ $];
  int                 near_frames;
  lock_expect_t       lock_expects      [ $];

  // irq at every core cycle. Sampled at the falling edge, so the change is
  // dated to the rising edge before it.
  logic               irq_last = 1'b0;
  always @(negedge clk_core)
    if (rst_core_n && irq !== irq_last) begin
      irq_changes.push_back('{$realtime - CORE_PERIOD / 2.0, irq === 1'b1});
      irq_last = irq;
    end

  function automatic void fail(string msg);
    errors++;
    if (errors <= 100) $display("[%0t] ERROR %s", $realtime, msg);
  endfunction

  function automatic real absolute(real x);
    return (x < 0.0) ? -x : x;
  endfunction

  function automatic int kind_code(int kind);
    return (kind == 7) ? 0 : (kind == 15) ? 1 : (kind == 23) ? 2 : 3;
  endfunction

  // --------------------------------------------------------------------------
  // Random stimulus items
  // --------------------------------------------------------------------------

  // One bit error in a full payload word of a frame a few frames ahead
  class bit_error_item;
    int               full_words;
    rand int unsigned ahead;
    rand int unsigned word;
    rand int unsigned position;
    constraint c_place {
      ahead inside {[0 : 3]};
      word < full_words;
      position < 64;
    }
  endclass

  // One round of line faults on both directions of a link
  class line_fault_item;
    rand int unsigned drops;
    rand int unsigned drops_back;
    rand bit          duplicate;
    rand bit          swap;
    rand bit          swap_back;
    rand int unsigned spacing_ns;
    constraint c_counts {
      drops inside {[0 : 3]};
      drops_back inside {[0 : 2]};
    }
    constraint c_spacing {spacing_ns inside {[1500 : 3000]};}
  endclass

  // Lock settings of one phase of the lock_random run. LOCK_RUN is long
  // enough that a relock falls well clear of the loss before it.
  class lock_setting_item;
    rand int unsigned run_words;
    rand int unsigned window_words;
    rand int unsigned error_bits;
    constraint c_run {run_words inside {[96 : 200]};}
    constraint c_window {window_words inside {[24 : 400]};}
    constraint c_threshold {error_bits inside {[0 : 10]};}
  endclass

  // Both links of the lock_random run, port 0 to 1 and back
  class lock_link_item;
    rand int unsigned code_out;
    rand int unsigned code_back;
    rand int unsigned length_out;
    rand int unsigned length_back;
    constraint c_code {
      code_out < 4;
      code_back < 4;
    }
    constraint c_length {
      length_out inside {[400 : 1500]};
      length_back inside {[400 : 1500]};
    }
  endclass

  // A burst of bit errors spread over a few payload words of one frame, with
  // as many errors as the lock threshold give or take a few
  class lock_burst_item;
    int unsigned      full_out;
    int unsigned      full_back;
    int unsigned      threshold;
    rand int unsigned source;
    rand int unsigned ahead;
    rand int unsigned errors;
    rand int unsigned words;
    rand int unsigned first_word;
    rand int unsigned span;
    rand int unsigned position;
    rand int unsigned step;
    constraint c_source {source < 2;}
    constraint c_ahead {ahead inside {[0 : 2]};}
    constraint c_errors {
      errors inside {[1 : threshold + 3]};
      errors + 1 >= threshold;
    }
    constraint c_words {
      words inside {[1 : 6]};
      words <= errors;
    }
    constraint c_place {
      span <= 120;
      first_word < 256;
      first_word + span < ((source == 0) ? full_out : full_back);
    }
    constraint c_bits {
      position < 64;
      step inside {[1 : 4]};
    }

    // Errors dealt round the words in turn, distinct bits within a word
    function void positions(ref int list[$]);
      int stride = (words > 1) ? int'(span) / (int'(words) - 1) : 0;
      for (int e = 0; e < int'(errors); e++) begin
        int w = e % int'(words);
        int k = e / int'(words);
        list.push_back(gsb_xconnect::payload_bit(
                       int'(first_word) + w * stride, int'((position + k * step) % 64)));
      end
    endfunction
  endclass

  // One burst round of the lock_commit run on a given link, aimed at the
  // loss or at the relock after it: the burst and how far ahead of that
  // lock change the commits start
  class lock_round_item;
    int unsigned      full_out;
    int unsigned      full_back;
    int unsigned      run_words;
    int unsigned      source;
    bit               relock;
    bit               single;
    rand int unsigned commits;
    rand int unsigned extra;
    rand int unsigned word;
    rand int unsigned lead_ns;
    constraint c_commits {
      commits inside {[1 : 3]};
      single -> commits == 1;
    }
    constraint c_extra {extra inside {[1 : 4]};}
    constraint c_word {
      word inside {[2 : 200]};
      relock -> word + run_words + 8 < ((source == 0) ? full_out : full_back);
      !relock -> word + 4 < ((source == 0) ? full_out : full_back);
    }
    constraint c_lead {
      lead_ns >= 10;
      lead_ns <= 100 * commits;
    }
  endclass

  // One round of the lock_barriers run on a given link: the burst, the
  // length of the commit train and how far ahead of the lock change the
  // train starts
  class commit_train_item;
    int unsigned      full_out;
    int unsigned      full_back;
    int unsigned      run_words;
    int unsigned      source;
    bit               relock;
    rand int unsigned commits;
    rand int unsigned extra;
    rand int unsigned word;
    rand int unsigned lead_ns;
    constraint c_commits {commits inside {[4 : 6]};}
    constraint c_extra {extra inside {[1 : 4]};}
    constraint c_word {
      word inside {[2 : 200]};
      relock -> word + run_words + 8 < ((source == 0) ? full_out : full_back);
      !relock -> word + 4 < ((source == 0) ? full_out : full_back);
    }
    constraint c_lead {lead_ns inside {[40 : 56]};}
  endclass

  class probe_test;

    // --------------------------------------------------------------------------
    // Bring-up
    // --------------------------------------------------------------------------

    task automatic reset_all();
      rst_core_n = 1'b0;
      rst_port_n = '0;
      repeat (20) @(posedge clk_core);
      rst_port_n = '1;
      repeat (3) @(posedge clk_core);
      rst_core_n = 1'b1;
      repeat (64) @(posedge clk_core);
    endtask

    task automatic wait_ready();
      logic [31:0] value = '0;
      for (int i = 0; i < 4000; i++) begin
        bus.rd(A_HIST, value);
        if (!value[4]) break;
        repeat (50) @(posedge clk_core);
      end
      if (value[4]) fail("histogram clear did not finish");
      for (int i = 0; i < 4000; i++) begin
        bus.rd(A_CORR + 20'h4, value);
        if (value[1]) break;
        repeat (50) @(posedge clk_core);
      end
      if (!value[1]) fail("correlator table clear did not finish");
    endtask

    task automatic wait_locked();
      logic [31:0] value = '0;
      bit          all = 0;
      for (int i = 0; i < 400; i++) begin
        all = 1;
        for (int p = 0; p < NP; p++) begin
          bus.rd(A_PORT + 20'(p * 'h400) + 20'h4, value);
          all &= value[0];
        end
        if (all) return;
        repeat (200) @(posedge clk_core);
      end
      fail("port replicas did not lock");
    endtask

    task automatic set_rule(int r, logic [159:0] value, logic [159:0] mask, int role, int group,
                            int profile);
      logic [19:0] base = A_CLS + 20'h8000 + 20'(r * 'h40);
      for (int w = 0; w < 5; w++) begin
        bus.wr(base + 20'(4 * w), value[32*w+:32] & mask[32*w+:32]);
        bus.wr(base + 20'h14 + 20'(4 * w), mask[32*w+:32]);
      end
      bus.wr(base + 20'h28, {1'b1, 19'd0, 4'(profile), 4'(group), 2'd0, 2'(role)});
    endtask

    task automatic commit(bit map = 0);
      logic [1:0] resp = '0;
      for (int i = 0; i < 1000; i++) begin
        bus.write(A_COMMIT, 32'h1, resp);
        if (resp == RESP_OKAY) break;
        repeat (4) @(posedge clk_core);
      end
      if (resp != RESP_OKAY) fail("COMMIT write refused");
      generation   = (generation + 1) & 255;
      commit_start = $realtime;
      if (time_commits) time_commit(map);
    endtask

    // T_c of the commit just written, from COMMIT_LATENCY once COMMIT_COUNT
    // shows the acceptance and T_c has passed. The next commit must wait
    // for this, because the register holds the last accepted commit only.
    task automatic time_commit(bit map);
      logic [31:0] value = '0;
      realtime     done = bus.last_write_done;
      realtime     accepted_by;
      realtime     t_c;
      int          gen = (commits.size() == 0) ? base_gen + 1 : commits[$].gen + 1;
      commits_accepted++;
      for (int i = 0; i < 4000; i++) begin
        bus.rd(A_COMMIT_COUNT, value);
        if (longint'(value) == commits_accepted) break;
      end
      accepted_by = $realtime;
      if (longint'(value) != commits_accepted) begin
        fail($sformatf("COMMIT_COUNT %0d, %0d commits written", value, commits_accepted));
        commits_accepted = longint'(value);
      end
      while ($realtime < accepted_by + real'(COMMIT_LEAD + 2) * CORE_PERIOD)
        if (watch_commits) read_commit_status(value);
        else @(posedge clk_core);
      bus.rd(A_COMMIT_LATENCY, value);
      t_c = done + real'(value[15:0]) * CORE_PERIOD;
      if (t_c < done + real'(COMMIT_LEAD) * CORE_PERIOD - 0.5 * CORE_PERIOD ||
          t_c > accepted_by + real'(COMMIT_LEAD + 1) * CORE_PERIOD)
        fail($sformatf(
             "COMMIT_LATENCY %0d: T_c %0.1f ns, write done %0.1f ns, accepted by %0.1f ns",
             value[15:0],
             t_c,
             done,
             accepted_by
             ));
      commits.push_back('{gen, done, t_c, t_c, checker_off, map, watch_commits});
      if (map) map_gens.push_back(gen);
      $display("commit to generation %0d, map %0d: write done %0.1f ns, T_c %0.1f ns (%0d cycles)",
               gen, map, done, t_c, value[15:0]);
    endtask

    task automatic read_commit_status(output logic [31:0] value);
      realtime from = $realtime;
      bus.rd(A_COMMIT_STATUS, value);
      status_reads.push_back('{from, $realtime, value});
    endtask

    // COMMIT_STATUS until no commit is queued or in its barrier, so that
    // the end of the barrier is known to a few cycles
    task automatic watch_barrier();
      logic [31:0] value = '0;
      for (int i = 0; i < 400; i++) begin
        read_commit_status(value);
        if (!value[0] && !value[3]) return;
      end
      fail("commit barrier did not complete");
    endtask

    task automatic start_timing();
      logic [31:0] value = '0;
      time_commits = 1;
      base_gen = generation;
      bus.rd(A_COMMIT_COUNT, value);
      commits_accepted = longint'(value);
      bus.rd(A_HIST + 20'h00C, value);
      frozen_base = int'(value[15:0]);
    endtask

    task automatic wait_barrier();
      logic [31:0] status = '0;
      for (int i = 0; i < 2000; i++) begin
        bus.rd(A_COMMIT_STATUS, status);
        if (!status[0] && !status[3]) begin
          barriers.push_back('{commit_start, $realtime});
          return;
        end
        repeat (20) @(posedge clk_core);
      end
      fail("commit barrier did not complete");
    endtask

    // Probe rule, tick and order rules for the mixed run, and the maps:
    // stream s to histogram s mod 4 and ring 0
    task automatic configure();
      logic [159:0] mask = '0;
      logic [159:0] value = '0;
      logic [ 31:0] status = '0;
      mask[111:96]  = '1;
      value[111:96] = 16'h88B5;
      set_rule(0, value, mask, int'(ROLE_PROBE), 0, 0);
      mask = '0;
      value = '0;
      mask[95:80] = '1;
      mask[119:112] = '1;
      value[119:112] = 8'd17;
      value[95:80] = 16'd30002;
      set_rule(1, value, mask, int'(ROLE_TICK), 2, 1);
      value[119:112] = 8'd6;
      value[95:80]   = 16'd9002;
      set_rule(2, value, mask, int'(ROLE_ORDER), 2, 2);
      bus.wr(A_CLS + 20'hC000 + 20'h40, {20'd0, 4'd4, 1'b0, 7'd4});
      bus.wr(A_CLS + 20'hC004 + 20'h40, 32'hFFFF_FFFF);
      bus.wr(A_CLS + 20'hC000 + 20'h80, {20'd0, 4'd4, 1'b0, 7'd2});
      bus.wr(A_CLS + 20'hC004 + 20'h80, 32'hFFFF_FFFF);
      bus.wr(A_CORR + 20'h8000 + 20'h8, {14'd0, 1'b0, 1'b1, 1'b0, 15'd156});
      // Router sources 16 + s exist only for the build's probe streams
      bus.rd(A_PCHK + C_STATUS, status);
      for (int s = 0; s < int'(status[23:16]); s++)
        bus.wr(A_ROUTER + R_MAP + 20'(4 * (16 + s)), {
               7'd0, 1'b1, 6'd0, 2'd0, 7'd0, 1'b1, 3'd0, 5'(s % HISTS)});
      for (int h = 0; h < HISTS; h++) begin
        bus.wr(A_HIST + 20'h8000 + 20'(8 * h), {19'd0, 5'd0, 7'd0, 1'b1});
        bus.wr(A_HIST + 20'h8004 + 20'(8 * h), 32'd0);
      end
      bus.wr(A_ROUTER + R_THRESHOLD, 32'h8000_0000);
      commit();
      wait_barrier();
    endtask

    task automatic bring_up();
      logic [31:0] value = '0;
      logic [ 1:0] resp = '0;
      reset_all();
      bus.read(A_PGEN + G_STATUS, value, resp);
      if (resp != RESP_OKAY) begin
        fail($sformatf("probe generator block answers %0d, it is not in the top level", resp));
        finish();
      end
      bus.read(A_PCHK + C_STATUS, value, resp);
      if (resp != RESP_OKAY) begin
        fail($sformatf("probe checker block answers %0d, it is not in the top level", resp));
        finish();
      end
      bus.read(A_DMA + D_STATUS, value, resp);
      dma_present = resp == RESP_OKAY;
      if (!dma_present)
        $display("record DMA absent: samples are checked through the histograms only");
      wait_ready();
      configure();
      wait_locked();
      if (dma_present) begin
        bus.wr(A_DMA + D_RING + D_SIZE, 32'd13);
        bus.wr(A_DMA + D_RING + D_BASE_LO, 32'h0);
        bus.wr(A_DMA + D_RING + D_BASE_HI, 32'h20);
        bus.wr(A_DMA + D_RING + D_FLUSH, 32'd64);
        bus.wr(A_DMA + D_RING + D_ENABLE, 32'h1);
      end
    endtask

    // --------------------------------------------------------------------------
    // Links
    // --------------------------------------------------------------------------

    // Lane of port tx sends stream s to port rx through the cross-connect
    task automatic link(int s, int tx, int rx, int kind, int length, int interval, real delay);
      links[s] = '{1, tx, rx, kind, length, interval, delay};
      xc.connect(tx, rx, delay);
      pcs[rx].idle_check = 0;
      tx_model[s] = new(tx, s, length, kind);
      tx_model[s].restart();
      lane_model[rx] = new(kind);
      if (length > max_length[rx]) begin
        bus.wr(A_PORT + 20'(rx * 'h400) + 20'h8, 32'd9216);
        max_length[rx] = 9216;
      end
      bus.wr(A_PCHK + C_STREAM + 20'(4 * s), {22'd0, 2'(kind_code(kind)), 1'b0, 3'(rx), 3'd0, 1'b1
             });
      lane_write(s, 1'b0);
    endtask

    task automatic lane_write(int s, bit enable);
      logic [19:0] base = A_PGEN + G_LANE + 20'(links[s].port * 'h20);
      bus.wr(base, {21'd0, 3'(s), 2'd0, 2'(kind_code(links[s].kind)), 3'd0, enable});
      bus.wr(base + 4, 32'(links[s].interval));
      bus.wr(base + 8, 32'(links[s].length));
      bus.wr(base + 20'hC, 32'h0200_0000 + 32'(s));
      bus.wr(base + 20'h10, 32'h0000_0200);
      bus.wr(base + 20'h14, 32'h0300_0000 + 32'(links[s].port));
      bus.wr(base + 20'h18, 32'h0000_0200);
    endtask

    task automatic start_lanes();
      for (int s = 0; s < NP; s++) if (links[s].enable) lane_write(s, 1'b1);
      commit();
      wait_barrier();
    endtask

    task automatic stop_lanes();
      for (int s = 0; s < NP; s++) if (links[s].enable) lane_write(s, 1'b0);
      commit();
      wait_barrier();
      repeat (4000) @(posedge clk_core);
    endtask

    task automatic run_for(real ns);
      repeat (int'(ns / CORE_PERIOD)) @(posedge clk_core);
    endtask

    // --------------------------------------------------------------------------
    // Model of the received frames
    // --------------------------------------------------------------------------

    function automatic bit is_unsure(int port, realtime t);
      foreach (unsure[i])
      if (unsure[i].port == port && t >= unsure[i].start && t <= unsure[i].stop) return 1;
      return 0;
    endfunction

    function automatic bit is_relocking(int port, realtime t);
      foreach (relocking[i])
      if (relocking[i].port == port && t >= relocking[i].start && t <= relocking[i].stop) return 1;
      return 0;
    endfunction

    // A port reset unlocks the replica of that port until its STATUS reads
    // locked again, which takes tens of microseconds of time samples
    task automatic wait_relock(int port, realtime reset_time);
      logic [31:0] value = '0;
      for (int i = 0; i < 400; i++) begin
        bus.rd(A_PORT + 20'(port * 'h400) + 20'h4, value);
        if (value[0]) break;
        repeat (100) @(posedge clk_core);
      end
      if (!value[0]) fail($sformatf("port %0d replica did not lock again after its reset", port));
      relocking.push_back('{port, reset_time, $realtime});
      $display("port %0d replica locked %0.1f ns after its reset", port, $realtime - reset_time);
    endtask

    function automatic bit good_frame(gsb_wire_frame w);
      int          n = w.data.size();
      logic [31:0] fcs;
      if (n < 64 || n > max_length[w.dest] || w.code_error || w.bad_preamble) return 0;
      fcs = crc32(w.data, n - 4);
      return fcs == {w.data[n-1], w.data[n-2], w.data[n-3], w.data[n-4]};
    endfunction

    // Runs the checker models over every frame each port received
    function automatic void model_receive();
      for (int q = 0; q < NP; q++) begin
        gsb_wire_frame list[$];
        foreach (xc.delivered[q][i])
        if (xc.delivered[q][i].rx.sent) list.push_back(xc.delivered[q][i]);
        list.sort(w) with (w.rx.sof_edge);
        foreach (list[i]) begin
          gsb_wire_frame   w = list[i];
          gsb_probe_fields h;
          int              s;
          bit              good;
          bit              bound;
          int              early;
          int              late;
          real             on_wire;
          foreach (rx_resets[r])
          if (rx_resets[r].port == q && lane_model[q] != null && rx_resets[r].start <= w.rx.sof_edge &&
              (i == 0 || rx_resets[r].start > list[i-1].rx.sof_edge))
            lane_model[q].cut();
          if (w.data.size() < 20) continue;
          h    = new(w.data);
          s    = h.stream();
          good = good_frame(w);
          if (is_unsure(q, w.rx.sof_edge)) begin
            $display("port %0d: probe seq %0d near a reset left out of the model", q, h.seq);
            slack_frames[q]++;
            slack_bits[q] += 8 * (w.data.size() - 36);
            continue;
          end
          if (lane_model[q] != null && !apply_settings(lane_model[q], w, q))
            fail($sformatf("port %0d: frame %0d of port %0d meets a lock setting not yet placed", q,
                           w.index, w.source));
          frame_gens(rx_start(w, q), early, late);
          if (early != late) near_frames++;
          bound = links[s].enable && links[s].dest == q && !stream_off(late, s);
          if (links[s].enable && links[s].dest == q && stream_off(early, s) != stream_off(late, s))
            fail($sformatf(
                 "port %0d: frame %0d of port %0d starts within %0.1f ns of the commit that changes its stream",
                 q,
                 w.index,
                 w.source,
                 TC_MARGIN
                 ));
          if (lane_model[q] != null) begin
            lane_model[q].take_frame(w.data, bound, w.code_error);
            note_lock(q, w);
          end
          if (!bound) continue;
          seq_model[s].take(h.seq, good);
          check_start(w, (i == 0) ? null : list[i-1]);
          if (!good) continue;
          on_wire = (real'(w.rx.sof_edge) + real'(w.rx.lane) * port_period[q] / 8.0 - w.sof_time) *
              U_RATE;
          if (w.displaced) displaced[s]++;
          if (samples[s] == 0 || on_wire < lat_min[s]) lat_min[s] = on_wire;
          if (samples[s] == 0 || on_wire > lat_max[s]) lat_max[s] = on_wire;
          samples[s]++;
          sample_gens.push_back('{s, early, late});
        end
      end
    endfunction

    // The assembler may wait while a word of the frame is in the record
    // FIFO, from LOCK_CYCLES before a barrier until its backlog has drained
    function automatic bit near_barrier(realtime t);
      foreach (barriers[i])
      if (t >= barriers[i].start - LOCK_CYCLES * CORE_PERIOD &&
          t <= barriers[i].stop + BACKLOG_CYCLES * CORE_PERIOD)
        return 1;
      return 0;
    endfunction

    function automatic bit in_pending(realtime t);
      foreach (pending_spans[i])
      if (t >= pending_spans[i].start && t <= pending_spans[i].stop) return 1;
      return 0;
    endfunction

    // --------------------------------------------------------------------------
    // Generations
    // --------------------------------------------------------------------------

    // Generations of a frame received at t, taken a margin before and after
    // it. They differ only near a commit time.
    function automatic void frame_gens(realtime t, output int early, output int late);
      early = base_gen;
      late  = base_gen;
      foreach (commits[i]) begin
        if (commits[i].t_c_late <= t - TC_MARGIN) early = commits[i].gen;
        if (commits[i].t_c <= t + TC_MARGIN) late = commits[i].gen;
      end
    endfunction

    function automatic bit stream_off(int gen, int s);
      foreach (commits[i]) if (commits[i].gen == gen) return commits[i].streams_off[s];
      return 0;
    endfunction

    function automatic realtime rx_start(gsb_wire_frame w, int port);
      return real'(w.rx.sof_edge) + real'(w.rx.lane) * port_period[port] / 8.0;
    endfunction

    // Each barrier from its COMMIT write to the first COMMIT_STATUS read
    // with neither PENDING nor BARRIER set. It is certainly pending up to
    // the start of the last read before that with either set.
    function automatic void build_barriers();
      foreach (commits[i]) begin
        realtime stop = $realtime;
        realtime sure = commits[i].write_done;
        if (!commits[i].polled) continue;
        foreach (status_reads[k]) begin
          status_read_t r = status_reads[k];
          if (r.start < commits[i].write_done + CORE_PERIOD) continue;
          if (!r.value[0] && !r.value[3]) begin
            stop = r.stop;
            break;
          end
          sure = r.start;
        end
        barriers.push_back('{commits[i].write_done - CORE_PERIOD, stop});
        pending_spans.push_back('{commits[i].write_done, sure});
      end
    endfunction

    // Receive edge of the last valid byte of payload word j. Data byte k is
    // XGMII byte lane + 8 + k of the frame, counted from the word that
    // carries the start character.
    function automatic realtime word_edge(gsb_wire_frame w, int port, int j);
      int last = 39 + 8 * j;
      if (last > w.data.size() - 5) last = w.data.size() - 5;
      return w.rx.sof_edge + real'((w.rx.lane + 8 + last) / 8) * port_period[port];
    endfunction

    function automatic int payload_words(gsb_wire_frame w);
      return (w.data.size() <= 36) ? 0 : (w.data.size() - 36 + 7) / 8;
    endfunction

    // Each lock change of a frame, from the receive edge of the last byte of
    // its deciding word
    function automatic void note_lock(int port, gsb_wire_frame w);
      gsb_prbs_lane_model m = lane_model[port];
      foreach (m.change_word[i]) begin
        realtime     sampled = word_edge(w, port, m.change_word[i]);
        realtime     bound = LOCK_CYCLES * CORE_PERIOD;
        bit          gain = m.change_locked[i];
        lock_event_t e;
        if (near_barrier(sampled)) bound += BARRIER_CYCLES * CORE_PERIOD;
        e = '{
            port,
            sampled,
            sampled + bound,
            longint'(gain),
            longint'(!gain),
            gain,
            w.source,
            w.index,
            m.change_word[i]
        };
        lock_events.push_back(e);
        $display("lane %0d: lock %s at word %0d of frame %0d of port %0d, %0.1f to %0.1f ns%s",
                 port, gain ? "gained" : "lost", e.word, w.index, w.source, e.start, e.stop,
                 in_pending(sampled) ? ", inside a commit barrier" : "");
      end
    endfunction

    // Receive SOF of a cross-connected frame against its source SOF plus the
    // delay. The start may fall up to one receive lane late, and later only
    // for a held or duplicated frame or one queued behind it.
    function automatic void check_start(gsb_wire_frame w, gsb_wire_frame previous);
      real lane_ns = port_period[w.dest] / 8.0;
      real due = ((w.send_time > 0) ? w.send_time : w.sof_time) + xc.delay[w.source];
      real start = real'(w.rx.sof_edge) + real'(w.rx.lane) * lane_ns;
      bit  excused = !check_delay || w.reordered || w.duplicate ||
          (previous != null && (previous.reordered || previous.duplicate || previous.displaced));
      if (!excused && start - due > worst_start_error) worst_start_error = start - due;
      if (start < due - 0.001)
        fail($sformatf(
             "port %0d: frame %0d of port %0d started %0.3f ns before its delay",
             w.dest,
             w.index,
             w.source,
             due - start
             ));
      else if (start > due + lane_ns + 0.001) begin
        if (excused) w.displaced = 1;
        else
          fail($sformatf(
               "port %0d: frame %0d of port %0d started %0.3f ns after its delay",
               w.dest,
               w.index,
               w.source,
               start - due
               ));
      end
    endfunction

    // --------------------------------------------------------------------------
    // Checks
    // --------------------------------------------------------------------------

    task automatic read48(logic [19:0] addr, output longint value);
      logic [31:0] lo = '0;
      logic [31:0] hi = '0;
      bus.rd(addr, lo);
      bus.rd(addr + 4, hi);
      value = longint'({hi, lo});
    endtask

    task automatic compare(string what, logic [19:0] addr, longint model, longint slack = 0);
      longint value;
      read48(addr, value);
      if (value < model - slack || value > model + slack)
        fail($sformatf("%s: %0d, model %0d (slack %0d)", what, value, model, slack));
      else $display("%s: %0d, model %0d", what, value, model);
    endtask

    task automatic check_transmit();
      logic [31:0] value = '0;
      for (int s = 0; s < NP; s++) begin
        if (!links[s].enable) continue;
        foreach (xc.sent[links[s].port][i]) begin
          gsb_wire_frame w = xc.sent[links[s].port][i];
          if (w.code_error) tx_model[s].check_cut(w.data);
          else tx_model[s].check(w.data);
        end
        errors += tx_model[s].errors;
        if (xc.tx_faults[links[s].port] != 0)
          fail($sformatf(
               "port %0d: %0d stray transmit characters", links[s].port, xc.tx_faults[links[s].port]
               ));
        bus.rd(A_PGEN + G_ABANDONED + 20'(links[s].port * 'h10), value);
        if (value != abandoned_model[links[s].port])
          fail($sformatf(
               "lane %0d ABANDONED %0d, model %0d",
               links[s].port,
               value,
               abandoned_model[links[s].port]
               ));
        $display("stream %0d: %0d frames on the on_wire from port %0d", s, tx_model[s].frames,
                 links[s].port);
      end
    endtask

    task automatic check_checker();
      logic [31:0] status = '0;
      bus.rd(A_PCHK + C_STATUS, status);
      for (int s = 0; s < NP; s++) begin
        logic [19:0] base = A_PCHK + C_STREAM_COUNT + 20'(s * 'h40);
        if (!links[s].enable) continue;
        compare($sformatf("stream %0d RECEIVED", s), base + 20'h00, seq_model[s].received,
                slack_frames[links[s].dest]);
        compare($sformatf("stream %0d LOST", s), base + 20'h08, seq_model[s].lost,
                slack_frames[links[s].dest]);
        compare($sformatf("stream %0d DUPLICATE", s), base + 20'h10, seq_model[s].duplicates);
        compare($sformatf("stream %0d REORDERED", s), base + 20'h18, seq_model[s].reordered);
        compare($sformatf("stream %0d LATE", s), base + 20'h20, seq_model[s].late);
        compare($sformatf("stream %0d BAD", s), base + 20'h28, seq_model[s].bad,
                slack_frames[links[s].dest]);
        io_cov.sample_stream(seq_model[s].lost, seq_model[s].duplicates, seq_model[s].reordered,
                             seq_model[s].late);
      end
      for (int q = 0; q < NP; q++) begin
        logic [19:0] base = A_PCHK + C_LANE_COUNT + 20'(q * 'h40);
        gsb_prbs_lane_model m = lane_model[q];
        if (m == null) continue;
        compare($sformatf("lane %0d CHECKED_BITS", q), base + 20'h00, m.checked_bits,
                slack_bits[q]);
        compare($sformatf("lane %0d ERROR_BITS", q), base + 20'h08, m.error_bits);
        compare($sformatf("lane %0d UNLOCKED_BITS", q), base + 20'h10, m.unlocked_bits,
                slack_bits[q]);
        compare($sformatf("lane %0d LOCK_GAINS", q), base + 20'h18, m.lock_gains);
        compare($sformatf("lane %0d LOCK_LOSSES", q), base + 20'h20, m.lock_losses);
        compare($sformatf("lane %0d FRAMES", q), base + 20'h28, m.frames, slack_frames[q]);
        compare($sformatf("lane %0d MISROUTED", q), base + 20'h30, m.misrouted);
        compare($sformatf("lane %0d RESEEDS", q), base + 20'h38, m.reseeds);
        if (status[q] != m.locked)
          fail($sformatf("lane %0d LOCKED %0d, model %0d", q, status[q], m.locked));
        io_cov.sample_lane(m.kind, m.lock_gains, m.lock_losses, m.error_bits, m.misrouted);
      end
    endtask

    // Every probe sample reaches its histogram, within 1 ns of the delay
    task automatic check_histograms();
      logic [31:0] status = '0;
      logic [31:0] lo = '0;
      logic [31:0] hi = '0;
      logic [31:0] vmin = '0;
      logic [31:0] vmax = '0;
      bus.wr(A_ROUTER, 32'h2);
      for (int i = 0; i < 4000; i++) begin
        repeat (50) @(posedge clk_core);
        bus.rd(A_HIST, status);
        if (status[1] && status[5] && !status[3]) break;
      end
      if (!(status[1] && status[5])) begin
        fail("frozen bank not ready after the swap");
        return;
      end
      for (int h = 0; h < HISTS; h++) begin
        int  count_model = 0;
        int  count_high = 0;
        int  moved = 0;
        real model_min = 1.0e9;
        real model_max = -1.0e9;
        real delay = -1.0;
        for (int s = h; s < NP; s += HISTS) begin
          if (!links[s].enable || samples[s] == 0) continue;
          count_model += samples[s];
          moved += displaced[s];
          if (lat_min[s] < model_min) model_min = lat_min[s];
          if (lat_max[s] > model_max) model_max = lat_max[s];
          delay = links[s].delay;
        end
        count_high = count_model;

        // Last interval only, from the last map commit
        if (time_commits)
          model_count(h, (map_gens.size() == 0) ? base_gen : map_gens[$], 1 << 30, count_model,
                      count_high);
        bus.rd(A_HIST + 20'h1000 + 20'(h * 'h40), lo);
        bus.rd(A_HIST + 20'h1004 + 20'(h * 'h40), hi);
        if ({hi[15:0], lo} < count_model || {hi[15:0], lo} > count_high)
          fail($sformatf(
               "histogram %0d: count %0d, model %0d to %0d probe samples",
               h,
               {hi[15:0], lo},
               count_model,
               count_high
               ));
        if (count_model == 0) continue;
        bus.rd(A_HIST + 20'h1008 + 20'(h * 'h40), vmin);
        bus.rd(A_HIST + 20'h100C + 20'(h * 'h40), vmax);
        $display(
            "histogram %0d: %0d samples, latency %0.3f to %0.3f ns, on_wire %0.3f to %0.3f ns, delay %0.3f ns",
            h, count_model, real'($signed(vmin)) / 16.0, real'($signed(vmax)) / 16.0, model_min,
            model_max, delay);
        note_error(real'($signed(vmin)) / 16.0, delay, model_min, 1'b1);
        note_error(real'($signed(vmax)) / 16.0, delay, model_max, moved == 0);
      end
    endtask

    // Probe samples of histogram h in generations first to last. The high
    // count adds those whose frame lies near a commit time of the range.
    function automatic void model_count(int h, int first, int last, output int low,
                                        output int high);
      low  = 0;
      high = 0;
      foreach (sample_gens[i]) begin
        sample_gen_t g = sample_gens[i];
        bit          early_in = g.gen_early >= first && g.gen_early <= last;
        bit          late_in = g.gen_late >= first && g.gen_late <= last;
        if (g.stream % HISTS != h) continue;
        if (early_in && late_in) low++;
        if (early_in || late_in) high++;
      end
    endfunction

    // The frozen bank of the interval that the last map commit closed, once
    // its old generations have drained and the scan has finished
    task automatic read_interval();
      logic [31:0] status = '0;
      logic [31:0] frozen = '0;
      logic [31:0] value = '0;
      interval_t   interval;
      int          want = frozen_base + intervals.size() + 1;
      for (int i = 0; i < 2000; i++) begin
        bus.rd(A_HIST, status);
        bus.rd(A_HIST + 20'h00C, frozen);
        if (status[1] && status[5] && !status[3] && int'(frozen[15:0]) == want) break;
        repeat (20) @(posedge clk_core);
      end
      interval.first_gen = (intervals.size() == 0) ? base_gen : intervals[$].last_gen + 1;
      interval.last_gen  = map_gens[intervals.size()] - 1;
      if (!(status[1] && status[5] && !status[3] && int'(frozen[15:0]) == want)) begin
        fail($sformatf("interval %0d never frozen and scanned (FROZEN_INTERVAL %0d)", want,
                       frozen[15:0]));
        for (int h = 0; h < HISTS; h++) interval.count[h] = -1;
        intervals.push_back(interval);
        return;
      end
      for (int h = 0; h < HISTS; h++) begin
        bus.rd(A_HIST + 20'h1000 + 20'(h * 'h40), value);
        interval.count[h] = longint'(value);
        bus.rd(A_HIST + 20'h1004 + 20'(h * 'h40), value);
        interval.count[h] += longint'(value[15:0]) << 32;
        bus.rd(A_HIST + 20'h1008 + 20'(h * 'h40), value);
        interval.low[h] = int'($signed(value));
        bus.rd(A_HIST + 20'h100C + 20'(h * 'h40), value);
        interval.high[h] = int'($signed(value));
      end
      intervals.push_back(interval);
    endtask

    // Every closed interval against the samples of its generations
    function automatic void check_intervals();
      foreach (intervals[i]) begin
        interval_t v = intervals[i];
        for (int h = 0; h < HISTS; h++) begin
          int  low;
          int  high;
          real delay = links[h].delay;
          if (v.count[h] < 0) continue;
          model_count(h, v.first_gen, v.last_gen, low, high);
          if (v.count[h] < low || v.count[h] > high)
            fail($sformatf(
                 "interval of generations %0d to %0d, histogram %0d: count %0d, model %0d to %0d",
                 v.first_gen,
                 v.last_gen,
                 h,
                 v.count[h],
                 low,
                 high
                 ));
          else
            $display("interval of generations %0d to %0d, histogram %0d: %0d samples, model %0d",
                     v.first_gen, v.last_gen, h, v.count[h], low);
          if (v.count[h] == 0) continue;
          if (absolute(real'(v.low[h]) / 16.0 - delay) > 1.0 ||
              absolute(real'(v.high[h]) / 16.0 - delay) > 1.0)
            fail($sformatf(
                 "interval of generations %0d to %0d, histogram %0d: latency %0.3f to %0.3f ns, delay %0.3f ns",
                 v.first_gen,
                 v.last_gen,
                 h,
                 real'(v.low[h]) / 16.0,
                 real'(v.high[h]) / 16.0,
                 delay
                 ));
        end
      end
    endfunction

    // Frames held, duplicated or queued behind those by the cross-connect are
    // checked against their on-wire time only
    function automatic void note_error(real measured, real delay, real on_wire, bit fixed);
      if (absolute(measured - on_wire) > worst_wire_error)
        worst_wire_error = absolute(measured - on_wire);
      if (absolute(measured - on_wire) > 1.0)
        fail($sformatf("probe latency %0.3f ns, %0.3f ns on the on_wire", measured, on_wire));
      if (!check_delay || !fixed) return;
      if (absolute(measured - delay) > worst_error) worst_error = absolute(measured - delay);
      if (absolute(measured - delay) > 1.0)
        fail($sformatf("probe latency %0.3f ns, modeled delay %0.3f ns", measured, delay));
    endfunction

    // Every record of ring 0 against the received frames
    task automatic check_records();
      logic   [31:0] value = '0;
      longint        written;
      int            seen       [string];
      if (!dma_present) return;
      repeat (2000) @(posedge clk_core);
      bus.rd(A_DMA + D_RING + D_WRITE_INDEX, value);
      written = value[20:0];
      for (longint i = 0; i < written; i++) begin
        longint addr = 64'h20_0000_0000 + 32 * i;
        gsb_record rec = new(
            mem.qword(addr), mem.qword(addr + 8), mem.qword(addr + 16), mem.qword(addr + 24)
        );
        int s = rec.source() - 16;
        gsb_wire_frame match = null;
        checked_records++;
        if (s < 0 || s >= NP || !links[s].enable) begin
          fail($sformatf("record %0d from source %0d: %s", i, rec.source(), rec.image()));
          continue;
        end
        foreach (xc.delivered[links[s].dest][k]) begin
          gsb_wire_frame   w = xc.delivered[links[s].dest][k];
          gsb_probe_fields h;
          if (w.data.size() < 20 || !w.rx.sent) continue;
          h = new(w.data);
          if (h.stream() == s && h.seq == rec.seq() && good_frame(
                  w
              ) && !seen.exists(
                  $sformatf("%0d/%0d", s, k)
              )) begin
            seen[$sformatf("%0d/%0d", s, k)] = 1;
            match = w;
            break;
          end
        end
        if (match == null) begin
          fail($sformatf("record %0d matches no good probe frame: %s", i, rec.image()));
          continue;
        end
        if (!rec.probe() || rec.end_port() != links[s].dest || rec.start_port() != 0 ||
            rec.start_tag() != 0 || rec.gen() != rec.start_gen() || rec.step() ||
            !rec.spare_bits_zero())
          fail($sformatf("record %0d fields: %s", i, rec.image()));
        if (time_commits) begin
          int early;
          int late;
          frame_gens(rx_start(match, links[s].dest), early, late);
          if (((int'(rec.gen()) - early) & 255) > late - early)
            fail($sformatf(
                 "record %0d: generation %0d, frame received in generation %0d: %s",
                 i,
                 rec.gen(),
                 late & 255,
                 rec.image()
                 ));
        end
        if (!rec.start_locked() && !is_relocking(links[s].port, match.sof_time))
          fail($sformatf("record %0d: transmit replica unlocked: %s", i, rec.image()));
        if (!rec.end_locked() && !is_relocking(
                links[s].dest,
                real'(match.rx.sof_edge) + real'(match.rx.lane) * port_period[links[s].dest] / 8.0
            ))
          fail($sformatf("record %0d: receive replica unlocked: %s", i, rec.image()));
        note_error(real'(rec.latency()) / 16.0, links[s].delay,
                   (real'(match.rx.sof_edge) + real'(match.rx.lane) * port_period[links[s].dest] /
                    8.0 - match.sof_time) * U_RATE,
                   !match.displaced);
      end
      $display("%0d DMA records checked", written);
    endtask

    // --------------------------------------------------------------------------
    // Probe events
    // --------------------------------------------------------------------------

    task automatic read_probe(string label, probe_expect_e want, bit lanes,
                              output logic [31:0] value);
      realtime start = $realtime;
      bus.rd(lanes ? A_PCHK + C_STATUS : A_IRQ_STATUS, value);
      probe_reads.push_back('{label, want, lanes, start, $realtime, value, irq_clears.size() - 1});
    endtask

    // IRQ_STATUS, then the LOCKED bits, then irq
    task automatic probe_point(string label, probe_expect_e want);
      logic [31:0] status = '0;
      logic [31:0] lanes = '0;
      read_probe(label, want, 1'b0, status);
      read_probe(label, want, 1'b1, lanes);
      $display("%s: PROBE_EVENT %0d, LOCKED 0x%02h", label, status[PROBE_EVENT], lanes[7:0]);
      sample_pin(label);
    endtask

    task automatic sample_pin(string label);
      repeat (IRQ_CYCLES) @(posedge clk_core);
      pin_samples.push_back('{label, $realtime, irq, irq_enabled, irq_clears.size() - 1});
    endtask

    task automatic clear_probe_event(string label);
      realtime start = $realtime;
      bus.wr(A_IRQ_STATUS, 32'(1) << PROBE_EVENT);
      irq_clears.push_back('{start, $realtime});
      sample_pin(label);
    endtask

    task automatic enable_probe_event(string label, bit enable);
      realtime start = $realtime;
      bus.wr(A_IRQ_ENABLE, 32'(enable) << PROBE_EVENT);
      enable_writes.push_back('{start, $realtime, enable});
      irq_enabled = enable;
      sample_pin(label);
    endtask

    // No probe frame on any link, and the lock changes of the last one past
    // their bound, so that the next payload word at a lane is of a frame
    // that starts after now
    function automatic bit quiet();
      for (int s = 0; s < NP; s++) begin
        gsb_wire_frame last;
        if (!links[s].enable || xc.delivered[links[s].dest].size() == 0) continue;
        last = xc.delivered[links[s].dest][$];
        if (!last.rx.sent || last.rx.eof_time == 0 ||
            $realtime <= last.rx.eof_time + LOCK_CYCLES * CORE_PERIOD)
          return 0;
      end
      return 1;
    endfunction

    // STATUS and IRQ_STATUS in turn for the given time or until the links
    // are quiet. PROBE_EVENT is cleared once the bound of the change that
    // set it has passed. A change that sets it lies no later than the read
    // that shows it, so the clear then cannot fall inside its bound.
    task automatic poll_for(real ns, bit until_quiet = 0);
      realtime     stop = $realtime + ns;
      realtime     start;
      logic [31:0] value = '0;
      while ($realtime < stop && !poll_stop) begin
        start = $realtime;
        read_probe("poll", EXPECT_NONE, 1'b1, value);
        if (watch_commits) read_commit_status(value);
        read_probe("poll", EXPECT_NONE, 1'b0, value);
        if (value[PROBE_EVENT] && clear_due < 0) clear_due = $realtime + LOCK_CYCLES * CORE_PERIOD;
        if (clear_due >= 0 && $realtime > clear_due) begin
          realtime clear = $realtime;
          bus.wr(A_IRQ_STATUS, 32'(1) << PROBE_EVENT);
          irq_clears.push_back('{clear, $realtime});
          clear_due = -1.0;
        end
        if ($realtime - start > poll_gap) poll_gap = $realtime - start;
        if (until_quiet && quiet()) return;
      end
      if (until_quiet) fail($sformatf("the links were never quiet for %0.1f ns", ns));
    endtask

    // Lock settings for the lanes, written between frames. A lock run or
    // window in progress would meet the new settings in mid-count, so the
    // scenario then drops a frame of each link to start a new chain.
    task automatic set_lock(int run_words, int window_words, int error_bits);
      realtime start = $realtime;
      bus.wr(A_PCHK + C_LOCK_RUN, 32'(run_words));
      bus.wr(A_PCHK + C_LOCK_WINDOW, 32'(window_words));
      bus.wr(A_PCHK + C_LOCK_THRESHOLD, 32'(error_bits));
      lock_settings.push_back('{start, $realtime, run_words, window_words, error_bits, 1'b0});
      $display("lock settings: LOCK_RUN %0d, LOCK_WINDOW %0d, LOCK_THRESHOLD %0d", run_words,
               window_words, error_bits);
      if ($realtime > start + 150.0) fail("lock settings took longer than the quiet link allows");
    endtask

    task automatic find_frame(int source, int index, output gsb_wire_frame frame);
      int port = xc.dest[source];
      frame = null;
      while (frame == null || !frame.rx.sent) begin
        @(posedge clk_core);
        if (frame == null)
          foreach (xc.delivered[port][i])
          if (xc.delivered[port][i].source == source && xc.delivered[port][i].index == index)
            frame = xc.delivered[port][i];
      end
    endtask

    // Returns once the frame is past its lock change tolerance
    task automatic wait_past(int source, int index);
      gsb_wire_frame frame;
      find_frame(source, index, frame);
      while (frame.rx.eof_time == 0 || $realtime <= frame.rx.eof_time + LOCK_CYCLES * CORE_PERIOD)
        @(posedge clk_core);
    endtask

    // Reads STATUS and IRQ_STATUS in turn from the receive SOF of a frame
    // until both show the lock change that the frame brings to its lane.
    // Each change must show in the other register IRQ_CYCLES later.
    task automatic watch_lock(string label, int source, int index, bit gain);
      int            port = xc.dest[source];
      int            first = probe_reads.size();
      gsb_wire_frame frame;
      logic   [31:0] value = '0;
      realtime       lanes_seen = -1.0;
      realtime       event_seen = -1.0;
      realtime       settle = 3 * IRQ_CYCLES * CORE_PERIOD;
      realtime       margin = IRQ_CYCLES * CORE_PERIOD;
      find_frame(source, index, frame);
      forever begin
        read_probe(label, EXPECT_NONE, 1'b1, value);
        if (lanes_seen < 0 && value[port] == gain) lanes_seen = $realtime;
        read_probe(label, EXPECT_NONE, 1'b0, value);
        if (event_seen < 0 && value[PROBE_EVENT]) event_seen = $realtime;
        if (lanes_seen >= 0 && event_seen >= 0 && $realtime > lanes_seen + settle &&
            $realtime > event_seen + settle)
          break;
        if (frame.rx.eof_time != 0 && $realtime > frame.rx.eof_time + LOCK_CYCLES * CORE_PERIOD)
          break;
      end

      if (lanes_seen < 0)
        fail($sformatf("%s: lane %0d LOCKED never read %0d", label, port, gain));
      if (event_seen < 0) fail($sformatf("%s: PROBE_EVENT never read set", label));
      for (int i = first; i < probe_reads.size(); i++) begin
        probe_read_t r = probe_reads[i];
        if (r.lanes && event_seen >= 0 && r.start >= event_seen + margin && r.value[port] != gain)
          fail($sformatf(
               "%s: LOCKED of lane %0d still %0d at %0.1f ns, PROBE_EVENT set by %0.1f ns",
               label,
               port,
               r.value[port],
               r.start,
               event_seen
               ));
        if (!r.lanes && lanes_seen >= 0 && r.start >= lanes_seen + margin &&
            !r.value[PROBE_EVENT])
          fail($sformatf(
               "%s: PROBE_EVENT clear at %0.1f ns, lane %0d LOCKED changed by %0.1f ns",
               label,
               r.start,
               port,
               lanes_seen
               ));
      end
      $display("%s: lane %0d LOCKED read %0d by %0.1f ns and PROBE_EVENT set by %0.1f ns %s",
               label, port, gain, lanes_seen - frame.rx.sof_edge, event_seen - frame.rx.sof_edge,
               "after the frame's receive SOF");
    endtask

    // PROBE_EVENT of the model between the clear before an access and the
    // access: 1 or 0 when certain, -1 when a lock change may fall either side
    function automatic int predicted_event(int clear_index, realtime start, realtime stop,
                                           output longint gains, output longint losses);
      realtime from_start = (clear_index < 0) ? 0.0 : irq_clears[clear_index].start;
      realtime from_stop = (clear_index < 0) ? 0.0 : irq_clears[clear_index].stop;
      bit      certain = 0;
      bit      possible = 0;
      gains  = 0;
      losses = 0;
      foreach (lock_events[i]) begin
        lock_event_t e = lock_events[i];
        if (e.stop > from_start && e.start < stop) begin
          possible = 1;
          gains += e.gains;
          losses += e.losses;
        end
        if (e.start > from_stop && e.stop < start) certain = 1;
      end
      return certain ? 1 : possible ? -1 : 0;
    endfunction

    // LOCKED of a lane in the model, -1 while a lock change may be under way
    function automatic int predicted_lock(int port, realtime start, realtime stop);
      int state = 0;
      foreach (lock_events[i]) begin
        if (lock_events[i].port != port) continue;
        if (lock_events[i].start < stop && lock_events[i].stop > start) return -1;
        if (lock_events[i].stop <= start) state = int'(lock_events[i].locked);
      end
      return state;
    endfunction

    function automatic string expect_name(probe_expect_e want);
      case (want)
        EXPECT_QUIET: return "no lock change";
        EXPECT_GAIN:  return "lock gains only";
        EXPECT_LOSS:  return "lock losses only";
        EXPECT_BOTH:  return "losses and gains";
        default:      return "any";
      endcase
    endfunction

    // irq of the model at time t: 1 or 0 when certain, -1 near a clear, an
    // enable write or a lock change
    function automatic int pin_model(realtime t);
      realtime lag = IRQ_CYCLES * CORE_PERIOD;
      int      enable = 0;
      int      clear = -1;
      bit      certain = 0;
      bit      possible = 0;
      foreach (enable_writes[i]) begin
        if (enable_writes[i].start > t) break;
        if (t < enable_writes[i].stop + lag && enable_writes[i].enable != enable[0]) return -1;
        enable = enable_writes[i].enable;
      end
      if (enable == 0) return 0;
      foreach (irq_clears[i]) if (irq_clears[i].start <= t) clear = i;
      if (clear >= 0 && t < irq_clears[clear].stop + lag) return -1;
      foreach (lock_events[i]) begin
        lock_event_t e = lock_events[i];
        if ((clear < 0 || e.stop > irq_clears[clear].start) && e.start < t) possible = 1;
        if ((clear < 0 || e.start > irq_clears[clear].stop) && e.stop <= t) certain = 1;
      end
      return certain ? 1 : possible ? -1 : 0;
    endfunction

    function automatic bit pin_at(realtime t);
      bit value = 0;
      foreach (irq_changes[i]) begin
        if (irq_changes[i].at > t) break;
        value = irq_changes[i].value;
      end
      return value;
    endfunction

    // irq over the whole run, checked once between every two neighbouring
    // instants at which the pin or the model may change
    function automatic void check_pin_trace(realtime stop);
      realtime bounds[$];
      int      checks = 0;
      realtime lag = IRQ_CYCLES * CORE_PERIOD;
      bounds.push_back(pin_from);
      bounds.push_back(stop);
      foreach (lock_events[i]) begin
        bounds.push_back(lock_events[i].start);
        bounds.push_back(lock_events[i].stop);
      end
      foreach (irq_clears[i]) begin
        bounds.push_back(irq_clears[i].start);
        bounds.push_back(irq_clears[i].stop + lag);
      end
      foreach (enable_writes[i]) begin
        bounds.push_back(enable_writes[i].start);
        bounds.push_back(enable_writes[i].stop + lag);
      end
      foreach (irq_changes[i]) bounds.push_back(irq_changes[i].at);
      bounds.sort();
      for (int i = 0; i + 1 < bounds.size(); i++) begin
        realtime t = (bounds[i] + bounds[i+1]) / 2.0;
        int      model;
        if (bounds[i+1] - bounds[i] < 0.01 || t < pin_from || t > stop) continue;
        model = pin_model(t);
        if (model < 0) continue;
        checks++;
        if (pin_at(t) != model[0])
          fail($sformatf(
               "irq %0d from %0.1f to %0.1f ns, model %0d", pin_at(t), bounds[i], bounds[i+1], model
               ));
      end
      $display("irq trace: %0d changes, %0d intervals checked", irq_changes.size(), checks);
    endfunction

    // Reads of one register that end before a lock change may show it and
    // start after it must show it, each within one poll of its bound
    function automatic bit bracketed(lock_event_t e, bit lanes);
      bit ahead = 0;
      bit behind = 0;
      foreach (probe_reads[i]) begin
        probe_read_t r = probe_reads[i];
        if (r.lanes != lanes) continue;
        if (r.stop <= e.start && r.stop > e.start - poll_gap) ahead = 1;
        if (r.start >= e.stop && r.start < e.stop + poll_gap) behind = 1;
      end
      return ahead && behind;
    endfunction

    // Once either register shows a lock change, the other must show it from
    // IRQ_CYCLES later. Reads after a clear of PROBE_EVENT are left out.
    function automatic bit check_pair(lock_event_t e);
      realtime lanes_seen = -1.0;
      realtime event_seen = -1.0;
      bit      event_clear = 0;
      realtime from = e.start - poll_gap;
      realtime to = e.stop + poll_gap;
      realtime margin = IRQ_CYCLES * CORE_PERIOD;
      foreach (irq_clears[i])
      if (irq_clears[i].stop > e.start) begin
        if (irq_clears[i].start < to) to = irq_clears[i].start;
        break;
      end
      foreach (probe_reads[i]) begin
        probe_read_t r = probe_reads[i];
        if (r.stop <= from || r.start >= to) continue;
        if (r.lanes) begin
          if (lanes_seen < 0 && r.stop > e.start && r.value[e.port] == e.locked) lanes_seen = r.stop;
          if (lanes_seen < 0 && r.value[e.port] != e.locked && r.start - e.start > slowest_old)
            slowest_old = r.start - e.start;
        end else if (!r.value[PROBE_EVENT]) begin
          if (event_seen < 0) event_clear = 1;
        end else if (event_clear && event_seen < 0 && r.stop > e.start) event_seen = r.stop;
      end
      if (lanes_seen < 0 || event_seen < 0) return 0;
      if (lanes_seen - e.start > slowest_new) slowest_new = lanes_seen - e.start;
      foreach (probe_reads[i]) begin
        probe_read_t r = probe_reads[i];
        if (r.start >= to) break;
        if (r.lanes && r.start >= event_seen + margin && r.value[e.port] != e.locked)
          fail($sformatf(
               "lane %0d: LOCKED %0d at %0.1f ns, PROBE_EVENT set by %0.1f ns",
               e.port,
               r.value[e.port],
               r.start,
               event_seen
               ));
        if (!r.lanes && r.start >= lanes_seen + margin && !r.value[PROBE_EVENT])
          fail($sformatf(
               "PROBE_EVENT clear at %0.1f ns, lane %0d LOCKED changed by %0.1f ns",
               r.start,
               e.port,
               lanes_seen
               ));
      end
      return 1;
    endfunction

    // Every lock change that no other change of its lane comes near is seen
    // in LOCKED right after its bound, and in PROBE_EVENT when no change of
    // another lane comes near either
    function automatic void check_brackets();
      int      lanes_seen = 0;
      int      events_seen = 0;
      int      pairs = 0;
      realtime near = poll_gap;
      foreach (lock_events[i]) begin
        bit alone = 1;
        bit alone_all = 1;
        foreach (lock_events[k]) begin
          if (k == i || lock_events[k].start > lock_events[i].stop + near ||
              lock_events[k].stop < lock_events[i].start - near)
            continue;
          alone_all = 0;
          if (lock_events[k].port == lock_events[i].port) alone = 0;
        end
        if (alone && !bracketed(lock_events[i], 1'b1))
          fail($sformatf(
               "lane %0d: lock change at %0.1f ns not read in LOCKED within a poll of its bound",
               lock_events[i].port,
               lock_events[i].start
               ));
        lanes_seen += int'(alone);
        if (alone_all && bracketed(lock_events[i], 1'b0)) events_seen++;
        if (alone_all) pairs += int'(check_pair(lock_events[i]));
      end
      $display(
          "%0d lock changes, %0d read in LOCKED and %0d in PROBE_EVENT on both sides, poll %0.1f ns",
          lock_events.size(), lanes_seen, events_seen, poll_gap);
      $display("%0d lock changes with LOCKED and PROBE_EVENT held within %0d cycles of each other",
               pairs, IRQ_CYCLES);
      $display("LOCKED read unchanged up to %0.1f and changed by %0.1f core cycles after a word",
               slowest_old / CORE_PERIOD, slowest_new / CORE_PERIOD);
      if (pairs == 0) fail("no lock change was seen in both registers");
    endfunction

    // Every read and irq sample against the lock changes of the model
    function automatic void check_probe_events();
      int event_checks = 0;
      int lock_checks = 0;
      int pin_checks = 0;
      foreach (probe_reads[i]) begin
        probe_read_t r = probe_reads[i];
        longint      gains;
        longint      losses;
        int          model;
        bit          premise;
        if (r.lanes) begin
          for (int q = 0; q < NP; q++) begin
            model = predicted_lock(q, r.start, r.stop);
            if (model < 0) begin
              if (r.want != EXPECT_NONE)
                fail($sformatf("%s: lane %0d may change lock during the read", r.label, q));
              continue;
            end
            lock_checks++;
            if (r.value[q] != model[0])
              fail($sformatf(
                   "%s: lane %0d LOCKED %0d at %0.1f ns, model %0d",
                   r.label,
                   q,
                   r.value[q],
                   r.start,
                   model
                   ));
          end
          continue;
        end

        model = predicted_event(r.clear_index, r.start, r.stop, gains, losses);
        case (r.want)
          EXPECT_QUIET: premise = model == 0;
          EXPECT_GAIN:  premise = model == 1 && losses == 0;
          EXPECT_LOSS:  premise = model == 1 && gains == 0;
          EXPECT_BOTH:  premise = model == 1 && gains > 0 && losses > 0;
          default:      premise = 1;
        endcase
        if (!premise)
          fail($sformatf(
               "%s: the model has %0d gains and %0d losses since the last clear%s, not %s",
               r.label,
               gains,
               losses,
               (model < 0) ? " near the read" : "",
               expect_name(
                   r.want
               )
               ));
        if (model < 0) continue;
        event_checks++;
        if (r.value[PROBE_EVENT] != model[0])
          fail($sformatf(
               "%s: PROBE_EVENT %0d at %0.1f ns, model %0d (%0d gains, %0d losses since the clear)",
               r.label,
               r.value[PROBE_EVENT],
               r.start,
               model,
               gains,
               losses
               ));
      end

      foreach (pin_samples[i]) begin
        pin_sample_t s = pin_samples[i];
        longint      gains;
        longint      losses;
        int          model;
        model = predicted_event(s.clear_index, s.at, s.at, gains, losses);
        if (model < 0) begin
          fail($sformatf("%s: a lock change may fall on the irq sample", s.label));
          continue;
        end
        pin_checks++;
        if (s.irq != (model[0] && s.enable))
          fail($sformatf(
               "%s: irq %0d at %0.1f ns, PROBE_EVENT %0d in the model and enable %0d",
               s.label,
               s.irq,
               s.at,
               model,
               s.enable
               ));
      end
      $display("%0d lock changes in the model: %0d PROBE_EVENT, %0d LOCKED and %0d irq checks",
               lock_events.size(), event_checks, lock_checks, pin_checks);
    endfunction

    task automatic finish();
      if (mem.violations != 0) fail($sformatf("%0d AXI4 rule violations", mem.violations));
      if (bus.errors != 0)
        fail($sformatf("%0d AXI4-Lite accesses with an error response", bus.errors));
      for (int p = 0; p < NP; p++)
        if (pcs[p].underruns != 0)
          fail($sformatf(
               "port %0d: cross-connect ran out of bytes %0d times inside a frame",
               p,
               pcs[p].underruns
               ));
      $display("latest cross-connect start: %0.3f ns after the programmed delay",
               worst_start_error);
      $display(
          "worst probe latency error: %0.3f ns against the modeled delay, %0.3f ns against the on_wire",
          worst_error, worst_wire_error);
      if (errors == 0) $display("TEST PASSED");
      else $fatal(1, "TEST FAILED: %0d errors", errors);
      $finish;
    endtask

    task automatic check_all();
      stop_lanes();
      model_receive();
      check_transmit();
      check_checker();
      check_histograms();
      check_records();
    endtask

    // --------------------------------------------------------------------------
    // Scenarios
    // --------------------------------------------------------------------------

    // Ports 0 (+100 ppm) and 1 (-100 ppm) both ways, 2 and 3 both ways
    task automatic scenario_latency();
      bring_up();
      link(0, 0, 1, 31, 64, 200, 150.0);
      link(1, 1, 0, 23, 128, 230, 150.0);
      link(2, 2, 3, 15, 100, 260, 1000.0);
      link(3, 3, 2, 7, 1500, 1500, 37.5);
      start_lanes();
      run_for(60000.0);
      check_all();
    endtask

    // Single errors, a random rate, then a burst that breaks lock
    task automatic scenario_bit_errors();
      int positions[$];
      int frame;
      bring_up();
      link(0, 0, 1, 31, 1500, 1600, 200.0);
      link(1, 1, 0, 15, 256, 300, 200.0);
      pin_from = $realtime;
      probe_point("before the probes", EXPECT_QUIET);
      start_lanes();
      run_for(8000.0);

      // First lock of both lanes with irq masked, then enabled and cleared
      probe_point("first lock", EXPECT_GAIN);
      enable_probe_event("enabled after the first lock", 1'b1);
      clear_probe_event("cleared after the first lock");
      probe_point("cleared after the first lock", EXPECT_QUIET);

      xc.plan_errors(0, 0, '{gsb_xconnect::payload_bit(5, 3)});
      xc.plan_errors(0, 1, '{gsb_xconnect::payload_bit(0, 63), gsb_xconnect::payload_bit(17, 0)});
      xc.plan_errors(1, 0, '{gsb_xconnect::payload_bit(2, 40)});
      run_for(10000.0);
      probe_point("single errors", EXPECT_QUIET);

      positions.delete();
      for (int b = 0; b < 20; b++) positions.push_back(gsb_xconnect::payload_bit(40, b));
      xc.plan_errors(0, 0, positions);
      positions.delete();
      for (int b = 0; b < 12; b++) positions.push_back(gsb_xconnect::payload_bit(10 + b, 7));
      xc.plan_errors(1, 0, positions);
      run_for(10000.0);
      probe_point("bursts", EXPECT_BOTH);
      clear_probe_event("cleared after the bursts");
      probe_point("cleared after the bursts", EXPECT_QUIET);

      // Burst in word 178 of 183, so lane 1 relocks in the next frame of
      // the stream, 3.3 us later
      frame = xc.tx_frames[0] + 1;
      positions.delete();
      for (int b = 0; b < 20; b++) positions.push_back(gsb_xconnect::payload_bit(178, b));
      xc.plan_errors(0, 1, positions);
      watch_lock("loss", 0, frame, 1'b0);
      wait_past(0, frame);
      probe_point("after the loss", EXPECT_LOSS);
      enable_probe_event("masked while unlocked", 1'b0);
      enable_probe_event("enabled while unlocked", 1'b1);
      clear_probe_event("cleared while unlocked");
      probe_point("cleared while unlocked", EXPECT_QUIET);
      watch_lock("relock", 0, frame + 1, 1'b1);
      wait_past(0, frame + 1);
      probe_point("after the relock", EXPECT_GAIN);
      clear_probe_event("cleared after the relock");
      probe_point("cleared after the relock", EXPECT_QUIET);

      xc.bit_rate[1] = 2.0e-5;
      run_for(20000.0);
      xc.bit_rate[1] = 0.0;
      run_for(10000.0);
      for (int i = 0; i < 8; i++) begin
        bit_error_item item = new();
        int            source = i % 2;
        item.full_words = (links[source].length - 36) / 8;
        if (!item.randomize()) fail("bit error item did not randomize");
        xc.plan_errors(source, int'(item.ahead),
                       '{gsb_xconnect::payload_bit(int'(item.word), int'(item.position))});
        run_for(2000.0);
      end
      run_for(4000.0);
      probe_point("random errors", EXPECT_QUIET);
      check_all();
      check_probe_events();
      check_pin_trace($realtime);
      if (lane_model[1].lock_losses == 0 || lane_model[0].lock_losses == 0)
        fail("the error bursts did not break lock in the model");
      $display("bit errors injected: %0d on port 0, %0d on port 1", xc.injected[0], xc.injected[1]);
    endtask

    // Random lock settings in three phases, random links and random bursts
    // of bit errors around the threshold, with LOCKED, PROBE_EVENT and irq
    // followed at every lock change
    task automatic scenario_lock_random();
      lock_link_item links_item = new();
      int            kinds[4] = '{7, 15, 23, 31};
      int            bursts = 0;
      bring_up();
      if (!links_item.randomize()) fail("link item did not randomize");
      link(0, 0, 1, kinds[links_item.code_out], int'(links_item.length_out),
           int'(links_item.length_out) / 2 + 300, 200.0);
      link(1, 1, 0, kinds[links_item.code_back], int'(links_item.length_back),
           int'(links_item.length_back) / 2 + 300, 200.0);
      $display("links: PRBS%0d of %0d bytes from port 0, PRBS%0d of %0d bytes from port 1",
               kinds[links_item.code_out], links_item.length_out, kinds[links_item.code_back],
               links_item.length_back);
      enable_probe_event("enabled", 1'b1);
      pin_from = $realtime;
      for (int phase = 0; phase < 3; phase++) begin
        lock_setting_item setting = new();
        if (!setting.randomize()) fail("lock setting item did not randomize");
        if (phase == 0) begin
          set_lock(int'(setting.run_words), int'(setting.window_words), int'(setting.error_bits));
          start_lanes();
        end else begin
          poll_for(20000.0, 1'b1);
          set_lock(int'(setting.run_words), int'(setting.window_words), int'(setting.error_bits));
          xc.drop_next[0] = 1;
          xc.drop_next[1] = 1;
        end
        poll_for(8000.0);
        for (int i = 0; i < 10; i++) begin
          lock_burst_item item = new();
          int             positions[$];
          item.full_out  = (links[0].length - 36) / 8;
          item.full_back = (links[1].length - 36) / 8;
          item.threshold = setting.error_bits;
          if (!item.randomize()) fail("burst item did not randomize");
          item.positions(positions);
          $display("burst %0d: link %0d, %0d ahead, %0d errors in %0d words from %0d over %0d",
                   bursts, item.source, item.ahead, item.errors, item.words, item.first_word,
                   item.span);
          xc.plan_errors(int'(item.source), int'(item.ahead), positions);
          bursts++;
          poll_for(real'(links[item.source].interval) * CORE_PERIOD * real'(item.ahead + 2));
        end
      end
      poll_for(10000.0);
      check_all();
      check_probe_events();
      check_brackets();
      check_pin_trace($realtime);
      for (int q = 0; q < 2; q++)
        if (lane_model[q].lock_losses == 0 || lane_model[q].lock_gains < 2)
          fail($sformatf(
               "lane %0d: the model has %0d losses and %0d gains, too few to follow",
               q,
               lane_model[q].lock_losses,
               lane_model[q].lock_gains
               ));
      $display("%0d bursts, bit errors injected: %0d on port 0, %0d on port 1", bursts,
               xc.injected[0], xc.injected[1]);
    endtask

    // Loss, duplicates and reordering from the cross-connect
    task automatic scenario_seq_faults();
      bring_up();
      link(0, 0, 1, 7, 64, 200, 120.0);
      link(1, 1, 0, 31, 200, 250, 120.0);
      start_lanes();
      run_for(6000.0);
      for (int i = 0; i < 6; i++) begin
        xc.drop_next[0] = 1 + i % 3;
        run_for(2500.0);
        xc.dup_next[0] = 1;
        run_for(2500.0);
        xc.swap_next[0] = 1;
        xc.swap_next[1] = 1;
        run_for(2500.0);
        xc.drop_next[1] = 2;
        run_for(2500.0);
      end
      for (int i = 0; i < 8; i++) begin
        line_fault_item item = new();
        if (!item.randomize()) fail("line fault item did not randomize");
        xc.drop_next[0] = int'(item.drops);
        xc.drop_next[1] = int'(item.drops_back);
        xc.dup_next[0]  = int'(item.duplicate);
        xc.swap_next[0] = int'(item.swap);
        xc.swap_next[1] = int'(item.swap_back);
        run_for(real'(item.spacing_ns));
      end
      run_for(5000.0);
      check_all();
      $display("cross-connect: dropped %0d/%0d, duplicated %0d/%0d, reordered %0d/%0d",
               xc.dropped[0], xc.dropped[1], xc.duplicated[0], xc.duplicated[1], xc.swapped[0],
               xc.swapped[1]);
    endtask

    // Review finding 10: errors in the first payload word, short and long probes
    task automatic scenario_first_word();
      bring_up();
      link(0, 0, 1, 15, 64, 200, 150.0);
      link(2, 2, 3, 23, 9216, 12000, 150.0);
      start_lanes();
      run_for(6000.0);
      for (int i = 0; i < 8; i++) begin
        xc.plan_errors(0, 2 * i, '{gsb_xconnect::payload_bit(0, (5 * i) % 64)});
        if (i < 4)
          xc.plan_errors(
              2, i,
              '{gsb_xconnect::payload_bit(0, 9 * i), gsb_xconnect::payload_bit(0, 9 * i + 1)});
      end
      run_for(110000.0);
      check_all();
      $display("first-word errors injected: %0d short, %0d long", xc.injected[0], xc.injected[2]);
    endtask

    // Probes among tick and order frames on every port at nearly full rate
    task automatic scenario_mixed();
      realtime frame_ns = 88.0 * 0.32 * 1.0002;
      realtime t0;
      int      count;
      bring_up();
      check_delay = 0;
      link(0, 0, 1, 31, 64, 400, 150.0);
      link(1, 5, 6, 23, 200, 500, 150.0);
      for (int p = 0; p < NP; p++) xc.rx_gap[p] = 5;
      start_lanes();
      t0 = $realtime + 200.0;
      count = int'(12000.0 / frame_ns);
      for (int i = 0; i < count; i++) begin
        for (int p = 0; p < NP; p++) begin
          gsb_frame f = new();
          int       index = templates.find((p < 4) ? "tick_all_v4" : "order_all_v4");
          f.data = templates.build(index, 5000 + i * 4 + (p % 4), 64);
          f.length = f.data.size();
          f.arrival = t0 + i * frame_ns + ((p >= 4) ? 500.0 : 0.0);
          f.gap = 5;
          pcs[p].push(f);
        end
      end
      run_for(16000.0);
      check_all();
    endtask

    // A commit changes the probe length of lane 0 in mid-stream
    task automatic scenario_commit_lane();
      int frames_before;
      bring_up();
      link(0, 0, 1, 31, 64, 200, 150.0);
      link(1, 1, 0, 15, 300, 300, 150.0);
      start_lanes();
      run_for(8000.0);
      links[0].length   = 1000;
      links[1].interval = 600;
      lane_write(0, 1'b1);
      lane_write(1, 1'b1);
      frames_before = xc.sent[0].size();
      commit();
      wait_barrier();
      run_for(10000.0);
      foreach (xc.sent[0][i])
        if (i >= frames_before + 2 && xc.sent[0][i].data.size() != 1000)
          fail($sformatf(
               "frame %0d of lane 0 after the commit is %0d bytes", i, xc.sent[0][i].data.size()));
      // The transmit model takes the length per frame from the on_wire here
      tx_model[0].length = -1;
      check_all();
    endtask

    // Reset of the transmit port, then of the receive port, in mid-probe
    task automatic scenario_port_reset();
      logic    [31:0] value = '0;
      logic    [ 1:0] resp = '0;
      realtime        reset_time;
      bring_up();
      link(0, 0, 1, 31, 1500, 1200, 150.0);
      start_lanes();
      run_for(10000.0);

      // Transmit port five cycles into a frame, while its lane still writes
      do @(posedge clk_port[0]); while (xgmii_txc[0] == 8'hFF);
      repeat (5) @(posedge clk_port[0]);
      rst_port_n[0] = 1'b0;
      reset_time = $realtime;
      abandoned_model[0]++;
      repeat (30) @(posedge clk_port[0]);
      rst_port_n[0] = 1'b1;
      wait_relock(0, reset_time);
      run_for(10000.0);

      // Receive port inside a frame, and a register read as it leaves reset
      do @(posedge clk_port[1]); while (xgmii_rxc[1] == 8'hFF);
      repeat (20) @(posedge clk_port[1]);
      rst_port_n[1] = 1'b0;
      reset_time = $realtime;
      unsure.push_back('{1, $realtime - 1300.0, $realtime + 600.0});
      repeat (30) @(posedge clk_port[1]);
      fork
        rst_port_n[1] = 1'b1;
        bus.read(A_PORT + 20'h400 + 20'h4, value, resp);
      join
      if (resp != RESP_OKAY)
        fail($sformatf("port 1 STATUS right after its reset: response %0d", resp));
      rx_resets.push_back('{1, $realtime - 30 * 2.56, $realtime});
      wait_relock(1, reset_time);
      run_for(15000.0);
      check_all();
    endtask

    // A frame of stream 0 held back while 63, 64 and 80 later frames pass
    // (the last reordered distance and two late ones), and stream 2 sent for
    // a while to port 4, which it is not bound to
    task automatic scenario_stray();
      int holds[3] = '{63, 64, 80};
      bring_up();
      link(0, 0, 1, 7, 64, 100, 150.0);
      link(2, 2, 3, 15, 128, 300, 150.0);
      lane_model[4] = new(15);
      start_lanes();
      run_for(6000.0);

      foreach (holds[i]) begin
        xc.hold_frames[0] = holds[i];
        xc.swap_next[0]   = 1;
        run_for(real'(holds[i] + 10) * 100.0 * CORE_PERIOD);
      end

      xc.connect(2, 4, 150.0);
      run_for(5000.0);
      xc.connect(2, 3, 150.0);
      run_for(8000.0);
      check_all();

      // The premise, from the models
      if (seq_model[0].late != 2 || seq_model[0].reordered != 1)
        fail($sformatf(
             "stream 0: model has %0d late and %0d reordered frames, expected 2 and 1",
             seq_model[0].late,
             seq_model[0].reordered
             ));
      if (lane_model[4].misrouted == 0 || lane_model[4].frames != 0)
        fail($sformatf(
             "lane 4: model has %0d misrouted and %0d checked frames",
             lane_model[4].misrouted,
             lane_model[4].frames
             ));
      $display("held frames: %0d late, %0d reordered; %0d frames of stream 2 on port 4",
               seq_model[0].late, seq_model[0].reordered, lane_model[4].misrouted);
    endtask

    // --------------------------------------------------------------------------
    // Commit barriers and lock settings in mid-window
    // --------------------------------------------------------------------------

    // Returns at the transmit SOF of a frame
    task automatic wait_tx(int source, int index, output gsb_wire_frame frame);
      int port = xc.dest[source];
      frame = null;
      while (frame == null) begin
        @(posedge clk_core);
        foreach (xc.delivered[port][i])
        if (xc.delivered[port][i].source == source && xc.delivered[port][i].index == index)
          frame = xc.delivered[port][i];
      end
    endtask

    // Polls until a frame has passed its lock change tolerance, then until
    // the links are quiet
    task automatic poll_past(int source, int index);
      gsb_wire_frame frame = null;
      int            port = xc.dest[source];
      while (frame == null || !frame.rx.sent || frame.rx.eof_time == 0 ||
             $realtime <= frame.rx.eof_time + LOCK_CYCLES * CORE_PERIOD) begin
        poll_for(100.0);
        if (frame == null)
          foreach (xc.delivered[port][i])
          if (xc.delivered[port][i].source == source && xc.delivered[port][i].index == index)
            frame = xc.delivered[port][i];
      end
      poll_for(20000.0, 1'b1);
    endtask

    // A receive SOF due within guard of t. Frames not yet sent start at
    // least the link delay from now.
    function automatic bit sof_near(realtime t, realtime guard);
      for (int s = 0; s < NP; s++) begin
        int port;
        if (!links[s].enable) continue;
        port = links[s].dest;
        foreach (xc.delivered[port][i]) begin
          gsb_wire_frame w = xc.delivered[port][i];
          realtime due = ((w.send_time > 0) ? w.send_time : w.sof_time) + xc.delay[w.source];
          if (due > t - guard && due < t + guard) return 1;
        end
      end
      return 0;
    endfunction

    // A commit whose T_c, about 37 core cycles after the write starts, falls
    // clear of every receive SOF
    task automatic clear_commit(bit map);
      for (int i = 0; i < 500 && sof_near($realtime + 37.0 * CORE_PERIOD, 25.0); i++)
        @(posedge clk_core);
      commit(map);
    endtask

    task automatic stream_write(int s, bit enable);
      checker_off[s] = !enable;
      bus.wr(A_PCHK + C_STREAM + 20'(4 * s), {
             22'd0, 2'(kind_code(links[s].kind)), 1'b0, 3'(links[s].dest), 3'd0, enable});
    endtask

    // Frames a port has received in full so far, in order
    function automatic void lane_frames(int q, ref gsb_wire_frame list[$]);
      list.delete();
      foreach (xc.delivered[q][i])
      if (xc.delivered[q][i].rx.sent && xc.delivered[q][i].rx.eof_time != 0)
        list.push_back(xc.delivered[q][i]);
      list.sort(w) with (w.rx.sof_edge);
    endfunction

    // Lane model over the frames a port has received so far
    function automatic gsb_prbs_lane_model replay(int q);
      gsb_prbs_lane_model m = new(lane_model[q].kind);
      gsb_wire_frame      list[$];
      lane_frames(q, list);
      foreach (list[i]) begin
        gsb_wire_frame   w = list[i];
        gsb_probe_fields h;
        int              s;
        if (w.data.size() < 20) continue;
        h = new(w.data);
        s = h.stream();
        if (!apply_settings(m, w, q))
          fail($sformatf("port %0d: frame %0d of port %0d meets a lock setting not yet placed", q,
                         w.index, w.source));
        m.take_frame(w.data, links[s].enable && links[s].dest == q, w.code_error);
      end
      return m;
    endfunction

    // --------------------------------------------------------------------------
    // Lock settings written in mid-frame
    // --------------------------------------------------------------------------

    // Side of write i on which a word sampled at edge t is checked: 0 before
    // the write, 1 after it, -1 either. The word is checked from its edge
    // until its lock change bound.
    function automatic int word_side(int i, realtime t);
      realtime latest = t + LOCK_CYCLES * CORE_PERIOD;
      if (near_barrier(t)) latest += BARRIER_CYCLES * CORE_PERIOD;
      if (t > lock_settings[i].stop) return 1;
      if (latest < lock_settings[i].at) return 0;
      return -1;
    endfunction

    // First payload word of a frame that takes setting i: 0 when the whole
    // frame does, the word count when none does, -1 when the write may fall
    // inside the frame and no word has been placed for it
    function automatic int first_new_word(int i, gsb_wire_frame w, int port);
      lock_setting_t x = lock_settings[i];
      int            words = payload_words(w);
      if (!x.mid_frame) return (x.at < w.rx.sof_edge) ? 0 : words;
      foreach (lock_choices[c])
      if (lock_choices[c].setting == i && lock_choices[c].port == port) begin
        if (w.rx.sof_edge == lock_choices[c].sof) return lock_choices[c].word;
        return (w.rx.sof_edge < lock_choices[c].sof) ? words : 0;
      end
      if (words == 0 || word_side(i, word_edge(w, port, 0)) == 1) return 0;
      if (word_side(i, word_edge(w, port, words - 1)) == 0) return words;
      return -1;
    endfunction

    // Lock settings of a lane model for one frame, some of them from a word
    // inside it
    function automatic bit apply_settings(gsb_prbs_lane_model m, gsb_wire_frame w, int port);
      int words = payload_words(w);
      m.steps.delete();
      foreach (lock_settings[i]) begin
        lock_setting_t x = lock_settings[i];
        int            first = first_new_word(i, w, port);
        if (first < 0) return 0;
        if (first == 0) m.set_lock(x.run_words, x.window_words, x.error_bits);
        else if (first < words)
          m.steps.push_back('{first, x.run_words, x.window_words, x.error_bits});
      end
      return 1;
    endfunction

    function automatic lane_counts_t model_counts(gsb_prbs_lane_model m);
      return '{m.checked_bits, m.error_bits, m.unlocked_bits, m.lock_gains, m.lock_losses,
               m.locked};
    endfunction

    function automatic bit same_counts(lane_counts_t a, lane_counts_t b);
      return a.checked == b.checked && a.errors == b.errors && a.unlocked == b.unlocked &&
          a.gains == b.gains && a.losses == b.losses && a.locked == b.locked;
    endfunction

    // Lane state that later outcomes depend on. The words counted in the
    // window are left out, because a step that lowers LOCK_WINDOW leaves them
    // to the word it lands at, and every later step raises LOCK_WINDOW
    // beyond any count the run reaches.
    function automatic bit same_state(gsb_prbs_lane_model a, gsb_prbs_lane_model b);
      return a.locked == b.locked && a.run == b.run && a.match_run == b.match_run &&
          a.window_errors == b.window_errors;
    endfunction

    function automatic string counts_image(lane_counts_t c);
      return $sformatf("checked %0d, errors %0d, unlocked %0d, gains %0d, losses %0d, locked %0d",
                       c.checked, c.errors, c.unlocked, c.gains, c.losses, c.locked);
    endfunction

    // Lane counters and LOCKED while no probe word is on its way to a lane
    task automatic read_counts(int q, output lane_counts_t c);
      logic [19:0] base = A_PCHK + C_LANE_COUNT + 20'(q * 'h40);
      logic [31:0] status = '0;
      for (int attempt = 0; attempt < 10; attempt++) begin
        wait_quiet();
        read48(base + 20'h00, c.checked);
        read48(base + 20'h08, c.errors);
        read48(base + 20'h10, c.unlocked);
        read48(base + 20'h18, c.gains);
        read48(base + 20'h20, c.losses);
        bus.rd(A_PCHK + C_STATUS, status);
        c.locked = status[q];
        if (quiet()) return;
      end
      fail($sformatf("lane %0d: the links were never quiet through a counter read", q));
    endtask

    task automatic wait_quiet();
      while (!quiet()) @(posedge clk_core);
    endtask

    // Writes one lock register while payload word j of a frame of stream s
    // reaches its lane
    task automatic write_in_frame(int s, int index, int j, logic [19:0] addr, logic [31:0] value,
                                  output int setting);
      gsb_wire_frame frame;
      lock_setting_t x = lock_settings[$];
      realtime       aim;
      logic    [1:0] resp = '0;
      wait_tx(links[s].port, index, frame);
      aim = frame.sof_time + links[s].delay +
          real'(8 + 39 + 8 * j) / 8.0 * port_period[links[s].dest];
      while ($realtime < aim) @(posedge clk_core);
      bus.write(addr, value, resp);
      x.at        = bus.last_write_done;
      x.stop      = bus.last_write_response;
      x.mid_frame = 1'b1;
      case (addr)
        A_PCHK + C_LOCK_RUN:    x.run_words = int'(value);
        A_PCHK + C_LOCK_WINDOW: x.window_words = int'(value);
        default:                x.error_bits = int'(value);
      endcase
      if (resp != RESP_OKAY) fail($sformatf("lock register 0x%05h write: response %0d", addr, resp));
      lock_settings.push_back(x);
      setting = lock_settings.size() - 1;
      $display("lock settings in frame %0d of port %0d at word %0d: LOCK_RUN %0d, LOCK_WINDOW %0d, LOCK_THRESHOLD %0d",
               index, links[s].port, j, x.run_words, x.window_words, x.error_bits);
    endtask

    // Places write i on every lane at the first payload word whose outcome
    // the lane counters show, among the words its span allows. On the lane
    // of stream s the write must fall inside the given frame, and a write
    // held over to the next frame must give another outcome.
    task automatic resolve_write(int i, int s, int index, output int first);
      first = -1;
      for (int q = 0; q < NP; q++) begin
        gsb_wire_frame      list      [$];
        gsb_wire_frame      frames    [$];
        int                 words     [$];
        lane_counts_t       outcomes  [$];
        gsb_prbs_lane_model states    [$];
        lane_counts_t       seen;
        gsb_prbs_lane_model m;
        int                 match = -1;
        bit                 target = q == links[s].dest;
        bit                 in_frame = 1;
        if (lane_model[q] == null) continue;
        wait_quiet();
        lane_frames(q, list);
        foreach (list[f]) begin
          int n = payload_words(list[f]);
          int low = -1;
          int high = n;
          if (list[f].data.size() < 20) continue;
          for (int j = 0; j < n; j++) begin
            int side = word_side(i, word_edge(list[f], q, j));
            if (side != 0 && low < 0) low = j;
            if (side == 1) begin
              high = j;
              break;
            end
          end
          if (low < 0 || high == 0) continue;
          for (int k = low; k <= high; k++) begin
            frames.push_back(list[f]);
            words.push_back(k);
            if (!target || list[f].source != links[s].port || list[f].index != index || k == 0 ||
                k == n)
              in_frame = 0;
          end
        end
        if (target && (frames.size() == 0 || !in_frame))
          fail($sformatf(
               "lane %0d: lock write %0d does not fall inside frame %0d of port %0d",
               q,
               i,
               index,
               links[s].port
               ));
        if (frames.size() == 0) continue;

        // Outcome of every allowed word against the counters
        read_counts(q, seen);
        foreach (frames[c]) begin
          lock_choices.push_back('{i, q, frames[c].rx.sof_edge, words[c]});
          m = replay(q);
          void'(lock_choices.pop_back());
          outcomes.push_back(model_counts(m));
          states.push_back(m);
          if (same_counts(outcomes[c], seen)) begin
            if (match < 0) match = c;
            else if (!same_state(states[match], m))
              fail($sformatf("lane %0d: lock write %0d, words %0d and %0d give the same counters",
                             q, i, words[match], words[c]));
          end
        end
        if (match < 0) begin
          fail($sformatf(
               "lane %0d: lock write %0d, counters %s, model for word %0d to %0d of frame %0d of port %0d: %s to %s",
               q,
               i,
               counts_image(seen),
               words[0],
               words[$],
               frames[0].index,
               frames[0].source,
               counts_image(outcomes[0]),
               counts_image(outcomes[$])
               ));
          match = 0;
        end
        lock_choices.push_back('{i, q, frames[match].rx.sof_edge, words[match]});
        $display("lane %0d: lock write %0d allowed from word %0d to %0d of frame %0d of port %0d, counters show word %0d",
                 q, i, words[0], words[$], frames[0].index, frames[0].source, words[match]);
        if (!target) continue;
        first = words[match];

        // The premise: a write held over to the next frame is told apart
        lock_choices[lock_choices.size() - 1].word = payload_words(frames[0]);
        m = replay(q);
        lock_choices[lock_choices.size() - 1].word = words[match];
        foreach (outcomes[c])
        if (same_counts(outcomes[c], model_counts(m)))
          fail($sformatf("lane %0d: lock write %0d at word %0d gives the outcome of one held over",
                         q, i, words[c]));
      end
    endtask

    // Waits for a quiet link until the model has the lane of stream s locked
    task automatic settle_lane(int s, output gsb_prbs_lane_model m);
      for (int i = 0; i < 8; i++) begin
        wait_quiet();
        m = replay(links[s].dest);
        if (m.locked) return;
        wait_past(links[s].port, xc.tx_frames[links[s].port]);
      end
      fail($sformatf("lane %0d never locked in the model", links[s].dest));
    endtask


    // The lock changes that a scenario places, found in the model
    function automatic void check_expects();
      foreach (lock_expects[i]) begin
        lock_expect_t x = lock_expects[i];
        int           found = 0;
        int           losses = 0;
        foreach (lock_events[k]) begin
          if (lock_events[k].source != x.source || lock_events[k].index != x.index) continue;
          if (lock_events[k].word == x.word && lock_events[k].locked == x.locked) found++;
          if (!lock_events[k].locked) losses++;
        end
        if (x.word >= 0 && found == 0)
          fail($sformatf(
               "frame %0d of port %0d: the model has no lock %s at word %0d",
               x.index,
               x.source,
               x.locked ? "gain" : "loss",
               x.word
               ));
        if (x.word < 0 && losses != 0)
          fail($sformatf(
               "frame %0d of port %0d: the model has %0d lock losses, none placed",
               x.index,
               x.source,
               losses
               ));
      end
      $display("%0d placed lock outcomes found in the model", lock_expects.size());
    endfunction

    // Burst in one payload word of the frame after next, with the commits
    // started lead_ns ahead of the loss it decides or of the relock after it
    task automatic burst_round(lock_round_item item, int threshold, bit map);
      int            s = int'(item.source);
      int            port = links[s].port;
      int            index = xc.tx_frames[port] + 1;
      int            positions[$];
      gsb_wire_frame frame;
      realtime       decide;
      realtime       lane_ns = port_period[links[s].dest];
      for (int e = 0; e < threshold + int'(item.extra); e++)
        positions.push_back(gsb_xconnect::payload_bit(int'(item.word), (7 * e + 3) % 64));
      xc.plan_errors(port, 1, positions);
      if (map) begin
        if (intervals.size() < map_gens.size()) read_interval();
        bus.wr(A_HIST + 20'h8000, {19'd0, 5'd0, 7'd0, 1'b1});
      end
      wait_tx(port, index, frame);
      decide = frame.sof_time + links[s].delay + real'(8 + 39 + 8 * item.word) / 8.0 * lane_ns;
      if (item.relock) decide += real'(item.run_words + 1) * lane_ns;
      $display("round: link %0d frame %0d, %0d errors in word %0d, %0d commits %0d ns ahead of the %s",
               s, index, positions.size(), item.word, map ? 1 : item.commits, item.lead_ns,
               item.relock ? "relock" : "loss");
      while ($realtime < decide - real'(item.lead_ns)) @(posedge clk_core);
      if (map) clear_commit(1'b1);
      else for (int c = 0; c < int'(item.commits); c++) commit();
      watch_barrier();
      wait_past(port, index);
      run_for(3500.0);
    endtask

    // Stream s disabled in the checker for one generation and enabled again
    // by a commit whose T_c falls just ahead of the receive SOF of a frame,
    // which then starts a new chain
    task automatic stream_round(int s);
      int            port = links[s].port;
      int            index;
      gsb_wire_frame frame;
      realtime       target;
      stream_write(s, 1'b0);
      clear_commit(1'b0);
      index = xc.tx_frames[port];
      wait_tx(port, index, frame);
      stream_write(s, 1'b1);
      wait_tx(port, index + 1, frame);
      target = frame.sof_time + links[s].delay - 15.0;
      $display("round: stream %0d off for frame %0d, on again 15 ns ahead of frame %0d", s, index,
               index + 1);
      while ($realtime < target - 37.0 * CORE_PERIOD) @(posedge clk_core);
      commit();
      watch_barrier();
      lock_expects.push_back('{port, index + 1, 0, 1'b0});
      wait_past(port, index + 1);
      run_for(3500.0);
    endtask

    // Lock losses and relocks placed inside commit barriers, commits of
    // maps and of stream settings among them, with every probe event read
    // and cleared in the background
    task automatic scenario_lock_commit();
      lock_round_item item;
      int             run_words = $urandom_range(120, 40);
      int             threshold = $urandom_range(6, 2);
      int             losses = 0;
      int             gains = 0;
      int             bursts = 0;
      bring_up();
      link(0, 0, 1, 31, 1500, 1600, 200.0);
      link(1, 1, 0, 15, 256, 300, 200.0);
      set_lock(run_words, 64, threshold);
      enable_probe_event("enabled", 1'b1);
      pin_from = $realtime;
      start_timing();
      start_lanes();
      watch_commits = 1;
      fork
        poll_for(1.0e9);
      join_none
      run_for(8000.0);

      for (int round = 0; round < 15; round++) begin
        if (round % 5 == 4) begin
          stream_round((round / 5) % 2);
          continue;
        end
        item = new();
        item.full_out  = (links[0].length - 36) / 8;
        item.full_back = (links[1].length - 36) / 8;
        item.run_words = run_words;
        item.source    = bursts % 2;
        item.relock    = bursts % 4 == 2;
        item.single    = round % 5 == 2;
        if (!item.randomize()) fail("round item did not randomize");
        burst_round(item, threshold, item.single);
        bursts++;
      end
      run_for(4000.0);
      poll_stop = 1;
      watch_commits = 0;
      run_for(500.0);
      while (intervals.size() < map_gens.size()) read_interval();
      build_barriers();

      check_all();
      check_intervals();
      check_probe_events();
      check_brackets();
      check_pin_trace($realtime);
      check_expects();

      // The premise: lock changes inside barriers, from the model
      foreach (lock_events[i])
      if (in_pending(lock_events[i].start)) begin
        if (lock_events[i].locked) gains++;
        else losses++;
      end
      $display("%0d lock losses and %0d gains decided inside a commit barrier, %0d commits",
               losses, gains, commits.size());
      $display("%0d frames within %0.1f ns of a commit time", near_frames, TC_MARGIN);
      if (losses < 4 || gains < 2)
        fail($sformatf("only %0d losses and %0d gains inside a commit barrier", losses, gains));
    endtask

    // Writes of LOCK_WINDOW and LOCK_THRESHOLD between two frames of a
    // chain, on the lane that stream s reaches. Each step sets up a window
    // whose outcome differs between the written values and the old ones.
    task automatic window_steps(int s);
      int                 port = links[s].port;
      int                 lane = links[s].dest;
      int                 full = (links[s].length - 36) / 8;
      int                 index;
      int                 boundary;
      gsb_prbs_lane_model m;
      int                 positions[$];

      // Window raised in mid-window, errors on both sides of the old end
      poll_for(20000.0, 1'b1);
      m = replay(lane);
      if (!m.locked || m.lock_window != 64)
        fail($sformatf("lane %0d: locked %0d, window %0d before the steps", lane, m.locked,
                       m.lock_window));
      boundary = m.lock_window - m.window_words - 1;
      set_lock(100, 1000, 4);
      index = xc.tx_frames[port];
      positions.delete();
      for (int e = 0; e < 3; e++) positions.push_back(gsb_xconnect::payload_bit(boundary, 10 + e));
      for (int e = 0; e < 2; e++)
        positions.push_back(gsb_xconnect::payload_bit(boundary + 3, 20 + e));
      xc.plan_errors(port, 0, positions);
      lock_expects.push_back('{port, index, boundary + 3, 1'b0});
      $display("lane %0d: %0d words in the window, LOCK_WINDOW 64 to 1000 before frame %0d", lane,
               m.window_words, index);
      poll_past(port, index);

      // Three errors at the end of a frame, below the threshold
      index = xc.tx_frames[port];
      positions.delete();
      for (int e = 0; e < 3; e++) positions.push_back(gsb_xconnect::payload_bit(full - 1, 5 + e));
      xc.plan_errors(port, 0, positions);
      lock_expects.push_back('{port, index, -1, 1'b0});
      poll_past(port, index);

      // Threshold lowered below those errors: the next word unlocks
      m = replay(lane);
      if (!m.locked || m.window_errors != 3)
        fail($sformatf("lane %0d: locked %0d with %0d window errors before LOCK_THRESHOLD 2",
                       lane, m.locked, m.window_errors));
      set_lock(100, 1000, 2);
      index = xc.tx_frames[port];
      lock_expects.push_back('{port, index, 0, 1'b0});
      poll_past(port, index);

      // Threshold raised in a clean window, then errors between the two
      m = replay(lane);
      if (!m.locked || m.window_errors != 0)
        fail($sformatf("lane %0d: locked %0d with %0d window errors before LOCK_THRESHOLD 8",
                       lane, m.locked, m.window_errors));
      set_lock(100, 1000, 8);
      index = xc.tx_frames[port];
      positions.delete();
      for (int e = 0; e < 6; e++) positions.push_back(gsb_xconnect::payload_bit(30, 3 * e));
      xc.plan_errors(port, 0, positions);
      lock_expects.push_back('{port, index, -1, 1'b0});
      poll_past(port, index);

      // Window lowered below the words already counted: it ends at the next
      // word, and the new window of 100 words then fails on its own errors
      m = replay(lane);
      if (!m.locked || m.window_errors != 6 || m.window_words <= 100)
        fail($sformatf(
             "lane %0d: locked %0d, %0d errors in %0d words before LOCK_WINDOW 100",
             lane,
             m.locked,
             m.window_errors,
             m.window_words
             ));
      set_lock(100, 100, 8);
      index = xc.tx_frames[port];
      positions.delete();
      for (int e = 0; e < 5; e++) positions.push_back(gsb_xconnect::payload_bit(40, 2 * e));
      for (int e = 0; e < 4; e++) positions.push_back(gsb_xconnect::payload_bit(95, 40 + e));
      xc.plan_errors(port, 0, positions);
      lock_expects.push_back('{port, index, 95, 1'b0});
      poll_past(port, index);

      set_lock(100, 64, 4);
      poll_for(8000.0);
    endtask

    task automatic scenario_lock_window();
      bring_up();
      link(0, 0, 1, 31, 1500, 1600, 200.0);
      link(1, 1, 0, 7, 1000, 1600, 200.0);
      set_lock(100, 64, 4);
      enable_probe_event("enabled", 1'b1);
      pin_from = $realtime;
      start_lanes();
      poll_for(8000.0);
      window_steps(0);
      window_steps(1);
      poll_for(4000.0);
      check_all();
      check_probe_events();
      check_brackets();
      check_pin_trace($realtime);
      check_expects();
    endtask

    // Writes of LOCK_WINDOW and LOCK_THRESHOLD while a frame of stream s
    // reaches its lane. Errors lie clear of the words that the write span
    // leaves open, so each step tells a write at a word from one that
    // restarts the window or waits for the next frame or window.
    task automatic frame_steps(int s);
      int                 port = links[s].port;
      int                 index;
      int                 old_end;
      int                 setting;
      int                 first;
      gsb_prbs_lane_model m;
      int                 positions[$];

      // Window raised in mid-window, errors on both sides of its old end
      settle_lane(s, m);
      if (m.lock_window != 100)
        fail($sformatf("lane %0d: LOCK_WINDOW %0d before the steps", links[s].dest,
                       m.lock_window));
      old_end = m.lock_window - 1 - m.window_words;
      while (old_end < 100) old_end += m.lock_window;
      index = xc.tx_frames[port];
      positions.delete();
      for (int e = 0; e < 3; e++) positions.push_back(gsb_xconnect::payload_bit(old_end - 90, 10 + e));
      for (int e = 0; e < 2; e++) positions.push_back(gsb_xconnect::payload_bit(old_end + 3, 20 + e));
      xc.plan_errors(port, 0, positions);
      write_in_frame(s, index, old_end - 20, A_PCHK + C_LOCK_WINDOW, 32'd1000, setting);
      resolve_write(setting, s, index, first);
      lock_expects.push_back('{port, index, old_end + 3, 1'b0});

      // Threshold lowered below the errors already in the window: the first
      // word that takes it unlocks the lane, without an error of its own.
      // The long lock run keeps the relock out of the frame, so the counters
      // show the word.
      settle_lane(s, m);
      set_lock(200, 65535, 4);
      settle_lane(s, m);
      if (m.window_errors != 0)
        fail($sformatf("lane %0d: %0d window errors before LOCK_THRESHOLD 2", links[s].dest,
                       m.window_errors));
      index = xc.tx_frames[port];
      positions.delete();
      for (int e = 0; e < 3; e++) positions.push_back(gsb_xconnect::payload_bit(20, 30 + e));
      xc.plan_errors(port, 0, positions);
      write_in_frame(s, index, 130, A_PCHK + C_LOCK_THRESHOLD, 32'd2, setting);
      resolve_write(setting, s, index, first);
      if (first >= 0) lock_expects.push_back('{port, index, first, 1'b0});

      // Window lowered below the words already counted: it ends after the
      // first word that takes it, so the errors on both sides fall in
      // different windows
      settle_lane(s, m);
      set_lock(100, 65535, 4);
      settle_lane(s, m);
      if (m.window_errors != 0)
        fail($sformatf("lane %0d: %0d window errors before LOCK_WINDOW 20", links[s].dest,
                       m.window_errors));
      index = xc.tx_frames[port];
      positions.delete();
      for (int e = 0; e < 3; e++) positions.push_back(gsb_xconnect::payload_bit(10, 40 + e));
      for (int e = 0; e < 3; e++) positions.push_back(gsb_xconnect::payload_bit(160, 50 + e));
      xc.plan_errors(port, 0, positions);
      write_in_frame(s, index, 100, A_PCHK + C_LOCK_WINDOW, 32'd20, setting);
      resolve_write(setting, s, index, first);
      lock_expects.push_back('{port, index, -1, 1'b0});

      // Threshold raised in mid-window, errors on both sides of the write
      settle_lane(s, m);
      set_lock(100, 65535, 4);
      settle_lane(s, m);
      if (m.window_errors != 0)
        fail($sformatf("lane %0d: %0d window errors before LOCK_THRESHOLD 8", links[s].dest,
                       m.window_errors));
      index = xc.tx_frames[port];
      positions.delete();
      for (int e = 0; e < 3; e++) positions.push_back(gsb_xconnect::payload_bit(10, 5 + e));
      for (int e = 0; e < 4; e++) positions.push_back(gsb_xconnect::payload_bit(160, 15 + e));
      xc.plan_errors(port, 0, positions);
      write_in_frame(s, index, 100, A_PCHK + C_LOCK_THRESHOLD, 32'd8, setting);
      resolve_write(setting, s, index, first);
      lock_expects.push_back('{port, index, -1, 1'b0});
      settle_lane(s, m);
    endtask

    // The links one at a time, each with its lock settings written while
    // its frames reach the lane, and LOCKED, PROBE_EVENT and irq followed in
    // the background
    task automatic scenario_lock_in_frame();
      bring_up();
      link(0, 0, 1, 31, 2000, 1600, 200.0);
      link(1, 1, 0, 7, 1700, 1600, 200.0);
      enable_probe_event("enabled", 1'b1);
      pin_from = $realtime;
      fork
        poll_for(1.0e9);
      join_none
      for (int s = 0; s < 2; s++) begin
        wait_quiet();
        set_lock(100, 100, 4);
        for (int k = 0; k < 2; k++) lane_write(k, k == s);
        commit();
        wait_barrier();
        frame_steps(s);
      end
      run_for(2000.0);
      poll_stop = 1;
      run_for(500.0);
      check_all();
      check_probe_events();
      check_brackets();
      check_pin_trace($realtime);
      check_expects();
      if (lane_model[0].lock_losses < 2 || lane_model[1].lock_losses < 2)
        fail($sformatf("the model has %0d and %0d lock losses on lanes 0 and 1",
                       lane_model[0].lock_losses, lane_model[1].lock_losses));
    endtask

    // --------------------------------------------------------------------------
    // Commit trains
    // --------------------------------------------------------------------------

    // Commits written back to back, each one again at once while the one
    // before is still queued. A refused write shows that commit still queued
    // at the write's handshake, and an accepted one shows it accepted by the
    // write's response, which brackets every acceptance and so every T_c.
    task automatic commit_train(int count);
      realtime     low      [$];
      realtime     high     [$];
      realtime     done     [$];
      logic    [1:0] resp = '0;
      logic   [31:0] value = '0;
      realtime     lead = real'(COMMIT_LEAD) * CORE_PERIOD;
      int          refused = 0;
      int          gen;
      realtime     start = $realtime;
      for (int c = 0; c < count; c++) begin
        for (int attempt = 0; attempt < 2000; attempt++) begin
          bus.write(A_COMMIT, 32'h1, resp);
          if (resp == RESP_OKAY || c == 0) break;
          refused++;
          low[c-1] = bus.last_write_done;
        end
        if (resp != RESP_OKAY) begin
          fail($sformatf("COMMIT %0d of a train refused", c));
          return;
        end
        if (c > 0) high[c-1] = bus.last_write_response;
        done.push_back(bus.last_write_done);
        low.push_back(bus.last_write_done);
        high.push_back(0.0);
      end
      for (int i = 0; i < 2000; i++) begin
        realtime from = $realtime;
        read_commit_status(value);
        if (!value[0]) begin
          high[count-1] = $realtime;
          break;
        end
        if (from > low[count-1]) low[count-1] = from;
      end
      if (high[count-1] == 0.0) fail("the last commit of a train was never accepted");

      // Generations, T_c and the limit of three pending barriers
      for (int c = 0; c < count; c++) begin
        gen = (commits.size() == 0) ? base_gen + 1 : commits[$].gen + 1;
        commits.push_back('{gen, done[c], low[c] + lead, high[c] + lead, checker_off, 1'b0, 1'b1});
        if (c >= 3 && high[c] < low[c-3] + lead)
          fail($sformatf(
               "commit to generation %0d accepted by %0.1f ns, before T_c of generation %0d (%0.1f ns at the earliest)",
               gen,
               high[c],
               gen - 3,
               low[c-3] + lead
               ));
        if (c + 2 < count && high[c+2] < low[c] + lead) begin
          full_spans.push_back('{high[c+2], low[c] + lead});
          $display("three barriers pending from %0.1f to %0.1f ns after the train start",
                   high[c+2] - start, low[c] + lead - start);
        end
      end
      generation = (generation + count) & 255;
      commits_accepted += count;
      $display("train of %0d commits to generation %0d: accepted from %0.1f ns to %0.1f ns, %0d writes refused",
               count, gen, high[0], high[count-1], refused);

      bus.rd(A_COMMIT_COUNT, value);
      if (longint'(value) != commits_accepted)
        fail($sformatf("COMMIT_COUNT %0d, %0d commits accepted", value, commits_accepted));
      bus.rd(A_GENERATION, value);
      if (int'(value[7:0]) != generation)
        fail($sformatf("GENERATION %0d, model %0d", value[7:0], generation));
    endtask

    // Every COMMIT_STATUS read against the commits that were certainly in
    // their barrier through it, accepted before it and short of their T_c
    function automatic void check_barrier_reads();
      int most = 0;
      int reads = 0;
      foreach (status_reads[i]) begin
        status_read_t r = status_reads[i];
        int           sure = 0;
        foreach (commits[c])
        if (commits[c].t_c_late - real'(COMMIT_LEAD) * CORE_PERIOD <= r.start &&
            commits[c].t_c > r.stop)
          sure++;
        if (r.value[3] != (r.value[6:5] != 0))
          fail($sformatf("COMMIT_STATUS 0x%02h at %0.1f ns: BARRIER and BARRIERS disagree",
                         r.value[7:0], r.start));
        if (int'(r.value[6:5]) < sure)
          fail($sformatf(
               "COMMIT_STATUS at %0.1f ns: BARRIERS %0d, %0d commits certainly in their barrier",
               r.start,
               r.value[6:5],
               sure
               ));
        if (sure > most) most = sure;
        reads++;
      end
      $display("%0d COMMIT_STATUS reads, at most %0d barriers certainly pending at one", reads, most);
      if (most < 3) fail("no COMMIT_STATUS read fell where three barriers were certainly pending");
    endfunction

    function automatic bit in_full_span(realtime t);
      foreach (full_spans[i]) if (t >= full_spans[i].start && t <= full_spans[i].stop) return 1;
      return 0;
    endfunction

    // Burst in one payload word of the frame after next, and a train of
    // commits started so that three barriers are pending at the loss it
    // decides or at the relock after it
    task automatic train_round(commit_train_item item, int threshold);
      int            s = int'(item.source);
      int            port = links[s].port;
      int            index = xc.tx_frames[port] + 1;
      int            positions[$];
      gsb_wire_frame frame;
      realtime       decide;
      realtime       lane_ns = port_period[links[s].dest];
      for (int e = 0; e < threshold + int'(item.extra); e++)
        positions.push_back(gsb_xconnect::payload_bit(int'(item.word), (7 * e + 3) % 64));
      xc.plan_errors(port, 1, positions);
      wait_tx(port, index, frame);
      decide = frame.sof_time + links[s].delay + real'(8 + 39 + 8 * item.word) / 8.0 * lane_ns;
      if (item.relock) decide += real'(item.run_words + 1) * lane_ns;
      $display("round: link %0d frame %0d, %0d errors in word %0d, %0d commits from %0d ns ahead of the %s",
               s, index, positions.size(), item.word, item.commits, item.lead_ns,
               item.relock ? "relock" : "loss");
      while ($realtime < decide - real'(item.lead_ns)) @(posedge clk_core);
      commit_train(int'(item.commits));
      lock_expects.push_back('{port, index, int'(item.word), 1'b0});
      wait_past(port, index);
      run_for(3500.0);
    endtask

    // Lock losses and relocks while trains of commits keep three barriers
    // pending, with every probe event read and cleared in the background
    task automatic scenario_lock_barriers();
      commit_train_item item;
      int               run_words = $urandom_range(120, 40);
      int               threshold = $urandom_range(6, 2);
      int               losses = 0;
      int               gains = 0;
      bring_up();
      link(0, 0, 1, 31, 1500, 1600, 200.0);
      link(1, 1, 0, 15, 256, 300, 200.0);
      set_lock(run_words, 64, threshold);
      enable_probe_event("enabled", 1'b1);
      pin_from = $realtime;
      start_timing();
      start_lanes();
      watch_commits = 1;
      fork
        poll_for(1.0e9);
      join_none
      run_for(8000.0);

      for (int round = 0; round < 20; round++) begin
        item = new();
        item.full_out  = (links[0].length - 36) / 8;
        item.full_back = (links[1].length - 36) / 8;
        item.run_words = run_words;
        item.source    = round % 2;
        item.relock    = round % 4 == 2;
        if (!item.randomize()) fail("train item did not randomize");
        train_round(item, threshold);
      end
      run_for(4000.0);
      poll_stop = 1;
      watch_commits = 0;
      run_for(500.0);
      build_barriers();

      check_all();
      check_probe_events();
      check_brackets();
      check_pin_trace($realtime);
      check_expects();
      check_barrier_reads();

      // The premise: lock changes decided while three barriers are pending
      foreach (lock_events[i])
      if (in_full_span(lock_events[i].start)) begin
        if (lock_events[i].locked) gains++;
        else losses++;
      end
      $display("%0d lock losses and %0d gains decided with three barriers pending, %0d commits",
               losses, gains, commits.size());
      if (losses < 4 || gains < 2)
        fail($sformatf("only %0d losses and %0d gains with three barriers pending", losses, gains));
    endtask
  endclass

  // --------------------------------------------------------------------------
  // Main
  // --------------------------------------------------------------------------

  probe_test test;

  initial begin
    wait (enable);
    if (!$value$plusargs("test=%s", test_name)) test_name = "latency";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if ($value$plusargs("cycles=%d", watchdog_limit));
    void'($urandom(seed));
    test = new();
    templates = new();
    if (templates.load("dv/tests/cases/frames.txt") == 0) $fatal(1, "frame templates not found");
    bus = new(axil);
    bus.init();
    mem = new(axi);
    xc  = new();
    for (int s = 0; s < NP; s++) begin
      seq_model[s]  = new();
      max_length[s] = 1518;
    end
    #0;
    for (int p = 0; p < NP; p++) begin
      pcs[p] = new(xgmii_vif[p], p, 2.56);
      xc.tx_vif[p] = xgmii_vif[p];
      xc.rx_pcs[p] = pcs[p];
    end
    #1ns;
    for (int p = 0; p < NP; p++) begin
      pcs[p].period = port_period[p];
      xc.period[p]  = port_period[p];
    end
    fork
      pcs[0].run();
      pcs[1].run();
      pcs[2].run();
      pcs[3].run();
      pcs[4].run();
      pcs[5].run();
      pcs[6].run();
      pcs[7].run();
      mem.run();
      xc.run();
    join_none

    case (test_name)
      "latency":       test.scenario_latency();
      "bit_errors":    test.scenario_bit_errors();
      "lock_random":   test.scenario_lock_random();
      "seq_faults":    test.scenario_seq_faults();
      "first_word":    test.scenario_first_word();
      "mixed":         test.scenario_mixed();
      "commit_lane":   test.scenario_commit_lane();
      "port_reset":    test.scenario_port_reset();
      "stray":         test.scenario_stray();
      "lock_commit":   test.scenario_lock_commit();
      "lock_window":   test.scenario_lock_window();
      "lock_in_frame": test.scenario_lock_in_frame();
      "lock_barriers": test.scenario_lock_barriers();
      default:         $fatal(1, "unknown test %s", test_name);
    endcase
    test.finish();
  end

endmodule
