// ============================================================================
// gsb_corr_dup_fv.sv : formal harness, no duplicate VALID ticks in a bank
// ============================================================================

module gsb_corr_dup_fv
  import gsb_pkg::*;
  import gsb_corr_pkg::*;
#(
    parameter int unsigned WAYS        = 1,
    parameter int unsigned QUEUE_DEPTH = 1,
    parameter int unsigned TAGS        = 3
) (
    input logic       clk,
    input logic       op_valid,
    input logic [2:0] op_kind,
    input logic [1:0] op_tag,
    input logic [1:0] op_key,
    input logic       op_group,
    input logic       op_gen,
    input logic       op_first,
    input logic [1:0] now_step,
    input logic [1:0] sof_back,
    input logic       out_pop,
    input logic       restart,
    input logic [3:0] short_ages
);

  // One bank: four buckets a half, so one row per sub-array, and one stash
  // entry. With one way, two inserts of one key fill both halves and a third
  // goes to the stash. A one-entry queue issues every other cycle at most, and
  // a two-entry queue lets operations issue back to back.
  localparam gsb_cfg_t CFG = '{
      num_ports: GSB_CFG_SMALL.num_ports,
      num_rules: GSB_CFG_SMALL.num_rules,
      num_profiles: GSB_CFG_SMALL.num_profiles,
      num_groups: GSB_CFG_SMALL.num_groups,
      table_banks: 1,
      buckets_per_half: 4,
      ways: WAYS,
      stash_depth: 1,
      ring_depth: GSB_CFG_SMALL.ring_depth,
      num_hists: GSB_CFG_SMALL.num_hists,
      num_bins: GSB_CFG_SMALL.num_bins,
      rec_fifo_depth: GSB_CFG_SMALL.rec_fifo_depth,
      rec_cdc_depth: GSB_CFG_SMALL.rec_cdc_depth,
      tc_fifo_depth: GSB_CFG_SMALL.tc_fifo_depth,
      ptx_fifo_depth: GSB_CFG_SMALL.ptx_fifo_depth,
      bank_queue_depth: QUEUE_DEPTH,
      sample_fifo_depth: GSB_CFG_SMALL.sample_fifo_depth,
      probe_lanes: GSB_CFG_SMALL.probe_lanes,
      dma_rings: GSB_CFG_SMALL.dma_rings,
      dma_outstanding: GSB_CFG_SMALL.dma_outstanding,
      dma_stage_records: GSB_CFG_SMALL.dma_stage_records,
      probe_streams: GSB_CFG_SMALL.probe_streams,
      probe_pend_depth: GSB_CFG_SMALL.probe_pend_depth,
      probe_sample_depth: GSB_CFG_SMALL.probe_sample_depth
  };

  // The solver starts in reset for one cycle, then runs free
  logic reset_done_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) reset_done_q <= 1'b1;

  assign rst_n = reset_done_q;

  // --------------------------------------------------------------------------
  // Time: monotonic, free steps
  // --------------------------------------------------------------------------

  localparam int unsigned UNITS_W = 7;
  localparam int unsigned LOW_W = UNITS_W + 10;
  localparam logic [TICK_TIME_W-1:0] TIME_START = TICK_TIME_W'(32'h0010_1000);

  logic    [    UNITS_W-1:0] units_q = TIME_START[LOW_W-1:10];
  logic    [      UNITS_W:0] units_next;
  logic    [TICK_TIME_W-1:0] now16_q;
  gsb_ts_t                   now;

  // Time moves in whole 64 ns units so that deadlines pass within the bound.
  // Only the low bits count, and the upper bits stay constant, which keeps
  // the solver away from full-width adders. The count starts at 4 units, so a
  // run of 41 cycles reaches at most 127 and never saturates, and the times
  // equal a 32-bit count.
  assign units_next = {1'b0, units_q} + (UNITS_W + 1)'(now_step);

  always_ff @(posedge clk) begin
    if (!units_next[UNITS_W]) units_q <= units_next[UNITS_W-1:0];
  end

  // Fails if a deeper bound lets the count saturate
  a_time_unsaturated :
  assert property (@(posedge clk) !units_next[UNITS_W]);

  assign now16_q = {TIME_START[TICK_TIME_W-1:LOW_W], units_q, 10'b0};

  // SOF up to 96 ns back, never below the start time
  logic [TICK_TIME_W-1:0] sof16;

  assign sof16 = {now16_q[TICK_TIME_W-1:LOW_W], now16_q[LOW_W-1:0] - (LOW_W'(sof_back) << 9)};

  always_comb begin
    now                               = '0;
    now.u[TIME_FRAC_W-4+:TICK_TIME_W] = now16_q;
    now.locked                        = 1'b1;
  end

  // --------------------------------------------------------------------------
  // Tick bookkeeping: a tag is inserted once, then committed or retracted
  // --------------------------------------------------------------------------

  // Four keys in bucket pair (0, 0) and (1, 0) with two high parts
  function automatic logic [KEY_W-1:0] key_of(logic [1:0] sel);
    logic [KEY_W-1:0] key;
    key = '0;
    key[KEY_HI_LSB+5] = sel[1];
    key[LEFT_IDX_LSB] = sel[0];
    return key;
  endfunction

  logic                          inserted_q   [TAGS];
  logic                          used_q       [TAGS];
  gsb_tbl_op_t                   tick_q       [TAGS];
  logic                          full;
  logic                          ready;
  logic                          push;
  corr_req_t                     req;
  logic                          restart_q;
  logic        [            3:0] short_ages_q;
  logic        [ DEADLINE_W-1:0] age_units;
  logic                          gen0_seen_q;
  logic                          gen1_seen_q;
  logic        [TICK_TIME_W-1:0] gen0_last_q;
  logic        [TICK_TIME_W-1:0] gen1_first_q;

  // Chosen during reset: the first-valid generation of generation 1 (0, or 1
  // after a restart), and a long or short age limit for each group and
  // generation
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      restart_q    <= restart;
      short_ages_q <= short_ages;
    end
  end

  assign age_units = short_ages_q[{op_group, op_gen}] ? DEADLINE_W'(2) : DEADLINE_W'(40);

  always_comb begin
    req                    = '0;
    req.op.port            = '0;
    req.op.tag             = TAG_W'(op_tag);
    req.op.key             = key_of(op_key);
    req.op.group           = GROUP_W'(op_group);
    req.op.gen             = GEN_W'(op_gen);
    req.op.time16          = sof16;
    req.op.epoch           = '0;
    req.op.locked          = 1'b1;
    req.op.deadline        = time64(req.op.time16) + age_units;
    req.op.policy_first    = op_first;
    req.op.first_valid_gen = GEN_W'(op_gen && restart_q);
    req.ts                 = now;
    unique case (op_kind)
      3'd0:    req.op.op = OP_INSERT;
      3'd1:    req.op.op = OP_TICK_COMMIT;
      3'd2:    req.op.op = OP_RETRACT;
      3'd3:    req.op.op = OP_ORDER_COMMIT;
      default: req.op.op = OP_LOOKUP;
    endcase
    // Commit and retract repeat what the insert stored
    if ((op_kind == 3'd1) || (op_kind == 3'd2)) begin
      req.op.key             = tick_q[op_tag].key;
      req.op.group           = tick_q[op_tag].group;
      req.op.gen             = tick_q[op_tag].gen;
      req.op.time16          = tick_q[op_tag].time16;
      req.op.deadline        = tick_q[op_tag].deadline;
      req.op.first_valid_gen = tick_q[op_tag].first_valid_gen;
    end
  end

  always_comb begin
    push = rst_n && ready && op_valid && !full && (32'(op_tag) < TAGS);
    // Every tick is on port 0, so a tag is taken again only with a later SOF.
    // A port never gives two ticks one tag and tick time, and the bank finds
    // a tick's own entry by those fields.
    if (op_kind == 3'd0) begin
      push = push && !inserted_q[op_tag] && (!used_q[op_tag] || (sof16 > tick_q[op_tag].time16));
    end
    // Generations follow SOF order, as they do while no replica is set back.
    // Across a backward set two VALID copies may remain (Interface
    // Specification, Candidates, duplicates and generations).
    if ((op_kind == 3'd0) && !op_gen) push = push && (!gen1_seen_q || (sof16 <= gen1_first_q));
    if ((op_kind == 3'd0) && op_gen) push = push && (!gen0_seen_q || (sof16 >= gen0_last_q));
    if ((op_kind == 3'd1) || (op_kind == 3'd2)) push = push && inserted_q[op_tag];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gen0_seen_q <= 1'b0;
      gen1_seen_q <= 1'b0;
    end else if (push && (op_kind == 3'd0)) begin
      if (!op_gen && (!gen0_seen_q || (sof16 > gen0_last_q))) gen0_last_q <= sof16;
      if (op_gen && (!gen1_seen_q || (sof16 < gen1_first_q))) gen1_first_q <= sof16;
      if (!op_gen) gen0_seen_q <= 1'b1;
      else gen1_seen_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int t = 0; t < TAGS; t++) begin
        inserted_q[t] <= 1'b0;
        used_q[t]     <= 1'b0;
      end
    end else if (push) begin
      if (op_kind == 3'd0) begin
        inserted_q[op_tag] <= 1'b1;
        used_q[op_tag]     <= 1'b1;
        tick_q[op_tag]     <= req.op;
      end else if ((op_kind == 3'd1) || (op_kind == 3'd2)) begin
        inserted_q[op_tag] <= 1'b0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Bank
  // --------------------------------------------------------------------------

  logic                     out_valid;
  corr_rsp_t                out_rsp;
  logic                     idle;
  logic                     tick_done;
  logic         [GEN_W-1:0] tick_done_gen;
  corr_events_t             events;
  logic         [      0:0] stash_count;
  logic                     almost_full;

  // Slot table of first-valid generations seen by the bank
  logic         [GEN_W-1:0] first_valid_gen[NUM_SLOTS][CFG.num_groups];

  always_comb begin
    for (int n = 0; n < NUM_SLOTS; n++) begin
      for (int g = 0; g < CFG.num_groups; g++) begin
        first_valid_gen[n][g] = GEN_W'((n == 1) && restart_q);
      end
    end
  end

  gsb_corr_bank #(
      .CFG(CFG)
  ) u_bank (
      .clk            (clk),
      .rst_n          (rst_n),
      .now            (now),
      .first_valid_gen(first_valid_gen),
      .push           (push),
      .push_req       (req),
      .full           (full),
      .almost_full    (almost_full),
      .out_valid      (out_valid),
      .out_rsp        (out_rsp),
      .out_pop        (out_pop && out_valid),
      .ready          (ready),
      .idle           (idle),
      .tick_done      (tick_done),
      .tick_done_gen  (tick_done_gen),
      .events         (events),
      .stash_count    (stash_count)
  );

  // --------------------------------------------------------------------------
  // Covers
  // --------------------------------------------------------------------------

  localparam int unsigned NSLOT = 2 * WAYS + CFG.stash_depth;
  localparam int unsigned NA = tree_levels(NSLOT) + 2;
  localparam int unsigned NWAY_SLOTS = 2 * WAYS;
  localparam int unsigned SORT_BITS = REL_W + 1 + PORT_W;
  localparam int unsigned SLOT_IDX_W = $clog2(NSLOT);
  localparam int unsigned AHEAD_IDX_W = (NA > 1) ? $clog2(NA) : 1;

  logic             decide_takes_winner;
  logic             pending_insert_wins;
  logic             pending_commit_wins;
  logic             pending_unwritten;
  logic             stored_masked;
  logic             pending_masked;
  logic             first_replay_due_q;
  logic [NSLOT-1:0] stored_mask_q;
  logic [   NA-1:0] pending_mask_q;

  assign decide_takes_winner = u_bank.decided &&
      (u_bank.decide_req.op.op inside {OP_LOOKUP, OP_ORDER_COMMIT, OP_TICK_COMMIT});

  // Pending slots at the decision
  always_comb begin
    pending_insert_wins = 1'b0;
    pending_commit_wins = 1'b0;
    pending_unwritten   = 1'b0;
    for (int v = 0; v < NA; v++) begin
      if (decide_takes_winner && u_bank.pending_pick[v]) begin
        if (u_bank.ahead_tick[v].pending) pending_insert_wins = 1'b1;
        else pending_commit_wins = 1'b1;
      end
      if (decide_takes_winner && u_bank.decide_pending.candidate[v] && u_bank.pending_first[v] &&
          !u_bank.written[v].added)
        pending_unwritten = 1'b1;
    end
  end

  // A second flag stage without masks shows whether a masked slot would have
  // been a candidate. Its outputs are a cycle behind the masks, which are
  // registered to match.
  logic       [ NWAY_SLOTS-1:0] open_reclaim;
  logic       [ NWAY_SLOTS-1:0] open_stale;
  logic       [ NWAY_SLOTS-1:0] open_free;
  logic       [      NSLOT-1:0] open_stored;
  logic       [  SORT_BITS-1:0] open_stored_key      [NSLOT];
  corr_tick_t                   open_stored_tick     [NSLOT];
  logic       [         NA-1:0] open_pending;
  logic       [  SORT_BITS-1:0] open_pending_key     [   NA];
  logic       [         NA-1:0] open_not_after;
  logic       [            2:0] open_fits            [   NA];
  logic                         open_own_found;
  logic       [ SLOT_IDX_W-1:0] open_own_index;
  logic                         open_own_ahead_found;
  logic       [AHEAD_IDX_W-1:0] open_own_ahead_index;

  gsb_corr_flags #(
      .CFG(CFG),
      .NA (NA)
  ) u_open_flags (
      .clk              (clk),
      .now64            (u_bank.now64),
      .first_valid_gen  (first_valid_gen),
      .read_group       (u_bank.stage_req_q[0].op.group),
      .stash_entries    (u_bank.stash_next),
      .rows             (u_bank.pipe_row_q[1]),
      .op               (u_bank.stage_req_q[1].op),
      .ahead_op         (u_bank.ahead_op),
      .ahead_valid      (u_bank.ahead_valid),
      .stored_mask      ('0),
      .pending_mask     ('0),
      .way_reclaim      (open_reclaim),
      .way_stale        (open_stale),
      .way_free         (open_free),
      .stored_candidate (open_stored),
      .stored_key       (open_stored_key),
      .stored_tick      (open_stored_tick),
      .pending_candidate(open_pending),
      .pending_key      (open_pending_key),
      .pending_not_after(open_not_after),
      .pending_fits     (open_fits),
      .own_found        (open_own_found),
      .own_index        (open_own_index),
      .own_ahead_found  (open_own_ahead_found),
      .own_ahead_index  (open_own_ahead_index)
  );

  always_ff @(posedge clk) begin
    stored_mask_q  <= u_bank.stage_valid_q[1] ? u_bank.stored_mask : '0;
    pending_mask_q <= u_bank.stage_valid_q[1] ? u_bank.pending_mask : '0;
  end

  assign stored_masked  = (open_stored & stored_mask_q) != '0;
  assign pending_masked = (open_pending & pending_mask_q) != '0;

  // Armed by a failed check until the first replayed issue
  always_ff @(posedge clk) begin
    if (!rst_n) first_replay_due_q <= 1'b0;
    else if (u_bank.flush) first_replay_due_q <= 1'b1;
    else if (u_bank.issue && u_bank.replaying) first_replay_due_q <= 1'b0;
  end

  // Order matched to a committed tick
  always_ff @(posedge clk) begin
    if (rst_n) cover (out_valid && out_rsp.sample_valid);
  end

  // Duplicate resolution at its check
  always_ff @(posedge clk) begin
    if (rst_n) cover (events.duplicate);
  end

  // Pending insert wins
  always_ff @(posedge clk) begin
    if (rst_n) cover (pending_insert_wins);
  end

  // Pending tick commit wins
  always_ff @(posedge clk) begin
    if (rst_n) cover (pending_commit_wins);
  end

  // Masked stored candidate
  always_ff @(posedge clk) begin
    if (rst_n) cover (stored_masked);
  end

  // Masked pending candidate
  always_ff @(posedge clk) begin
    if (rst_n) cover (pending_masked);
  end

  // Pending slot left uncounted
  always_ff @(posedge clk) begin
    if (rst_n) cover (pending_unwritten);
  end

  // Failed check, first replayed issue
  always_ff @(posedge clk) begin
    if (rst_n) cover (u_bank.issue && u_bank.replaying && first_replay_due_q);
  end

  // Replayed operation at its write-back
  always_ff @(posedge clk) begin
    if (rst_n) cover (u_bank.wb_valid_q && u_bank.stage_replay_q[u_bank.WRITE]);
  end

endmodule
