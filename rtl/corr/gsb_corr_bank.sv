// ============================================================================
// gsb_corr_bank.sv : one table bank, queue, pipeline and stash
// ============================================================================

module gsb_corr_bank
  import gsb_pkg::*;
  import gsb_corr_pkg::*;
#(
    parameter  gsb_cfg_t    CFG = GSB_CFG_FULL,
    localparam int unsigned SCW = $clog2(CFG.stash_depth + 1)
) (
    input logic                clk,
    input logic                rst_n,
    input gsb_ts_t             now,
    input logic    [GEN_W-1:0] first_valid_gen[NUM_SLOTS][CFG.num_groups],

    // Operation queue
    input  logic      push,
    input  corr_req_t push_req,
    output logic      full,
    output logic      almost_full,

    // Results of lookups and order commits
    output logic      out_valid,
    output corr_rsp_t out_rsp,
    input  logic      out_pop,

    output logic                     ready,
    output logic                     idle,
    output logic                     tick_done,
    output logic         [GEN_W-1:0] tick_done_gen,
    output corr_events_t             events,
    output logic         [  SCW-1:0] stash_count
);

  localparam int unsigned BPH = CFG.buckets_per_half;
  localparam int unsigned LBW = $clog2(BPH);
  localparam int unsigned ROWS = BPH / NUM_SUB;
  localparam int unsigned RAW = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned WAYS = CFG.ways;
  localparam int unsigned NW = 2 * WAYS;
  localparam int unsigned NS = CFG.stash_depth;
  localparam int unsigned NSLOT = NW + NS;
  localparam int unsigned SIW = $clog2(NSLOT);
  localparam int unsigned ROW_BITS = WAYS * ENTRY_W;
  localparam int unsigned LEVELS = tree_levels(NSLOT);
  localparam int unsigned DEPTH = LEVELS + 4;
  localparam int unsigned DECIDE = LEVELS + 2;
  localparam int unsigned WRITE = LEVELS + 3;
  // One pending slot for each operation that may write back between an
  // operation's read and its decision
  localparam int unsigned NA = DECIDE;
  localparam int unsigned AIW = (NA > 1) ? $clog2(NA) : 1;
  localparam int unsigned QW = $clog2(CFG.bank_queue_depth + 1);
  // A result holds its credit from issue to pop (DEPTH stages, the push
  // register and the pick cycle) and may wait one pick for each other bank,
  // so the bank still issues every cycle through that wait.
  localparam int unsigned MERGE_WAIT = CFG.table_banks - 1;
  localparam int unsigned OUT_DEPTH = DEPTH + 2 + MERGE_WAIT;
  localparam int unsigned OW = $clog2(OUT_DEPTH + 1);
  localparam int unsigned SORT_W = REL_W + 1 + PORT_W;
  localparam int unsigned SWEEP_W = $clog2(SAMPLE_PERIOD);

  typedef logic [LBW-1:0] bucket_t;

  // Place of a tick that an operation wrote, as the operations behind it in
  // the pipeline look it up
  typedef struct packed {
    logic           added;
    logic [SIW-1:0] slot;
  } written_t;

  // Own entry of a tick commit or retract: a slot it read, or the tick of
  // the insert ahead_index + 1 places ahead of it
  typedef struct packed {
    logic           found;
    logic [SIW-1:0] index;
    logic           ahead_found;
    logic [AIW-1:0] ahead_index;
  } own_t;

  // Pending slots on their way to the decision. precedes[u][v] is set when
  // pending slot u precedes pending slot v.
  typedef struct packed {
    logic [NA-1:0]         candidate;
    logic [NA-1:0]         not_after;
    logic [NA-1:0][2:0]    fits;
    logic [NA-1:0][NA-1:0] precedes;
  } pending_t;

  // Field functions select part of their argument
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [SUBARRAY_W-1:0] sub_of(bucket_t bucket);
    return bucket[LBW-1-:SUBARRAY_W];
  endfunction

  function automatic logic [RAW-1:0] row_of(bucket_t bucket);
    return (ROWS > 1) ? RAW'(bucket) : '0;
  endfunction

  function automatic bucket_t left_of(logic [KEY_W-1:0] key);
    return key[LEFT_IDX_LSB+:LBW];
  endfunction

  function automatic bucket_t right_of(logic [KEY_W-1:0] key);
    return key[RIGHT_IDX_LSB+:LBW];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Only a tick commit can free a winner as its later copy, so it alone
  // holds its buckets while the bank replays
  function automatic logic holds_buckets(gsb_op_e op);
    return op == OP_TICK_COMMIT;
  endfunction

  // Operations that end the PENDING state of their own entry
  function automatic logic converts_own(gsb_op_e op);
    return (op == OP_TICK_COMMIT) || (op == OP_RETRACT);
  endfunction

  // A way slot of one operation is the same way for another only on a
  // shared bucket. Stash slots are shared by the whole bank.
  function automatic logic slot_shared(logic [SIW-1:0] index, logic same_left, logic same_right);
    if (32'(index) < WAYS) return same_left;
    if (32'(index) < NW) return same_right;
    return 1'b1;
  endfunction

  // Operations that act on the earliest candidate
  function automatic logic takes_winner(gsb_op_e op);
    return (op == OP_LOOKUP) || (op == OP_ORDER_COMMIT) || (op == OP_TICK_COMMIT);
  endfunction

  // --------------------------------------------------------------------------
  // Operation queue
  // --------------------------------------------------------------------------

  logic               queue_empty;
  logic               queue_pop;
  corr_req_t          queue_head;
  logic      [QW-1:0] queue_count;

  gsb_fifo #(
      .T    (corr_req_t),
      .DEPTH(CFG.bank_queue_depth)
  ) u_queue (
      .clk  (clk),
      .rst_n(rst_n),
      .push (push),
      .wdata(push_req),
      .full (full),
      .pop  (queue_pop),
      .rdata(queue_head),
      .empty(queue_empty),
      .count(queue_count)
  );

  // --------------------------------------------------------------------------
  // Table clear, sweeper, replay and issue
  // --------------------------------------------------------------------------

  logic                       init_q;
  logic      [       RAW-1:0] init_row_q;
  logic      [   SWEEP_W-1:0] sweep_timer_q;
  logic                       sweep_due_q;
  bucket_t                    sweep_bucket_q;

  logic                       stage_valid_q   [DEPTH];
  logic                       stage_holds_q   [DEPTH];
  logic                       stage_replay_q  [DEPTH];
  corr_req_t                  stage_req_q     [DEPTH];
  bucket_t                    stage_left_q    [DEPTH];
  bucket_t                    stage_right_q   [DEPTH];

  // Operations dropped by a failed check, oldest at entry 0
  corr_req_t                  replay_req_q    [DEPTH];
  bucket_t                    replay_left_q   [DEPTH];
  bucket_t                    replay_right_q  [DEPTH];
  logic      [     DEPTH-1:0] replay_valid_q;
  logic      [     DEPTH-1:0] flush_mask_q;
  logic                       flush;
  logic                       flush_q;
  logic                       replaying;

  corr_req_t                  sweep_req;
  corr_req_t                  issue_req;
  bucket_t                    issue_left;
  bucket_t                    issue_right;
  logic                       issue_candidate;
  logic      [           1:0] same_row;
  logic                       hazard;
  logic                       conflict;
  logic                       credit_ok;
  logic                       issue;
  logic      [        OW-1:0] in_flight;
  logic      [        OW-1:0] out_count;

  logic                       wb_we_q         [    2];
  logic      [SUBARRAY_W-1:0] wb_sub_q        [    2];
  logic      [       RAW-1:0] wb_row_q        [    2];
  logic      [  ROW_BITS-1:0] wb_data_q       [    2];

  assign replaying = replay_valid_q != '0;

  always_comb begin
    sweep_req                 = '0;
    sweep_req.op.op           = OP_SWEEP;
    sweep_req.op.sweep_bucket = BUCKET_W'(sweep_bucket_q);

    if (replaying) begin
      issue_req   = replay_req_q[0];
      issue_left  = replay_left_q[0];
      issue_right = replay_right_q[0];
    end else if (sweep_due_q) begin
      issue_req   = sweep_req;
      issue_left  = sweep_bucket_q;
      issue_right = sweep_bucket_q;
    end else begin
      issue_req   = queue_head;
      issue_left  = left_of(queue_head.op.key);
      issue_right = right_of(queue_head.op.key);
    end
    issue_candidate = !init_q && !flush_q &&
        (replaying ? replay_valid_q[0] : (sweep_due_q || !queue_empty));

    // A replayed operation waits while a tick commit on either of its
    // buckets is short of its write-back, so that its check cannot fail again
    hazard    = 1'b0;
    in_flight = '0;
    for (int k = 0; k < DEPTH; k++) begin
      if (stage_valid_q[k]) begin
        in_flight += 1'b1;
        if (stage_holds_q[k] && (k < DEPTH - 1) &&
            ((stage_left_q[k] == issue_left) || (stage_right_q[k] == issue_right)))
          hazard = 1'b1;
      end
    end

    // A write-back owns its sub-array for the cycle, so a read there waits,
    // except a read of the row being written, which takes the written row
    same_row[0] = wb_we_q[0] && (stage_left_q[WRITE] == issue_left);
    same_row[1] = wb_we_q[1] && (stage_right_q[WRITE] == issue_right);
    conflict = (wb_we_q[0] && (wb_sub_q[0] == sub_of(issue_left)) && !same_row[0]) ||
        (wb_we_q[1] && (wb_sub_q[1] == sub_of(issue_right)) && !same_row[1]);
    credit_ok = (out_count + in_flight) < OW'(OUT_DEPTH);
    issue = issue_candidate && !(replaying && hazard) && !conflict && credit_ok;
  end

  assign queue_pop   = issue && !replaying && !sweep_due_q;
  assign almost_full = queue_count == QW'(CFG.bank_queue_depth - 1);
  assign ready       = !init_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_q         <= 1'b1;
      init_row_q     <= '0;
      sweep_timer_q  <= '0;
      sweep_due_q    <= 1'b0;
      sweep_bucket_q <= '0;
    end else begin
      if (init_q) begin
        init_row_q <= init_row_q + 1'b1;
        if (init_row_q == RAW'(ROWS - 1)) init_q <= 1'b0;
      end
      sweep_timer_q <= sweep_timer_q + 1'b1;
      if (!init_q && (sweep_timer_q == '1)) sweep_due_q <= 1'b1;
      else if (issue && !replaying && sweep_due_q) sweep_due_q <= 1'b0;
      if (issue && !replaying && sweep_due_q) sweep_bucket_q <= sweep_bucket_q + 1'b1;
    end
  end

  // The operations dropped in the cycle of a failed check move one stage on
  // and are taken from there in the next cycle: the failed one from the
  // write-back stage, the one issued in that cycle from stage 0.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_q        <= 1'b0;
      flush_mask_q   <= '0;
      replay_valid_q <= '0;
    end else begin
      flush_q <= flush;
      for (int j = 0; j <= DECIDE; j++) flush_mask_q[j] <= stage_valid_q[DECIDE-j];
      flush_mask_q[DEPTH-1] <= issue;
      if (flush_q) begin
        replay_valid_q <= flush_mask_q;
      end else if (replaying && (issue || !replay_valid_q[0])) begin
        replay_valid_q <= replay_valid_q >> 1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (flush_q) begin
      for (int j = 0; j < DEPTH; j++) begin
        replay_req_q[j]   <= stage_req_q[WRITE-j];
        replay_left_q[j]  <= stage_left_q[WRITE-j];
        replay_right_q[j] <= stage_right_q[WRITE-j];
      end
    end else if (replaying && (issue || !replay_valid_q[0])) begin
      for (int j = 0; j < DEPTH - 1; j++) begin
        replay_req_q[j]   <= replay_req_q[j+1];
        replay_left_q[j]  <= replay_left_q[j+1];
        replay_right_q[j] <= replay_right_q[j+1];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Pipeline control
  // --------------------------------------------------------------------------

  // A failed check drops the operation in the decision stage and every one
  // behind it, including the one issued in the same cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 0; k < DEPTH; k++) begin
        stage_valid_q[k]  <= 1'b0;
        stage_holds_q[k]  <= 1'b0;
        stage_replay_q[k] <= 1'b0;
      end
    end else begin
      stage_valid_q[0]  <= issue && !flush;
      stage_holds_q[0]  <= issue && !flush && holds_buckets(issue_req.op.op);
      stage_replay_q[0] <= issue && replaying;
      for (int k = 1; k < DEPTH; k++) begin
        stage_valid_q[k]  <= stage_valid_q[k-1] && !flush;
        stage_holds_q[k]  <= stage_holds_q[k-1] && !flush;
        stage_replay_q[k] <= stage_replay_q[k-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    stage_req_q[0]   <= issue_req;
    stage_left_q[0]  <= issue_left;
    stage_right_q[0] <= issue_right;
    for (int k = 1; k < DEPTH; k++) begin
      stage_req_q[k]   <= stage_req_q[k-1];
      stage_left_q[k]  <= stage_left_q[k-1];
      stage_right_q[k] <= stage_right_q[k-1];
    end
  end

  // --------------------------------------------------------------------------
  // Bucket arrays: two halves of four sub-arrays
  // --------------------------------------------------------------------------

  logic [ROW_BITS-1:0] ram_rdata[2] [NUM_SUB];
  logic [ROW_BITS-1:0] read_row [2];

  for (genvar h = 0; h < 2; h++) begin : g_half
    bucket_t                read_bucket;
    bucket_t                held_bucket;
    logic                   taken_q;
    logic    [ROW_BITS-1:0] taken_row_q;

    assign read_bucket = (h == 0) ? issue_left : issue_right;
    assign held_bucket = (h == 0) ? stage_left_q[0] : stage_right_q[0];

    // The last row written in this half, read instead of the array by an
    // operation issued in the cycle of that write
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) taken_q <= 1'b0;
      else taken_q <= issue && same_row[h];
    end

    always_ff @(posedge clk) begin
      if (wb_we_q[h]) taken_row_q <= wb_data_q[h];
    end

    for (genvar s = 0; s < NUM_SUB; s++) begin : g_sub
      logic                ram_en;
      logic                ram_we;
      logic [     RAW-1:0] ram_addr;
      logic [ROW_BITS-1:0] ram_wdata;
      logic                write_here;

      assign write_here = wb_we_q[h] && (wb_sub_q[h] == SUBARRAY_W'(s));

      always_comb begin
        ram_en    = 1'b0;
        ram_we    = 1'b0;
        ram_addr  = row_of(read_bucket);
        ram_wdata = wb_data_q[h];
        if (init_q) begin
          ram_en    = 1'b1;
          ram_we    = 1'b1;
          ram_addr  = init_row_q;
          ram_wdata = '0;
        end else if (write_here) begin
          ram_en   = 1'b1;
          ram_we   = 1'b1;
          ram_addr = wb_row_q[h];
        end else if (issue && (sub_of(read_bucket) == SUBARRAY_W'(s))) begin
          ram_en = 1'b1;
        end
      end

      gsb_sram_1rw #(
          .WORDS(ROWS),
          .WIDTH(ROW_BITS)
      ) u_ram (
          .clk  (clk),
          .en   (ram_en),
          .we   (ram_we),
          .addr (ram_addr),
          .wdata(ram_wdata),
          .rdata(ram_rdata[h][s])
      );
    end

    assign read_row[h] = taken_q ? taken_row_q : ram_rdata[h][sub_of(held_bucket)];
  end

  // --------------------------------------------------------------------------
  // Stash
  // --------------------------------------------------------------------------

  corr_stash_entry_t                   stash_entries       [NS];
  corr_stash_entry_t                   stash_next          [NS];
  corr_stash_write_t                   stash_write_a_q;
  corr_stash_write_t                   stash_write_b_q;
  logic                                stash_alloc_q;
  corr_stash_entry_t                   stash_alloc_entry_q;
  logic              [STASH_IDX_W-1:0] stash_alloc_index;
  logic                                stash_alloc_ready;
  logic              [    EVENT_W-1:0] stash_expired;
  logic              [    EVENT_W-1:0] stash_stale;

  // Time in 64 ns units, registered at the bank because it arrives late.
  // The stash judges its own reclaims with the time of DEPTH cycles
  // earlier, so that it never frees a tick that an operation in the
  // pipeline judged present at its flags, as a candidate or its own entry.
  logic              [ DEADLINE_W-1:0] now64;
  logic              [ DEADLINE_W-1:0] now64_late_q        [DEPTH];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now64 <= '0;
      for (int k = 0; k < DEPTH; k++) now64_late_q[k] <= '0;
    end else begin
      now64           <= time64(time16(now.u));
      now64_late_q[0] <= now64;
      for (int k = 1; k < DEPTH; k++) now64_late_q[k] <= now64_late_q[k-1];
    end
  end

  gsb_corr_stash #(
      .CFG(CFG)
  ) u_stash (
      .clk         (clk),
      .rst_n       (rst_n),
      .now64       (now64_late_q[DEPTH-1]),
      .entries     (stash_entries),
      .entries_next(stash_next),
      .alloc_index (stash_alloc_index),
      .alloc_ready (stash_alloc_ready),
      .write_a     (stash_write_a_q),
      .write_b     (stash_write_b_q),
      .alloc_valid (stash_alloc_q),
      .alloc_entry (stash_alloc_entry_q),
      .count       (stash_count),
      .expired     (stash_expired),
      .stale       (stash_stale)
  );

  // --------------------------------------------------------------------------
  // Rows up to the decision
  // --------------------------------------------------------------------------

  // Every write-back reaches the later operations that read its row as the
  // whole row. The one in the cycle after an operation's read is taken with
  // the read, so the flags see it. Later ones are carried to the decision,
  // with the ways that they filled by an insert.
  logic [ROW_BITS-1:0] pipe_row_q  [1:DECIDE][2];
  logic [    WAYS-1:0] pipe_fresh_q[1:DECIDE][2];
  logic [    WAYS-1:0] wb_fresh_q  [       2];
  logic [         1:0] stage_hit   [  DECIDE];
  logic [         1:0] decide_hit_q;

  always_comb begin
    for (int k = 0; k < DECIDE; k++) begin
      stage_hit[k][0] = wb_we_q[0] && (stage_left_q[k] == stage_left_q[WRITE]);
      stage_hit[k][1] = wb_we_q[1] && (stage_right_q[k] == stage_right_q[WRITE]);
    end
  end

  always_ff @(posedge clk) begin
    for (int h = 0; h < 2; h++) begin
      pipe_row_q[1][h]   <= stage_hit[0][h] ? wb_data_q[h] : read_row[h];
      pipe_fresh_q[1][h] <= '0;
      for (int k = 1; k < DECIDE; k++) begin
        pipe_row_q[k+1][h]   <= stage_hit[k][h] ? wb_data_q[h] : pipe_row_q[k][h];
        pipe_fresh_q[k+1][h] <= pipe_fresh_q[k][h] | (stage_hit[k][h] ? wb_fresh_q[h] : '0);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Stage 1: per-slot flags, stored and pending
  // --------------------------------------------------------------------------

  gsb_tbl_op_t               ahead_op         [   NA];
  logic        [     NA-1:0] ahead_valid;
  logic        [  NSLOT-1:0] stored_mask;
  logic        [     NA-1:0] pending_mask;
  logic        [     NW-1:0] way_reclaim;
  logic        [     NW-1:0] way_stale;
  logic        [     NW-1:0] way_free;
  logic        [  NSLOT-1:0] stored_candidate;
  logic        [ SORT_W-1:0] stored_key       [NSLOT];
  corr_tick_t                stored_tick      [NSLOT];
  logic        [     NA-1:0] pending_candidate;
  logic        [ SORT_W-1:0] pending_key      [   NA];
  logic        [     NA-1:0] pending_not_after;
  logic        [        2:0] pending_fits     [   NA];
  own_t                      own_at           [2:WRITE];
  own_t                      own_q            [3:WRITE];
  written_t                  written          [ 0:NA];

  // Pending slot v belongs to the operation v + 1 places ahead
  always_comb begin
    for (int v = 0; v < NA; v++) begin
      ahead_op[v]    = stage_req_q[v+2].op;
      ahead_valid[v] = stage_valid_q[v+2];
    end
  end

  // The own entry of a retract or tick commit ahead is found in a slot that
  // it read, or as the tick of its insert. The insert is either still ahead
  // of this operation, as a pending slot, or has written back before this
  // operation's read, at the place kept in the written history.
  always_comb begin
    stored_mask  = '0;
    pending_mask = '0;
    for (int s = 2; s <= WRITE; s++) begin
      own_t own;
      logic same_left;
      logic same_right;
      own        = own_at[s];
      same_left  = stage_left_q[s] == stage_left_q[1];
      same_right = stage_right_q[s] == stage_right_q[1];
      if (stage_valid_q[s] && converts_own(stage_req_q[s].op.op)) begin
        if (own.found) begin
          if (slot_shared(own.index, same_left, same_right)) stored_mask[own.index] = 1'b1;
        end else if (own.ahead_found) begin
          for (int a = 0; a < NA; a++) begin
            if (32'(own.ahead_index) == a) begin
              if (s + a + 1 <= WRITE) begin
                pending_mask[s+a-1] = 1'b1;
              end else if (written[s+a+1-WRITE].added &&
                           slot_shared(written[s+a+1-WRITE].slot, same_left, same_right)) begin
                stored_mask[written[s+a+1-WRITE].slot] = 1'b1;
              end
            end
          end
        end
      end
    end
  end

  gsb_corr_flags #(
      .CFG(CFG),
      .NA (NA)
  ) u_flags (
      .clk              (clk),
      .now64            (now64),
      .first_valid_gen  (first_valid_gen),
      .read_group       (stage_req_q[0].op.group),
      .stash_entries    (stash_next),
      .rows             (pipe_row_q[1]),
      .op               (stage_req_q[1].op),
      .ahead_op         (ahead_op),
      .ahead_valid      (ahead_valid),
      .stored_mask      (stored_mask),
      .pending_mask     (pending_mask),
      .way_reclaim      (way_reclaim),
      .way_stale        (way_stale),
      .way_free         (way_free),
      .stored_candidate (stored_candidate),
      .stored_key       (stored_key),
      .stored_tick      (stored_tick),
      .pending_candidate(pending_candidate),
      .pending_key      (pending_key),
      .pending_not_after(pending_not_after),
      .pending_fits     (pending_fits),
      .own_found        (own_at[2].found),
      .own_index        (own_at[2].index),
      .own_ahead_found  (own_at[2].ahead_found),
      .own_ahead_index  (own_at[2].ahead_index)
  );

  // --------------------------------------------------------------------------
  // Selection tree and carried flags
  // --------------------------------------------------------------------------

  // The tree takes the stored slots only. Each pending slot is compared with
  // the inputs of its last level, and the order among pending slots is
  // taken beside its first level.
  logic                    tree_found;
  logic       [ SIW-1:0]   tree_index;
  corr_tick_t              tree_tick;
  logic       [  NA-1:0]   pending_first;
  pending_t                pending_at2;
  pending_t                pending_q     [3:DECIDE];

  gsb_corr_min_tree #(
      .N        (NSLOT),
      .SORT_W   (SORT_W),
      .NP       (NA),
      .payload_t(corr_tick_t)
  ) u_tree (
      .clk        (clk),
      .in_valid   (stored_candidate),
      .in_key     (stored_key),
      .in_payload (stored_tick),
      .probe_key  (pending_key),
      .out_valid  (tree_found),
      .out_index  (tree_index),
      .out_payload(tree_tick),
      .probe_first(pending_first)
  );

  always_comb begin
    pending_at2.candidate = pending_candidate;
    pending_at2.not_after = pending_not_after;
    pending_at2.precedes  = '0;
    for (int v = 0; v < NA; v++) begin
      pending_at2.fits[v] = pending_fits[v];
      for (int u = 0; u < NA; u++) begin
        if (u != v) pending_at2.precedes[u][v] = pending_key[u] < pending_key[v];
      end
    end
  end

  typedef struct packed {
    logic [NW-1:0] reclaim;
    logic [NW-1:0] stale;
    logic [NW-1:0] free;
  } carry_t;

  carry_t carry_q[LEVELS];

  always_ff @(posedge clk) begin
    carry_q[0]   <= '{reclaim: way_reclaim, stale: way_stale, free: way_free};
    own_q[3]     <= own_at[2];
    pending_q[3] <= pending_at2;
    for (int k = 1; k < LEVELS; k++) carry_q[k] <= carry_q[k-1];
    for (int s = 4; s <= WRITE; s++) own_q[s] <= own_q[s-1];
    for (int s = 4; s <= DECIDE; s++) pending_q[s] <= pending_q[s-1];
  end

  always_comb begin
    for (int s = 3; s <= WRITE; s++) own_at[s] = own_q[s];
  end

  // --------------------------------------------------------------------------
  // Places and ticks written by the operations ahead
  // --------------------------------------------------------------------------

  // Entry k of the written history is the write-back of k cycles ago, so at
  // a decision entry a is the operation a + 1 places ahead. Entry 0 is in its
  // write-back, where a stash insert takes its entry.
  logic                 wb_added_q;
  logic                 wb_added_alloc_q;
  logic       [SIW-1:0] wb_added_slot_q;
  written_t             written_q        [1:NA];
  corr_tick_t           ahead_tick       [  NA];
  corr_tick_t           ahead_tick_q     [1:NA-1];

  always_comb begin
    written[0].added = wb_added_q && (!wb_added_alloc_q || stash_alloc_ready);
    written[0].slot  = wb_added_alloc_q ? SIW'(32'(stash_alloc_index) + NW) : wb_added_slot_q;
    for (int k = 1; k <= NA; k++) written[k] = written_q[k];
    ahead_tick[0] = pending_tick(stage_req_q[WRITE].op);
    for (int a = 1; a < NA; a++) ahead_tick[a] = ahead_tick_q[a];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 1; k <= NA; k++) written_q[k] <= '0;
    end else begin
      for (int k = 1; k <= NA; k++) written_q[k] <= written[k-1];
    end
  end

  always_ff @(posedge clk) begin
    for (int a = 1; a < NA; a++) ahead_tick_q[a] <= ahead_tick[a-1];
  end

  // --------------------------------------------------------------------------
  // Decision inputs as they stand
  // --------------------------------------------------------------------------

  carry_t                           decide;
  own_t                             decide_own;
  pending_t                         decide_pending;
  logic         [1:0][ROW_BITS-1:0] decide_rows;
  logic         [        NW-1:0]    decide_fresh;
  logic         [        NW-1:0]    decide_reclaim;
  logic         [        NW-1:0]    decide_stale;
  logic         [        NW-1:0]    decide_free;
  logic                             decide_own_found;
  logic         [       SIW-1:0]    decide_own_index;
  logic         [        NA-1:0]    pending_counted;
  logic         [        NA-1:0]    pending_pick;
  logic                             win_found;
  logic         [       SIW-1:0]    win_index;
  corr_tick_t                       win_tick;
  logic                             win_ok;
  corr_req_t                        decide_req;

  assign decide         = carry_q[LEVELS-1];
  assign decide_own     = own_at[DECIDE];
  assign decide_pending = pending_q[DECIDE];
  assign decide_req     = stage_req_q[DECIDE];

  // The write-back of the operation just ahead is applied here, its match
  // registered a cycle early
  always_comb begin
    for (int h = 0; h < 2; h++) begin
      logic [WAYS-1:0] fresh;
      decide_rows[h] = decide_hit_q[h] ? wb_data_q[h] : pipe_row_q[DECIDE][h];
      fresh = pipe_fresh_q[DECIDE][h] | (decide_hit_q[h] ? wb_fresh_q[h] : '0);
      decide_fresh[h*WAYS+:WAYS] = fresh;
    end
  end

  // A way filled after the read holds a tick that the flags did not judge,
  // so it is neither reclaimed nor free. A way freed after the read is free.
  // The entry copies below use only some fields.
  /* verilator lint_off UNUSEDSIGNAL */
  always_comb begin
    for (int i = 0; i < NW; i++) begin
      gsb_entry_t way;
      way               = gsb_entry_t'(decide_rows[i/WAYS][(i%WAYS)*ENTRY_W+:ENTRY_W]);
      decide_reclaim[i] = decide.reclaim[i] && !decide_fresh[i];
      decide_stale[i]   = decide.stale[i] && !decide_fresh[i];
      decide_free[i]    = (way.state == ENTRY_FREE) || (decide.free[i] && !decide_fresh[i]);
    end
  end

  // Own entry, as read or as written by its insert ahead
  always_comb begin
    written_t own_written;
    own_written      = written[32'(decide_own.ahead_index)];
    decide_own_found = decide_own.found || (decide_own.ahead_found && own_written.added);
    decide_own_index = decide_own.found ? decide_own.index : own_written.slot;
  end

  // A pending slot counts once its operation has written the tick where the
  // key compares equal. The earliest counted one that precedes the stored
  // winner wins.
  always_comb begin
    for (int v = 0; v < NA; v++) begin
      logic placed;
      if (32'(written[v].slot) < WAYS) placed = decide_pending.fits[v][FIT_LEFT];
      else if (32'(written[v].slot) < NW) placed = decide_pending.fits[v][FIT_RIGHT];
      else placed = decide_pending.fits[v][FIT_STASH];
      pending_counted[v] = decide_pending.candidate[v] && pending_first[v] && written[v].added &&
          placed;
    end
    for (int v = 0; v < NA; v++) begin
      pending_pick[v] = pending_counted[v];
      for (int u = 0; u < NA; u++) begin
        if ((u != v) && pending_counted[u] && decide_pending.precedes[u][v]) pending_pick[v] = 1'b0;
      end
    end
  end

  // The winner must still be stored where it was read or written. It can be
  // gone only when a tick commit ahead has freed it as its later copy.
  always_comb begin
    corr_tick_t        expected;
    gsb_entry_t        way;
    corr_stash_entry_t current;
    logic              present;

    win_index = tree_index;
    expected  = tree_tick;
    for (int v = 0; v < NA; v++) begin
      if (pending_pick[v]) begin
        win_index          = written[v].slot;
        expected           = ahead_tick[v];
        expected.not_after = decide_pending.not_after[v];
      end
    end

    current = '0;
    way     = '0;
    if (32'(win_index) < NW) begin
      way = gsb_entry_t'(decide_rows[32'(win_index)/WAYS][(32'(win_index)%WAYS)*ENTRY_W+:ENTRY_W]);
      current.state     = way.state;
      current.matched   = way.matched;
      current.tick_time = way.tick_time;
      current.port      = way.port;
      current.tag       = way.tag;
    end else begin
      current = stash_next[32'(win_index)-NW];
    end
    present = ((current.state == ENTRY_VALID) ||
               ((current.state == ENTRY_PENDING) && (decide_req.op.op != OP_TICK_COMMIT))) &&
        (current.port == expected.port) && (current.tag == expected.tag) &&
        (current.tick_time == expected.tick_time);

    win_found        = tree_found || (pending_counted != '0);
    win_ok           = !win_found || present;
    win_tick         = expected;
    win_tick.pending = current.state == ENTRY_PENDING;
    win_tick.matched = current.matched;
  end
  /* verilator lint_on UNUSEDSIGNAL */

  assign flush = stage_valid_q[DECIDE] && takes_winner(decide_req.op.op) && !win_ok;

  // --------------------------------------------------------------------------
  // Decision
  // --------------------------------------------------------------------------

  gsb_entry_t              ways_next   [NW];
  logic              [1:0] row_changed;
  logic              [NW-1:0] way_inserted;
  corr_stash_write_t       write_a;
  corr_stash_write_t       write_b;
  logic                    alloc;
  corr_stash_entry_t       alloc_entry;
  corr_rsp_t               rsp;
  logic                    rsp_push;
  corr_events_t            ev;

  gsb_corr_decide #(
      .CFG(CFG)
  ) u_decide (
      .req         (decide_req),
      .rows        (decide_rows),
      .reclaim     (decide_reclaim),
      .stale       (decide_stale),
      .free        (decide_free),
      .own_found   (decide_own_found),
      .own_index   (decide_own_index),
      .win_found   (win_found),
      .win_index   (win_index),
      .win_tick    (win_tick),
      .ways_next   (ways_next),
      .row_changed (row_changed),
      .way_inserted(way_inserted),
      .write_a     (write_a),
      .write_b     (write_b),
      .alloc       (alloc),
      .alloc_entry (alloc_entry),
      .rsp         (rsp),
      .rsp_push    (rsp_push),
      .events      (ev)
  );

  // --------------------------------------------------------------------------
  // Write-back
  // --------------------------------------------------------------------------

  logic         decided;
  logic         wb_valid_q;
  corr_rsp_t    wb_rsp_q;
  logic         wb_rsp_push_q;
  corr_events_t wb_events_q;

  assign decided = stage_valid_q[DECIDE] && !flush;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_valid_q       <= 1'b0;
      wb_we_q[0]       <= 1'b0;
      wb_we_q[1]       <= 1'b0;
      wb_rsp_push_q    <= 1'b0;
      stash_write_a_q  <= '0;
      stash_write_b_q  <= '0;
      stash_alloc_q    <= 1'b0;
      wb_events_q      <= '0;
      decide_hit_q     <= '0;
      wb_added_q       <= 1'b0;
      wb_added_alloc_q <= 1'b0;
    end else begin
      wb_valid_q <= decided;
      wb_we_q[0] <= decided && row_changed[0];
      wb_we_q[1] <= decided && row_changed[1];
      decide_hit_q[0] <= decided && row_changed[0] &&
          (stage_left_q[DECIDE] == stage_left_q[DECIDE-1]);
      decide_hit_q[1] <= decided && row_changed[1] &&
          (stage_right_q[DECIDE] == stage_right_q[DECIDE-1]);
      wb_rsp_push_q <= decided && rsp_push;
      stash_write_a_q <= '0;
      stash_write_b_q <= '0;
      if (decided && write_a.valid && (32'(write_a.index) >= NW)) begin
        stash_write_a_q       <= write_a;
        stash_write_a_q.index <= STASH_IDX_W'(32'(write_a.index) - NW);
      end
      if (decided && write_b.valid && (32'(write_b.index) >= NW)) begin
        stash_write_b_q       <= write_b;
        stash_write_b_q.index <= STASH_IDX_W'(32'(write_b.index) - NW);
      end
      stash_alloc_q <= decided && alloc;
      wb_events_q <= decided ? ev : '0;
      wb_events_q.operation <= issue && !replaying;

      // Tick added for the pending slots behind: an insert's entry, or a
      // tick commit's own entry made VALID
      wb_added_q <= decided && ((way_inserted != '0) || alloc ||
                                (write_a.valid && (write_a.state == ENTRY_VALID) &&
                                 (decide_req.op.op == OP_TICK_COMMIT)));
      wb_added_alloc_q <= alloc;
    end
  end

  always_ff @(posedge clk) begin
    wb_sub_q[0]         <= sub_of(stage_left_q[DECIDE]);
    wb_sub_q[1]         <= sub_of(stage_right_q[DECIDE]);
    wb_row_q[0]         <= row_of(stage_left_q[DECIDE]);
    wb_row_q[1]         <= row_of(stage_right_q[DECIDE]);
    stash_alloc_entry_q <= alloc_entry;
    wb_rsp_q            <= rsp;
    wb_added_slot_q     <= SIW'(write_a.index);
    for (int i = 0; i < NW; i++) if (way_inserted[i]) wb_added_slot_q <= SIW'(i);
    for (int h = 0; h < 2; h++) begin
      wb_fresh_q[h] <= way_inserted[h*WAYS+:WAYS];
      for (int w = 0; w < WAYS; w++) wb_data_q[h][w*ENTRY_W+:ENTRY_W] <= ways_next[h*WAYS+w];
    end
  end

  // --------------------------------------------------------------------------
  // Results, events and token release
  // --------------------------------------------------------------------------

  logic out_full;
  logic out_empty;

  gsb_fifo #(
      .T    (corr_rsp_t),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk  (clk),
      .rst_n(rst_n),
      .push (wb_rsp_push_q),
      .wdata(wb_rsp_q),
      .full (out_full),
      .pop  (out_pop),
      .rdata(out_rsp),
      .empty(out_empty),
      .count(out_count)
  );

  assign out_valid = !out_empty;

  // Events leave through a register, since the counters add them over banks
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      events <= '0;
    end else begin
      events         <= wb_events_q;
      events.expired <= wb_events_q.expired + stash_expired;
      events.stale   <= wb_events_q.stale + stash_stale;
    end
  end

  assign tick_done     = wb_valid_q && ((stage_req_q[WRITE].op.op == OP_TICK_COMMIT) ||
                                        (stage_req_q[WRITE].op.op == OP_RETRACT));
  assign tick_done_gen = stage_req_q[WRITE].op.gen;

  always_comb begin
    idle = queue_empty && !init_q && out_empty && !replaying && !flush_q;
    for (int k = 0; k < DEPTH; k++) if (stage_valid_q[k]) idle = 1'b0;
  end

  logic unused;
  assign unused = ^{queue_count, now.epoch, now.locked, stash_entries[0]};

  // --------------------------------------------------------------------------
  // Duplicate check
  // --------------------------------------------------------------------------

`ifdef FORMAL
  `define GSB_CORR_DUP_CHECK
`endif
`ifndef SYNTHESIS
  `define GSB_CORR_DUP_CHECK
`endif

`ifdef GSB_CORR_DUP_CHECK
  gsb_corr_dup_check #(
      .CFG(CFG)
  ) u_dup_check (
      .clk          (clk),
      .rst_n        (rst_n),
      .now64        (now64),
      .wb_valid     (wb_valid_q),
      .wb_rows      (wb_data_q),
      .wb_left      (stage_left_q[WRITE]),
      .wb_right     (stage_right_q[WRITE]),
      .stash_entries(stash_entries)
  );
`endif
  `undef GSB_CORR_DUP_CHECK

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  // A lookup, order commit or sweep leaves every field of its ways but the
  // state and the matched flag as it found them
  logic reader_keeps_entries;

  always_comb begin
    reader_keeps_entries = 1'b1;
    for (int i = 0; i < NW; i++) begin
      gsb_entry_t found;
      gsb_entry_t kept;
      found = gsb_entry_t'(decide_rows[i/WAYS][(i%WAYS)*ENTRY_W+:ENTRY_W]);
      kept = ways_next[i];
      kept.state = found.state;
      kept.matched = found.matched;
      if (kept != found) reader_keeps_entries = 1'b0;
    end
  end

  a_ways_are_four :
  assert property (@(posedge clk) WAYS == (1 << WAY_W));

  a_entry_width :
  assert property (@(posedge clk) $bits(gsb_entry_t) == ENTRY_W);

  a_no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !full);

  a_out_never_overflows :
  assert property (@(posedge clk) disable iff (!rst_n) wb_rsp_push_q |-> !out_full);

  a_out_credits :
  assert property (@(posedge clk) disable iff (!rst_n)
    (32'(out_count) + 32'(in_flight)) <= OUT_DEPTH);

  a_out_depth_covers_loop :
  assert property (@(posedge clk) OUT_DEPTH >= DEPTH + 2);

  a_no_op_during_clear :
  assert property (@(posedge clk) disable iff (!rst_n) init_q |-> !issue);

  a_replay_held_buckets :
  assert property (@(posedge clk) disable iff (!rst_n) issue && replaying |-> !hazard);

  a_replay_never_fails :
  assert property (@(posedge clk) disable iff (!rst_n)
    stage_valid_q[DECIDE] && stage_replay_q[DECIDE] |-> !flush);

  a_no_flush_while_replaying :
  assert property (@(posedge clk) disable iff (!rst_n) flush_q |-> !replaying);

  a_reader_keeps_entries :
  assert property (@(posedge clk) disable iff (!rst_n)
    decided && !converts_own(decide_req.op.op) && (decide_req.op.op != OP_INSERT) |->
    reader_keeps_entries);

  a_forward_hit_registered :
  assert property (@(posedge clk) disable iff (!rst_n)
    decide_hit_q == {wb_we_q[1] && (stage_right_q[DECIDE] == stage_right_q[WRITE]),
                     wb_we_q[0] && (stage_left_q[DECIDE] == stage_left_q[WRITE])});

  a_queue_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
    !queue_empty |-> queue_head.op.op inside {OP_INSERT, OP_LOOKUP, OP_TICK_COMMIT, OP_RETRACT, OP_ORDER_COMMIT});
`endif

endmodule
