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
  localparam int unsigned QW = $clog2(CFG.bank_queue_depth + 1);
  // A result holds its credit from issue to pop (DEPTH stages, the push
  // register and the pick cycle) and may wait one pick for each other bank,
  // so the bank still issues every cycle through that wait.
  localparam int unsigned MERGE_WAIT = CFG.table_banks - 1;
  localparam int unsigned OUT_DEPTH = DEPTH + 2 + MERGE_WAIT;
  localparam int unsigned OW = $clog2(OUT_DEPTH + 1);
  localparam int unsigned SORT_W = REL_W + 1;
  localparam int unsigned SWEEP_W = $clog2(SAMPLE_PERIOD);

  typedef logic [LBW-1:0] bucket_t;

  // State and matched flag of every way of a row, the only fields that a
  // lookup, order commit or sweep changes
  typedef struct packed {
    gsb_entry_state_e state;
    logic             matched;
  } way_dynamic_t;

  typedef way_dynamic_t [WAYS-1:0] row_dynamic_t;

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

  function automatic row_dynamic_t dynamic_of(logic [ROW_BITS-1:0] row);
    row_dynamic_t dynamic;
    for (int w = 0; w < WAYS; w++) begin
      gsb_entry_t way;
      way = gsb_entry_t'(row[w*ENTRY_W+:ENTRY_W]);
      dynamic[w].state = way.state;
      dynamic[w].matched = way.matched;
    end
    return dynamic;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [ROW_BITS-1:0] with_dynamic(logic [ROW_BITS-1:0] row,
                                                       row_dynamic_t dynamic);
    logic [ROW_BITS-1:0] result;
    result = row;
    for (int w = 0; w < WAYS; w++) begin
      gsb_entry_t way;
      way = gsb_entry_t'(row[w*ENTRY_W+:ENTRY_W]);
      way.state = dynamic[w].state;
      way.matched = dynamic[w].matched;
      result[w*ENTRY_W+:ENTRY_W] = way;
    end
    return result;
  endfunction

  // Operations that add, commit or free a tick hold their buckets
  function automatic logic holds_buckets(gsb_op_e op);
    return (op == OP_INSERT) || (op == OP_TICK_COMMIT) || (op == OP_RETRACT);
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
  // Table clear, sweeper and issue
  // --------------------------------------------------------------------------

  logic                       init_q;
  logic      [       RAW-1:0] init_row_q;
  logic      [   SWEEP_W-1:0] sweep_timer_q;
  logic                       sweep_due_q;
  bucket_t                    sweep_bucket_q;

  logic                       stage_valid_q   [DEPTH];
  logic                       stage_holds_q   [DEPTH];
  corr_req_t                  stage_req_q     [DEPTH];
  bucket_t                    stage_left_q    [DEPTH];
  bucket_t                    stage_right_q   [DEPTH];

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

  always_comb begin
    issue_req = queue_head;
    if (sweep_due_q) begin
      issue_req                 = '0;
      issue_req.op.op           = OP_SWEEP;
      issue_req.op.sweep_bucket = BUCKET_W'(sweep_bucket_q);
    end
    issue_left      = sweep_due_q ? sweep_bucket_q : left_of(queue_head.op.key);
    issue_right     = sweep_due_q ? sweep_bucket_q : right_of(queue_head.op.key);
    issue_candidate = !init_q && (sweep_due_q || !queue_empty);

    // An insert, tick commit or retract holds its buckets up to its
    // write-back. Other operations change only state and matched flags, which
    // are forwarded, so the next operation on their buckets follows at once.
    hazard          = 1'b0;
    in_flight       = '0;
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
    issue = issue_candidate && !hazard && !conflict && credit_ok;
  end

  assign queue_pop   = issue && !sweep_due_q;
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
      else if (issue && sweep_due_q) sweep_due_q <= 1'b0;
      if (issue && sweep_due_q) sweep_bucket_q <= sweep_bucket_q + 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Pipeline control
  // --------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 0; k < DEPTH; k++) begin
        stage_valid_q[k] <= 1'b0;
        stage_holds_q[k] <= 1'b0;
      end
    end else begin
      stage_valid_q[0] <= issue;
      stage_holds_q[0] <= issue && holds_buckets(issue_req.op.op);
      for (int k = 1; k < DEPTH; k++) begin
        stage_valid_q[k] <= stage_valid_q[k-1];
        stage_holds_q[k] <= stage_holds_q[k-1];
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

  corr_stash_entry_t                  stash_entries       [NS];
  corr_stash_write_t                  stash_write_a_q;
  corr_stash_write_t                  stash_write_b_q;
  logic                               stash_alloc_q;
  corr_stash_entry_t                  stash_alloc_entry_q;
  logic              [   EVENT_W-1:0] stash_expired;
  logic              [   EVENT_W-1:0] stash_stale;

  // Time in 64 ns units, registered at the bank because it arrives late
  logic              [DEADLINE_W-1:0] now64;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) now64 <= '0;
    else now64 <= time64(time16(now.u));
  end

  gsb_corr_stash #(
      .CFG(CFG)
  ) u_stash (
      .clk        (clk),
      .rst_n      (rst_n),
      .now64      (now64),
      .entries    (stash_entries),
      .write_a    (stash_write_a_q),
      .write_b    (stash_write_b_q),
      .alloc_valid(stash_alloc_q),
      .alloc_entry(stash_alloc_entry_q),
      .count      (stash_count),
      .expired    (stash_expired),
      .stale      (stash_stale)
  );

  // --------------------------------------------------------------------------
  // Stage 2: rows and stash snapshot, per-slot flags
  // --------------------------------------------------------------------------

  logic       [ROW_BITS-1:0] row_q          [    2];
  logic       [      NW-1:0] way_reclaim;
  logic       [      NW-1:0] way_stale;
  logic       [      NW-1:0] way_free;
  logic       [   NSLOT-1:0] slot_candidate;
  logic       [  SORT_W-1:0] slot_key       [NSLOT];
  corr_tick_t                slot_tick      [NSLOT];
  logic                      own_found;
  logic       [     SIW-1:0] own_index;

  gsb_corr_flags #(
      .CFG(CFG)
  ) u_flags (
      .clk            (clk),
      .now64          (now64),
      .first_valid_gen(first_valid_gen),
      .read_group     (stage_req_q[0].op.group),
      .read_row       (read_row),
      .stash_entries  (stash_entries),
      .op             (stage_req_q[1].op),
      .rows           (row_q),
      .way_reclaim    (way_reclaim),
      .way_stale      (way_stale),
      .way_free       (way_free),
      .slot_candidate (slot_candidate),
      .slot_key       (slot_key),
      .slot_tick      (slot_tick),
      .own_found      (own_found),
      .own_index      (own_index)
  );

  // --------------------------------------------------------------------------
  // Selection tree and carried state
  // --------------------------------------------------------------------------

  logic                 win_found;
  logic       [SIW-1:0] win_index;
  corr_tick_t           win_tick;

  gsb_corr_min_tree #(
      .N        (NSLOT),
      .SORT_W   (SORT_W),
      .payload_t(corr_tick_t)
  ) u_tree (
      .clk        (clk),
      .in_valid   (slot_candidate),
      .in_key     (slot_key),
      .in_payload (slot_tick),
      .out_valid  (win_found),
      .out_index  (win_index),
      .out_payload(win_tick)
  );

  typedef struct packed {
    logic [1:0][ROW_BITS-1:0] rows;
    logic [NW-1:0]            reclaim;
    logic [NW-1:0]            stale;
    logic [NW-1:0]            free;
    logic                     own_found;
    logic [SIW-1:0]           own_index;
  } carry_t;

  carry_t carry_q[LEVELS];

  always_ff @(posedge clk) begin
    carry_q[0] <= '{
        rows: {row_q[1], row_q[0]},
        reclaim: way_reclaim,
        stale: way_stale,
        free: way_free,
        own_found: own_found,
        own_index: own_index
    };
    for (int k = 1; k < LEVELS; k++) carry_q[k] <= carry_q[k-1];
  end

  // --------------------------------------------------------------------------
  // Write-back forwarding
  // --------------------------------------------------------------------------

  // Each write-back after an operation's read reaches it as the state and
  // matched flags of the written row, and a matched flag set in the stash
  // after its snapshot as a mask bit. Entry [k] belongs to the operation in
  // stage k + 1. The flags and the selection tree keep the values as read,
  // which stays exact because an operation that changes more holds its
  // buckets (see the issue rule).
  logic                  forward_valid_q[DECIDE] [2];
  row_dynamic_t          forward_row_q  [DECIDE] [2];
  logic         [NS-1:0] stash_set_q    [DECIDE];
  logic         [   1:0] stage_hit      [DECIDE];
  logic         [   1:0] decide_hit_q;
  row_dynamic_t          wb_dynamic     [     2];
  logic         [NS-1:0] stash_set;

  always_comb begin
    for (int h = 0; h < 2; h++) wb_dynamic[h] = dynamic_of(wb_data_q[h]);
    for (int k = 0; k < DECIDE; k++) begin
      stage_hit[k][0] = wb_we_q[0] && (stage_left_q[k] == stage_left_q[WRITE]);
      stage_hit[k][1] = wb_we_q[1] && (stage_right_q[k] == stage_right_q[WRITE]);
    end
    for (int j = 0; j < NS; j++) begin
      stash_set[j] = (stash_write_a_q.valid && (32'(stash_write_a_q.index) == j) &&
                      (stash_write_a_q.state == ENTRY_VALID) && stash_write_a_q.matched) ||
          (stash_write_b_q.valid && (32'(stash_write_b_q.index) == j) &&
           (stash_write_b_q.state == ENTRY_VALID) && stash_write_b_q.matched);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 0; k < DECIDE; k++) begin
        forward_valid_q[k][0] <= 1'b0;
        forward_valid_q[k][1] <= 1'b0;
      end
    end else begin
      for (int h = 0; h < 2; h++) begin
        forward_valid_q[0][h] <= stage_hit[0][h];
        for (int k = 1; k < DECIDE; k++) begin
          forward_valid_q[k][h] <= stage_hit[k][h] || forward_valid_q[k-1][h];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int h = 0; h < 2; h++) begin
      forward_row_q[0][h] <= wb_dynamic[h];
      for (int k = 1; k < DECIDE; k++) begin
        forward_row_q[k][h] <= stage_hit[k][h] ? wb_dynamic[h] : forward_row_q[k-1][h];
      end
    end
    stash_set_q[0] <= stash_set;
    for (int k = 1; k < DECIDE; k++) stash_set_q[k] <= stash_set_q[k-1] | stash_set;
  end

  // Rows and winner as they stand at the decision. The write-back of the
  // operation just ahead is applied here, its match registered a cycle early.
  carry_t                         decide;
  logic       [1:0][ROW_BITS-1:0] decide_rows;
  corr_tick_t                     decide_win;

  always_comb begin
    logic         [NS-1:0] stash_now;
    row_dynamic_t          rows_now  [2];
    for (int h = 0; h < 2; h++) begin
      decide_rows[h] = decide.rows[h];
      if (decide_hit_q[h]) begin
        decide_rows[h] = with_dynamic(decide.rows[h], wb_dynamic[h]);
      end else if (forward_valid_q[DECIDE-1][h]) begin
        decide_rows[h] = with_dynamic(decide.rows[h], forward_row_q[DECIDE-1][h]);
      end
    end
    stash_now   = stash_set_q[DECIDE-1] | stash_set;
    rows_now[0] = dynamic_of(decide_rows[0]);
    rows_now[1] = dynamic_of(decide_rows[1]);
    decide_win  = win_tick;
    for (int i = 0; i < NW; i++) begin
      if ((32'(win_index) == i) && rows_now[i/WAYS][i%WAYS].matched) decide_win.matched = 1'b1;
    end
    for (int j = 0; j < NS; j++) begin
      if ((32'(win_index) == NW + j) && stash_now[j]) decide_win.matched = 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Decision
  // --------------------------------------------------------------------------

  corr_req_t               decide_req;
  gsb_entry_t              ways_next   [NW];
  logic              [1:0] row_changed;
  corr_stash_write_t       write_a;
  corr_stash_write_t       write_b;
  logic                    alloc;
  corr_stash_entry_t       alloc_entry;
  corr_rsp_t               rsp;
  logic                    rsp_push;
  corr_events_t            ev;

  assign decide     = carry_q[LEVELS-1];
  assign decide_req = stage_req_q[DECIDE];

  gsb_corr_decide #(
      .CFG(CFG)
  ) u_decide (
      .req        (decide_req),
      .rows       (decide_rows),
      .reclaim    (decide.reclaim),
      .stale      (decide.stale),
      .free       (decide.free),
      .own_found  (decide.own_found),
      .own_index  (decide.own_index),
      .win_found  (win_found),
      .win_index  (win_index),
      .win_tick   (decide_win),
      .ways_next  (ways_next),
      .row_changed(row_changed),
      .write_a    (write_a),
      .write_b    (write_b),
      .alloc      (alloc),
      .alloc_entry(alloc_entry),
      .rsp        (rsp),
      .rsp_push   (rsp_push),
      .events     (ev)
  );

  // --------------------------------------------------------------------------
  // Write-back
  // --------------------------------------------------------------------------

  logic         wb_valid_q;
  corr_rsp_t    wb_rsp_q;
  logic         wb_rsp_push_q;
  corr_events_t wb_events_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_valid_q      <= 1'b0;
      wb_we_q[0]      <= 1'b0;
      wb_we_q[1]      <= 1'b0;
      wb_rsp_push_q   <= 1'b0;
      stash_write_a_q <= '0;
      stash_write_b_q <= '0;
      stash_alloc_q   <= 1'b0;
      wb_events_q     <= '0;
      decide_hit_q    <= '0;
    end else begin
      wb_valid_q <= stage_valid_q[DECIDE];
      wb_we_q[0] <= stage_valid_q[DECIDE] && row_changed[0];
      wb_we_q[1] <= stage_valid_q[DECIDE] && row_changed[1];
      decide_hit_q[0] <= stage_valid_q[DECIDE] && row_changed[0] &&
          (stage_left_q[DECIDE] == stage_left_q[DECIDE-1]);
      decide_hit_q[1] <= stage_valid_q[DECIDE] && row_changed[1] &&
          (stage_right_q[DECIDE] == stage_right_q[DECIDE-1]);
      wb_rsp_push_q <= stage_valid_q[DECIDE] && rsp_push;
      stash_write_a_q <= '0;
      stash_write_b_q <= '0;
      if (stage_valid_q[DECIDE] && write_a.valid && (32'(write_a.index) >= NW)) begin
        stash_write_a_q       <= write_a;
        stash_write_a_q.index <= STASH_IDX_W'(32'(write_a.index) - NW);
      end
      if (stage_valid_q[DECIDE] && write_b.valid && (32'(write_b.index) >= NW)) begin
        stash_write_b_q       <= write_b;
        stash_write_b_q.index <= STASH_IDX_W'(32'(write_b.index) - NW);
      end
      stash_alloc_q <= stage_valid_q[DECIDE] && alloc;
      wb_events_q <= stage_valid_q[DECIDE] ? ev : '0;
      wb_events_q.operation <= issue;
    end
  end

  always_ff @(posedge clk) begin
    wb_sub_q[0]         <= sub_of(stage_left_q[DECIDE]);
    wb_sub_q[1]         <= sub_of(stage_right_q[DECIDE]);
    wb_row_q[0]         <= row_of(stage_left_q[DECIDE]);
    wb_row_q[1]         <= row_of(stage_right_q[DECIDE]);
    stash_alloc_entry_q <= alloc_entry;
    wb_rsp_q            <= rsp;
    for (int h = 0; h < 2; h++) begin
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
    idle = queue_empty && !init_q && out_empty;
    for (int k = 0; k < DEPTH; k++) if (stage_valid_q[k]) idle = 1'b0;
  end

  logic unused;
  assign unused = ^{queue_count, wb_valid_q, now.epoch, now.locked};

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

  a_held_buckets :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> !hazard);

  a_reader_keeps_entries :
  assert property (@(posedge clk) disable iff (!rst_n)
    stage_valid_q[DECIDE] && !stage_holds_q[DECIDE] |-> reader_keeps_entries);

  a_forward_hit_registered :
  assert property (@(posedge clk) disable iff (!rst_n)
    decide_hit_q == {wb_we_q[1] && (stage_right_q[DECIDE] == stage_right_q[WRITE]),
                     wb_we_q[0] && (stage_left_q[DECIDE] == stage_left_q[WRITE])});

  a_queue_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
    !queue_empty |-> queue_head.op.op inside {OP_INSERT, OP_LOOKUP, OP_TICK_COMMIT, OP_RETRACT, OP_ORDER_COMMIT});
`endif

endmodule
