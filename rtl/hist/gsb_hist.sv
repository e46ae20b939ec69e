// ============================================================================
// gsb_hist.sv : histogram engine, two banks and scanner
// ============================================================================

module gsb_hist
  import gsb_pkg::*;
  import gsb_hist_pkg::*;
#(
    parameter gsb_cfg_t CFG       = GSB_CFG_FULL,
    parameter type      reg_req_t = gsb_reg_req_t,
    parameter type      reg_rsp_t = gsb_reg_rsp_t
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  reg_req_t                      reg_req,
    output reg_rsp_t                      reg_rsp,
    input  gsb_commit_t                   commit,
    input  logic                          hist_valid,
    input  gsb_hist_req_t                 hist_req,
    output logic                          scan_busy,
    output logic          [NUM_SLOTS-1:0] busy_slot,
    output gsb_irq_src_t                  irq_src
);

  localparam int unsigned NH = CFG.num_hists;
  localparam int unsigned NB = CFG.num_bins;
  localparam int unsigned HW = (NH > 1) ? $clog2(NH) : 1;
  localparam int unsigned BW = $clog2(NB);
  localparam int unsigned AW = HW + BW;
  localparam int unsigned WORDS = NH * NB;
  localparam int unsigned FRONT = 6;  // input, settings, three map stages, bank pins
  localparam int unsigned TAIL = 3;  // read data, update and write stages
  localparam int unsigned FREEZE_LAG = 3;  // last write visible to a new read

  typedef struct packed {
    gsb_hist_kind_e              kind;
    logic                        bank;
    logic [INTERVAL_W-1:0]       interval;
    logic [HW-1:0]               hist;
    logic [SLOT_W-1:0]           slot;
    logic signed [LATENCY_W-1:0] value;
  } item_t;

  // --------------------------------------------------------------------------
  // Registers and settings
  // --------------------------------------------------------------------------

  map_cfg_t                     slot_cfg              [NUM_SLOTS] [       NH];
  logic        [QUANTILE_W-1:0] fraction              [QUANTILES];
  logic                         active_bank_q;
  logic                         frozen_valid_q;
  logic                         frozen_bank_q;
  logic        [INTERVAL_W-1:0] frozen_interval_q;
  logic        [INTERVAL_W-1:0] bank_interval_q       [        2];
  logic                         freeze_pending_q;
  logic                         freeze_pending_bank_q;
  logic                         result_ready_q;
  logic                         init_busy_q;
  logic        [        AW-1:0] init_addr_q;
  logic        [        BW-1:0] result_bin            [       NH] [QUANTILES];
  logic                         result_valid          [       NH] [QUANTILES];
  logic                         scan_active;
  logic                         scan_done;

  logic                         host_bin_ren;
  logic        [        AW-1:0] host_bin_raddr;
  logic                         host_stats_ren;
  logic                         host_stats_grant;
  logic        [        HW-1:0] host_stats_raddr;
  bin_word_t                    frozen_bin_rdata;
  stats_word_t                  frozen_stats_rdata;

  gsb_hist_regs #(
      .NUM_HISTS(NH),
      .NUM_BINS (NB),
      .reg_req_t(reg_req_t),
      .reg_rsp_t(reg_rsp_t)
  ) u_regs (
      .clk            (clk),
      .rst_n          (rst_n),
      .reg_req        (reg_req),
      .reg_rsp        (reg_rsp),
      .commit         (commit),
      .slot_cfg       (slot_cfg),
      .fraction       (fraction),
      .active_bank    (active_bank_q),
      .frozen_valid   (frozen_valid_q),
      .frozen_bank    (frozen_bank_q),
      .frozen_interval(frozen_interval_q),
      .bank_interval  (bank_interval_q),
      .scan_busy      (scan_busy),
      .init_busy      (init_busy_q),
      .result_ready   (result_ready_q),
      .result_bin     (result_bin),
      .result_valid   (result_valid),
      .bin_ren        (host_bin_ren),
      .bin_raddr      (host_bin_raddr),
      .bin_rdata      (frozen_bin_rdata),
      .stats_ren      (host_stats_ren),
      .stats_grant    (host_stats_grant),
      .stats_raddr    (host_stats_raddr),
      .stats_rdata    (frozen_stats_rdata)
  );

  // --------------------------------------------------------------------------
  // Input stage and bank state
  // --------------------------------------------------------------------------

  logic  item_valid_q[FRONT];
  item_t item_q      [FRONT];
  logic  in_open;
  logic  in_freeze;

  assign in_open   = hist_valid && (hist_req.kind == HIST_OPEN);
  assign in_freeze = hist_valid && (hist_req.kind == HIST_FREEZE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      item_valid_q[0] <= 1'b0;
    end else begin
      item_valid_q[0] <= hist_valid && (hist_req.kind != HIST_OPEN);
    end
  end

  always_ff @(posedge clk) begin
    item_q[0] <= '{
        kind: hist_req.kind,
        bank: hist_req.bank,
        interval: hist_req.interval,
        hist: HW'(hist_req.hist),
        slot: gen_slot(hist_req.gen),
        value: hist_req.value
    };
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_bank_q      <= 1'b0;
      bank_interval_q[0] <= '0;
      bank_interval_q[1] <= '0;
    end else if (in_open) begin
      active_bank_q                  <= hist_req.bank;
      bank_interval_q[hist_req.bank] <= hist_req.interval;
    end
  end

  // --------------------------------------------------------------------------
  // Map and square stages
  // --------------------------------------------------------------------------

  map_cfg_t                item_cfg_q;
  logic     [      BW-1:0] item_bin;
  logic     [SQUARE_W-1:0] item_square;

  always_ff @(posedge clk) begin
    item_cfg_q <= slot_cfg[item_q[0].slot][item_q[0].hist];
  end

  for (genvar s = 1; s < FRONT; s++) begin : g_front
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        item_valid_q[s] <= 1'b0;
      end else begin
        item_valid_q[s] <= item_valid_q[s-1];
      end
    end

    always_ff @(posedge clk) begin
      item_q[s] <= item_q[s-1];
    end
  end

  gsb_hist_map #(
      .NUM_BINS(NB)
  ) u_map (
      .clk     (clk),
      .in_cfg  (item_cfg_q),
      .in_value(item_q[1].value),
      .out_bin (item_bin)
  );

  gsb_hist_square u_square (
      .clk       (clk),
      .in_value  (item_q[1].value),
      .out_square(item_square)
  );

  // --------------------------------------------------------------------------
  // Bins and statistics
  // --------------------------------------------------------------------------

  // Bins and statistics take the request one stage before LAST and register
  // it into their bank pins, so the last map stage feeds those registers.
  localparam int unsigned LAST = FRONT - 1;
  localparam int unsigned REQUEST = LAST - 1;

  logic                 request_valid;
  logic                 sample_valid;
  logic                 bins_busy;
  logic                 stats_busy;
  logic                 bin_ext_ren    [2];
  logic        [AW-1:0] bin_ext_raddr  [2];
  bin_word_t            bin_ext_rdata  [2];
  logic                 bin_ext_wen    [2];
  logic        [AW-1:0] bin_ext_waddr  [2];
  bin_word_t            bin_ext_wdata  [2];
  logic                 stats_ext_ren  [2];
  logic        [HW-1:0] stats_ext_raddr[2];
  stats_word_t          stats_ext_rdata[2];
  logic                 stats_ext_wen  [2];
  logic        [HW-1:0] stats_ext_waddr[2];
  stats_word_t          stats_ext_wdata[2];

  assign request_valid = item_valid_q[REQUEST] && (item_q[REQUEST].kind == HIST_SAMPLE);
  assign sample_valid  = item_valid_q[LAST] && (item_q[LAST].kind == HIST_SAMPLE);

  gsb_hist_bins #(
      .WORDS      (WORDS),
      .COUNT_WIDTH(COUNT_W),
      .EPOCH_WIDTH(INTERVAL_W)
  ) u_bins (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (request_valid),
      .in_bank    (item_q[REQUEST].bank),
      .in_addr    ({item_q[REQUEST].hist, item_bin}),
      .in_interval(item_q[REQUEST].interval),
      .ext_ren    (bin_ext_ren),
      .ext_raddr  (bin_ext_raddr),
      .ext_rdata  (bin_ext_rdata),
      .ext_wen    (bin_ext_wen),
      .ext_waddr  (bin_ext_waddr),
      .ext_wdata  (bin_ext_wdata),
      .busy       (bins_busy)
  );

  gsb_hist_stats #(
      .NUM_HISTS(NH)
  ) u_stats (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (request_valid),
      .in_bank    (item_q[REQUEST].bank),
      .in_hist    (item_q[REQUEST].hist),
      .in_interval(item_q[REQUEST].interval),
      .in_value   (item_q[LAST].value),
      .in_square  (item_square),
      .ext_ren    (stats_ext_ren),
      .ext_raddr  (stats_ext_raddr),
      .ext_rdata  (stats_ext_rdata),
      .ext_wen    (stats_ext_wen),
      .ext_waddr  (stats_ext_waddr),
      .ext_wdata  (stats_ext_wdata),
      .busy       (stats_busy)
  );

  // --------------------------------------------------------------------------
  // Freeze and scan
  // --------------------------------------------------------------------------

  // The freeze follows the samples of its bank down the pipeline, and the
  // scan starts once the last of them has been written.
  logic [FREEZE_LAG-1:0] freeze_lag_q;
  logic [FREEZE_LAG-1:0] freeze_bank_q;
  logic                  scan_start;
  logic                  scan_bank;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      freeze_lag_q  <= '0;
      freeze_bank_q <= '0;
    end else begin
      freeze_lag_q <= {
        freeze_lag_q[FREEZE_LAG-2:0], item_valid_q[LAST] && (item_q[LAST].kind == HIST_FREEZE)
      };
      freeze_bank_q <= {freeze_bank_q[FREEZE_LAG-2:0], item_q[LAST].bank};
    end
  end

  assign scan_start = freeze_lag_q[FREEZE_LAG-1];
  assign scan_bank  = freeze_bank_q[FREEZE_LAG-1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frozen_valid_q        <= 1'b0;
      frozen_bank_q         <= 1'b0;
      frozen_interval_q     <= '0;
      freeze_pending_q      <= 1'b0;
      freeze_pending_bank_q <= 1'b0;
      result_ready_q        <= 1'b0;
    end else begin
      if (in_freeze) begin
        freeze_pending_q <= 1'b1;
        freeze_pending_bank_q <= hist_req.bank;
      end
      if (scan_start) begin
        freeze_pending_q  <= 1'b0;
        frozen_valid_q    <= 1'b1;
        frozen_bank_q     <= scan_bank;
        frozen_interval_q <= bank_interval_q[scan_bank];
        result_ready_q    <= 1'b0;
      end else if (in_open && (hist_req.bank == frozen_bank_q)) begin
        // Opening the frozen bank ends its readout. Samples for it follow the
        // open through the pipeline, so no readout still uses the bank then.
        frozen_valid_q <= 1'b0;
        result_ready_q <= 1'b0;
      end
      if (scan_done) result_ready_q <= 1'b1;
    end
  end

  logic               scan_stats_ren;
  logic               scan_stats_rewrite;
  logic      [HW-1:0] scan_stats_raddr;
  logic               scan_bin_ren;
  logic               scan_bin_grant;
  logic      [AW-1:0] scan_bin_raddr;
  logic               scan_bin_wen;
  logic      [AW-1:0] scan_bin_waddr;
  bin_word_t          scan_bin_wdata;

  gsb_hist_scan #(
      .NUM_HISTS(NH),
      .NUM_BINS (NB)
  ) u_scan (
      .clk           (clk),
      .rst_n         (rst_n),
      .start         (scan_start),
      .start_interval(bank_interval_q[scan_bank]),
      .fraction      (fraction),
      .stats_ren     (scan_stats_ren),
      .stats_raddr   (scan_stats_raddr),
      .stats_epoch   (frozen_stats_rdata.epoch),
      .stats_count   (frozen_stats_rdata.count),
      .stats_rewrite (scan_stats_rewrite),
      .bin_ren       (scan_bin_ren),
      .bin_grant     (scan_bin_grant),
      .bin_raddr     (scan_bin_raddr),
      .bin_rdata     (frozen_bin_rdata),
      .bin_wen       (scan_bin_wen),
      .bin_waddr     (scan_bin_waddr),
      .bin_wdata     (scan_bin_wdata),
      .busy          (scan_active),
      .done          (scan_done),
      .result_bin    (result_bin),
      .result_valid  (result_valid)
  );

  // --------------------------------------------------------------------------
  // Clear after reset
  // --------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_busy_q <= 1'b1;
      init_addr_q <= '0;
    end else if (init_busy_q) begin
      init_addr_q <= init_addr_q + 1'b1;
      if (init_addr_q == AW'(WORDS - 1)) init_busy_q <= 1'b0;
    end
  end

  // --------------------------------------------------------------------------
  // Frozen bank ports
  // --------------------------------------------------------------------------

  // The host takes the bin read port ahead of the scanner, whose walk simply
  // waits a cycle. The scanner reads statistics only once per histogram, so
  // there it goes first.
  localparam stats_word_t STATS_EMPTY = '{
      epoch: '0,
      count: '0,
      min: {1'b0, {(LATENCY_W - 1) {1'b1}}},
      max: {1'b1, {(LATENCY_W - 1) {1'b0}}},
      sum_seg: '0,
      sumsq_seg: '0
  };

  assign scan_bin_grant   = !host_bin_ren;
  assign host_stats_grant = !scan_stats_ren;

  for (genvar b = 0; b < 2; b++) begin : g_port
    logic frozen;

    assign frozen = frozen_valid_q && (frozen_bank_q == 1'(b));

    always_comb begin
      bin_ext_ren[b] = frozen && (host_bin_ren || scan_bin_ren);
      bin_ext_raddr[b] = host_bin_ren ? host_bin_raddr : scan_bin_raddr;
      bin_ext_wen[b] = init_busy_q || (frozen && scan_bin_wen);
      bin_ext_waddr[b] = init_busy_q ? init_addr_q : scan_bin_waddr;
      bin_ext_wdata[b] = init_busy_q ? '0 : scan_bin_wdata;

      stats_ext_ren[b] = frozen && (scan_stats_ren || host_stats_ren);
      stats_ext_raddr[b] = scan_stats_ren ? scan_stats_raddr : host_stats_raddr;
      stats_ext_wen[b] = (init_busy_q && (init_addr_q < AW'(NH))) || (frozen && scan_stats_rewrite);
      stats_ext_waddr[b] = init_busy_q ? HW'(init_addr_q) : scan_stats_raddr;
      stats_ext_wdata[b] = STATS_EMPTY;
      if (!init_busy_q) stats_ext_wdata[b].epoch = frozen_interval_q;
    end
  end

  assign frozen_bin_rdata   = bin_ext_rdata[frozen_bank_q];
  assign frozen_stats_rdata = stats_ext_rdata[frozen_bank_q];

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------

  logic [  TAIL-1:0] tail_valid_q;
  logic [SLOT_W-1:0] tail_slot_q  [TAIL];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_valid_q <= '0;
    end else begin
      tail_valid_q <= {tail_valid_q[TAIL-2:0], sample_valid};
    end
  end

  always_ff @(posedge clk) begin
    tail_slot_q[0] <= item_q[LAST].slot;
    for (int t = 1; t < TAIL; t++) tail_slot_q[t] <= tail_slot_q[t-1];
  end

  // Every slot reads busy during the clear, so that no commit lets samples
  // in before the banks are clean.
  always_comb begin
    busy_slot = '0;
    for (int s = 0; s < FRONT; s++) begin
      if (item_valid_q[s] && (item_q[s].kind == HIST_SAMPLE)) busy_slot[item_q[s].slot] = 1'b1;
    end
    for (int t = 0; t < TAIL; t++) begin
      if (tail_valid_q[t]) busy_slot[tail_slot_q[t]] = 1'b1;
    end
    if (init_busy_q) busy_slot = '1;
  end

  assign scan_busy = init_busy_q || freeze_pending_q || scan_active;

  always_comb begin
    irq_src                = '0;
    irq_src.hist_swap      = scan_start;
    irq_src.quantile_ready = scan_done;
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_histogram_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) hist_valid |-> 32'(hist_req.hist) < NH);

  a_no_request_during_clear :
  assert property (@(posedge clk) disable iff (!rst_n) hist_valid |-> !init_busy_q);

  a_one_freeze_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_freeze |-> !freeze_pending_q && !scan_active);

  a_no_sample_to_frozen_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
    hist_valid && (hist_req.kind == HIST_SAMPLE) && frozen_valid_q
    |-> hist_req.bank != frozen_bank_q);

  a_no_sample_behind_freeze :
  assert property (@(posedge clk) disable iff (!rst_n)
    hist_valid && (hist_req.kind == HIST_SAMPLE) && freeze_pending_q
    |-> hist_req.bank != freeze_pending_bank_q);

  a_no_open_during_scan :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_open && scan_active |-> hist_req.bank != frozen_bank_q);

  a_power_of_two_bins :
  assert property (@(posedge clk) (1 << BW) == NB);

  a_quiet_during_clear :
  assert property (@(posedge clk) disable iff (!rst_n) init_busy_q |-> !bins_busy && !stats_busy);

  a_scan_done_after_start :
  assert property (@(posedge clk) disable iff (!rst_n) scan_start |=> scan_active);
`endif

endmodule
