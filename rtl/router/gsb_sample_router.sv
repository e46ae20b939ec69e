// ============================================================================
// gsb_sample_router.sv : sample merge, map lookup and bank swaps
// ============================================================================

module gsb_sample_router
  import gsb_pkg::*;
  import gsb_router_pkg::*;
#(
    parameter gsb_cfg_t CFG       = GSB_CFG_FULL,
    parameter type      reg_req_t = gsb_reg_req_t,
    parameter type      reg_rsp_t = gsb_reg_rsp_t
) (
    input logic clk,
    input logic rst_n,

    input  reg_req_t reg_req,
    output reg_rsp_t reg_rsp,

    input gsb_commit_t             commit,
    input logic        [GEN_W-1:0] generation,
    input logic        [GEN_W-1:0] live_floor,
    input logic                    map_queued,

    // Correlator and probe samples
    input  logic        csmp_valid,
    input  gsb_sample_t csmp,
    output logic        csmp_ready,
    input  logic        psmp_valid,
    input  gsb_sample_t psmp,
    output logic        psmp_ready,

    // Histogram and DMA
    input  logic                          scan_busy,
    output logic                          hist_valid,
    output gsb_hist_req_t                 hist_req,
    output logic                          dma_valid,
    output gsb_dma_req_t                  dma_req,
    output logic          [NUM_SLOTS-1:0] busy_slot
);

  localparam int unsigned NUM_SOURCES = PROBE_SOURCE0 + CFG.probe_streams;
  localparam int unsigned NUM_RINGS = CFG.dma_rings;
  localparam int unsigned FIFO_DEPTH = CFG.sample_fifo_depth;
  localparam int unsigned FIFO_CW = $clog2(FIFO_DEPTH + 1);
  localparam int unsigned SLOT_COUNT_W = FIFO_CW + 1;
  localparam int unsigned SETTLE = 8;
  localparam int unsigned SETTLE_W = $clog2(SETTLE + 1);
  localparam int unsigned INPUTS = 2;
  localparam int unsigned IN_CORR = 0;
  localparam int unsigned IN_PROBE = 1;

  // Pipeline item: a sample or a bank token
  typedef struct packed {
    logic                  token;
    gsb_hist_kind_e        kind;
    logic                  bank;
    logic [INTERVAL_W-1:0] interval;
    gsb_sample_t sample;
  } item_t;

  typedef struct packed {
    logic                  pending;
    logic                  bank;
    logic [INTERVAL_W-1:0] interval;
  } token_t;

  // Settings
  gsb_route_map_t                      map_slot        [NUM_SLOTS] [NUM_SOURCES];
  gsb_threshold_t                      threshold_slot  [NUM_SLOTS] [  NUM_RINGS];
  logic           [    REG_DATA_W-1:0] interval_period;
  logic                                swap_command;
  logic           [     COUNT_NUM-1:0] count_events;
  logic           [    REG_DATA_W-1:0] status_word;

  // Input FIFOs
  logic                                active_q;
  logic           [        INPUTS-1:0] fifo_push;
  logic           [        INPUTS-1:0] fifo_full;
  logic           [        INPUTS-1:0] fifo_empty;
  logic           [        INPUTS-1:0] fifo_pop;
  gsb_sample_t                         fifo_wdata      [   INPUTS];
  gsb_sample_t                         fifo_rdata      [   INPUTS];
  logic           [  SLOT_COUNT_W-1:0] held_q          [NUM_SLOTS];

  // Arbitration
  logic           [        INPUTS-1:0] arb_grant;
  logic           [$clog2(INPUTS)-1:0] arb_index;
  logic                                arb_valid;
  logic                                take_sample;
  logic                                take_freeze;
  logic                                take_open;
  gsb_sample_t                         chosen;

  // Bank state
  logic                                active_bank_q;
  logic           [    INTERVAL_W-1:0] interval_q;
  logic                                split_q;
  logic           [         GEN_W-1:0] split_gen_q;
  token_t                              freeze_q;
  token_t                              open_q;
  logic                                swap_request_q;
  logic           [    REG_DATA_W-1:0] timer_q;
  logic           [      SETTLE_W-1:0] settle_q;
  logic                                freeze_inflight;
  logic                                swap_wanted;
  logic                                swap_issue;
  logic                                swap_guard;
  logic                                map_swap;
  logic                                map_conflict;
  logic                                split_end;
  logic                                timer_fire;
  logic                                timer_on_q;
  logic           [    REG_DATA_W-1:0] timer_last_q;
  logic                                sample_old;

  // Pipeline
  logic                                stage1_valid_q;
  item_t                               stage1_q;
  logic                                stage2_valid_q;
  item_t                               stage2_q;
  gsb_route_map_t                      map2_q;
  logic                                mapped2_q;
  gsb_threshold_t                      threshold2_q;
  gsb_route_map_t                      map_lookup;
  logic                                mapped_lookup;
  logic                                hist_go;
  logic                                ring_go;
  logic                                above;
  logic                                hist_valid_q;
  gsb_hist_req_t                       hist_req_q;
  logic                                dma_valid_q;
  gsb_dma_req_t                        dma_req_q;
  logic           [     NUM_SLOTS-1:0] dma_slot_q;

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------

  gsb_router_regs #(
      .reg_req_t  (reg_req_t),
      .reg_rsp_t  (reg_rsp_t),
      .NUM_SOURCES(NUM_SOURCES),
      .NUM_RINGS  (NUM_RINGS)
  ) u_regs (
      .clk            (clk),
      .rst_n          (rst_n),
      .reg_req        (reg_req),
      .reg_rsp        (reg_rsp),
      .commit_valid   (commit.valid),
      .commit_gen     (commit.gen),
      .map_slot       (map_slot),
      .threshold_slot (threshold_slot),
      .interval_period(interval_period),
      .swap_command   (swap_command),
      .count_events   (count_events),
      .status_word    (status_word)
  );

  // --------------------------------------------------------------------------
  // Input FIFOs
  // --------------------------------------------------------------------------

  assign fifo_push[IN_CORR]   = csmp_valid && active_q;
  assign fifo_push[IN_PROBE]  = psmp_valid && active_q;
  assign fifo_wdata[IN_CORR]  = csmp;
  assign fifo_wdata[IN_PROBE] = psmp;
  assign csmp_ready           = active_q && !fifo_full[IN_CORR];
  assign psmp_ready           = active_q && !fifo_full[IN_PROBE];

  // After reset no sample is taken until the histogram engine first reports
  // idle, because it accepts no request while it clears its banks.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else if (!scan_busy) begin
      active_q <= 1'b1;
    end
  end

  for (genvar i = 0; i < INPUTS; i++) begin : g_input
    // Occupancy is tracked per generation slot in held_q instead
    /* verilator lint_off UNUSEDSIGNAL */
    logic [FIFO_CW-1:0] count;
    /* verilator lint_on UNUSEDSIGNAL */

    gsb_fifo #(
        .T    (gsb_sample_t),
        .DEPTH(FIFO_DEPTH)
    ) u_fifo (
        .clk  (clk),
        .rst_n(rst_n),
        .push (fifo_push[i]),
        .wdata(fifo_wdata[i]),
        .full (fifo_full[i]),
        .pop  (fifo_pop[i]),
        .rdata(fifo_rdata[i]),
        .empty(fifo_empty[i]),
        .count(count)
    );
  end

  // Samples held in the FIFOs, by generation slot
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int n = 0; n < NUM_SLOTS; n++) begin
        held_q[n] <= '0;
      end
    end else begin
      for (int n = 0; n < NUM_SLOTS; n++) begin
        logic [SLOT_COUNT_W-1:0] count;
        count = held_q[n];
        for (int i = 0; i < INPUTS; i++) begin
          if (fifo_push[i] && !fifo_full[i] && gen_slot(fifo_wdata[i].gen) == SLOT_W'(n)) begin
            count = count + 1'b1;
          end
          if (fifo_pop[i] && gen_slot(fifo_rdata[i].gen) == SLOT_W'(n)) begin
            count = count - 1'b1;
          end
        end
        held_q[n] <= count;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Merge: bank tokens first, then round-robin between the inputs
  // --------------------------------------------------------------------------

  assign take_freeze = freeze_q.pending;
  assign take_open   = open_q.pending && !freeze_q.pending;

  gsb_rr_arbiter #(
      .N(INPUTS)
  ) u_arbiter (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (~fifo_empty),
      .accept     (take_sample),
      .grant      (arb_grant),
      .grant_index(arb_index),
      .grant_valid(arb_valid)
  );

  assign take_sample = arb_valid && !take_freeze && !take_open;
  assign fifo_pop = take_sample ? arb_grant : '0;
  assign chosen = fifo_rdata[arb_index];

  // Older generations go to the old bank while a map swap splits the banks
  assign sample_old = split_q && gen_older(chosen.gen, split_gen_q);

  // --------------------------------------------------------------------------
  // Swap control
  // --------------------------------------------------------------------------

  assign map_swap = commit.valid && commit.map_swap;
  assign map_conflict = map_swap &&
      (split_q || freeze_inflight || open_q.pending || settle_q != '0 || scan_busy);
  assign split_end = split_q && !gen_older(live_floor, split_gen_q);
  assign timer_fire = timer_on_q && (timer_q >= timer_last_q);
  assign swap_wanted = swap_request_q || timer_fire || swap_command;
  // A queued map commit takes the next free scanner cycle ahead of a timer
  // or command swap, and its map swap then serves the waiting request. A
  // swap issued first would start a scan that holds the commit again.
  assign swap_issue   = swap_wanted && active_q && !scan_busy && !split_q && !freeze_inflight &&
      !open_q.pending && (settle_q == '0) && !map_swap && !map_queued;

  always_comb begin
    freeze_inflight = freeze_q.pending;
    if (stage1_valid_q && stage1_q.token && stage1_q.kind == HIST_FREEZE) begin
      freeze_inflight = 1'b1;
    end
    if (stage2_valid_q && stage2_q.token && stage2_q.kind == HIST_FREEZE) begin
      freeze_inflight = 1'b1;
    end
    if (hist_valid_q && hist_req_q.kind == HIST_FREEZE) begin
      freeze_inflight = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_bank_q  <= 1'b0;
      interval_q     <= '0;
      split_q        <= 1'b0;
      split_gen_q    <= '0;
      freeze_q       <= '0;
      open_q         <= '0;
      swap_request_q <= 1'b0;
      timer_q        <= '0;
      timer_on_q     <= 1'b0;
      timer_last_q   <= '0;
      settle_q       <= '0;
    end else begin
      // Tokens leave in the cycle they are taken
      if (take_freeze) begin
        freeze_q.pending <= 1'b0;
      end
      if (take_open) begin
        open_q.pending <= 1'b0;
      end

      // Interval timer and swap requests
      // Period decoded a cycle ahead, so the compare is the only wide step here
      timer_on_q   <= (interval_period != '0);
      timer_last_q <= interval_period - 1'b1;

      if (swap_issue || (map_swap && !map_conflict) || !timer_on_q || timer_fire) begin
        timer_q <= '0;
      end else begin
        timer_q <= timer_q + 1'b1;
      end

      if (swap_issue || (map_swap && !map_conflict)) begin
        swap_request_q <= 1'b0;
      end else if (swap_command || timer_fire) begin
        swap_request_q <= 1'b1;
      end

      // Timer or command swap: freeze the active bank, open the other
      if (swap_issue) begin
        freeze_q      <= '{pending: 1'b1, bank: active_bank_q, interval: interval_q};
        open_q        <= '{pending: 1'b1, bank: !active_bank_q, interval: interval_q + 1'b1};
        active_bank_q <= !active_bank_q;
        interval_q    <= interval_q + 1'b1;
      end

      // Map swap: open the other bank now, freeze the old one after the drain
      if (map_swap && !map_conflict) begin
        open_q        <= '{pending: 1'b1, bank: !active_bank_q, interval: interval_q + 1'b1};
        active_bank_q <= !active_bank_q;
        interval_q    <= interval_q + 1'b1;
        split_q       <= 1'b1;
        split_gen_q   <= commit.gen;
      end else if (split_end) begin
        freeze_q <= '{pending: 1'b1, bank: !active_bank_q, interval: interval_q - 1'b1};
        split_q  <= 1'b0;
      end

      // The scanner reports busy a few cycles after it sees the freeze
      if (hist_valid_q && hist_req_q.kind == HIST_FREEZE) begin
        settle_q <= SETTLE_W'(SETTLE);
      end else if (settle_q != '0) begin
        settle_q <= settle_q - 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Stage 1: merged item with its bank and interval
  // --------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage1_valid_q <= 1'b0;
    end else begin
      stage1_valid_q <= take_freeze || take_open || take_sample;
    end
  end

  always_ff @(posedge clk) begin
    stage1_q.token  <= take_freeze || take_open;
    stage1_q.sample <= take_sample ? chosen : '0;
    if (take_freeze) begin
      stage1_q.kind     <= HIST_FREEZE;
      stage1_q.bank     <= freeze_q.bank;
      stage1_q.interval <= freeze_q.interval;
    end else if (take_open) begin
      stage1_q.kind     <= HIST_OPEN;
      stage1_q.bank     <= open_q.bank;
      stage1_q.interval <= open_q.interval;
    end else begin
      stage1_q.kind     <= HIST_SAMPLE;
      stage1_q.bank     <= sample_old ? !active_bank_q : active_bank_q;
      stage1_q.interval <= sample_old ? interval_q - 1'b1 : interval_q;
    end
  end

  // --------------------------------------------------------------------------
  // Stage 2: map and threshold of the sample's generation slot
  // --------------------------------------------------------------------------

  always_comb begin
    mapped_lookup = (32'(stage1_q.sample.source) < NUM_SOURCES);
    map_lookup    = '0;
    if (mapped_lookup) begin
      map_lookup = map_slot[gen_slot(stage1_q.sample.gen)][stage1_q.sample.source];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage2_valid_q <= 1'b0;
    end else begin
      stage2_valid_q <= stage1_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    stage2_q.token    <= stage1_q.token;
    stage2_q.kind     <= stage1_q.kind;
    stage2_q.bank     <= stage1_q.bank;
    stage2_q.interval <= stage1_q.interval;
    stage2_q.sample   <= stage1_q.sample;
    map2_q            <= map_lookup;
    mapped2_q         <= mapped_lookup;
    threshold2_q      <= threshold_slot[gen_slot(stage1_q.sample.gen)][map_lookup.ring];
  end

  // --------------------------------------------------------------------------
  // Stage 3: threshold and outputs
  // --------------------------------------------------------------------------

  assign above = (stage2_q.sample.latency >= threshold2_q);
  // An index past the configured histograms disables the histogram output
  assign hist_go = stage2_valid_q && !stage2_q.token && mapped2_q && map2_q.hist_enable &&
      (32'(map2_q.hist) < CFG.num_hists);
  assign ring_go = stage2_valid_q && !stage2_q.token && mapped2_q && map2_q.ring_enable;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_valid_q <= 1'b0;
      dma_valid_q  <= 1'b0;
      dma_slot_q   <= '0;
    end else begin
      hist_valid_q <= hist_go || (stage2_valid_q && stage2_q.token);
      dma_valid_q  <= ring_go && above;
      dma_slot_q   <= '0;
      if (ring_go && above && !hist_go) begin
        dma_slot_q[gen_slot(stage2_q.sample.gen)] <= 1'b1;
      end
    end
  end

  // A token carries histogram 0, because its empty sample looks up the map of
  // source 0, whose HIST may lie past the build's histograms.
  always_ff @(posedge clk) begin
    hist_req_q.kind     <= stage2_q.token ? stage2_q.kind : HIST_SAMPLE;
    hist_req_q.bank     <= stage2_q.bank;
    hist_req_q.interval <= stage2_q.interval;
    hist_req_q.hist     <= stage2_q.token ? '0 : map2_q.hist;
    hist_req_q.gen      <= stage2_q.sample.gen;
    hist_req_q.value    <= stage2_q.sample.latency;
    dma_req_q.ring      <= map2_q.ring;
    dma_req_q.interval  <= stage2_q.interval;
    dma_req_q.sample    <= stage2_q.sample;
  end

  assign hist_valid = hist_valid_q;
  assign hist_req   = hist_req_q;
  assign dma_valid  = dma_valid_q;
  assign dma_req    = dma_req_q;

  // --------------------------------------------------------------------------
  // Busy slots
  // --------------------------------------------------------------------------

  // While a timer or command swap is issued and until the scanner can report
  // busy, the slot of the next generation reads busy. This holds every commit
  // for those few cycles, so a map commit never lands on a bank that is just
  // being frozen.
  assign swap_guard = swap_issue || freeze_inflight || (settle_q != '0);

  always_comb begin
    busy_slot = dma_slot_q;
    if (swap_guard) begin
      busy_slot[gen_slot(generation+1'b1)] = 1'b1;
    end
    for (int n = 0; n < NUM_SLOTS; n++) begin
      if (held_q[n] != '0) begin
        busy_slot[n] = 1'b1;
      end
    end
    if (stage1_valid_q && !stage1_q.token) begin
      busy_slot[gen_slot(stage1_q.sample.gen)] = 1'b1;
    end
    if (stage2_valid_q && !stage2_q.token) begin
      busy_slot[gen_slot(stage2_q.sample.gen)] = 1'b1;
    end
    if (hist_valid_q && hist_req_q.kind == HIST_SAMPLE) begin
      busy_slot[gen_slot(hist_req_q.gen)] = 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Counters and status
  // --------------------------------------------------------------------------

  always_comb begin
    count_events                        = '0;
    count_events[COUNT_SAMPLES]         = take_sample;
    count_events[COUNT_HIST_SAMPLES]    = hist_go;
    count_events[COUNT_DMA_SAMPLES]     = ring_go && above;
    count_events[COUNT_BELOW_THRESHOLD] = ring_go && !above;
    count_events[COUNT_UNMAPPED]        = stage2_valid_q && !stage2_q.token && !hist_go && !ring_go;
    count_events[COUNT_SWAPS]           = swap_issue || (map_swap && !map_conflict);
    count_events[COUNT_SWAP_CONFLICTS]  = map_conflict;
  end

  always_comb begin
    status_word        = '0;
    status_word[0]     = active_bank_q;
    status_word[1]     = swap_request_q;
    status_word[2]     = split_q;
    status_word[15:8]  = split_gen_q;
    status_word[31:16] = interval_q;
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_nothing_before_active :
  assert property (@(posedge clk) disable iff (!rst_n) !active_q |-> !hist_valid && !dma_valid);

  a_one_token_source :
  assert property (@(posedge clk) disable iff (!rst_n) !(take_sample && (take_freeze || take_open)));

  a_csmp_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      csmp_valid && !csmp_ready |=> csmp_valid && $stable(
      csmp
  ));

  a_psmp_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      psmp_valid && !psmp_ready |=> psmp_valid && $stable(
      psmp
  ));

  a_no_swap_during_split :
  assert property (@(posedge clk) disable iff (!rst_n) swap_issue |-> !split_q && !scan_busy);

  a_old_bank_samples_old :
  assert property (@(posedge clk) disable iff (!rst_n) take_sample && split_q && !gen_older(
      chosen.gen, split_gen_q
  ) |-> !sample_old);

  a_sample_slot_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      hist_valid && hist_req.kind == HIST_SAMPLE |-> busy_slot[gen_slot(
      hist_req.gen
  )]);
`endif

endmodule
