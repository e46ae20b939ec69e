// ============================================================================
// gsb_corr_flags.sv : per-slot state and candidate flags
// ============================================================================

module gsb_corr_flags
  import gsb_pkg::*;
  import gsb_corr_pkg::*;
#(
    parameter  gsb_cfg_t    CFG      = GSB_CFG_FULL,
    parameter  int unsigned NA       = 4,
    localparam int unsigned WAYS     = CFG.ways,
    localparam int unsigned NW       = 2 * WAYS,
    localparam int unsigned NS       = CFG.stash_depth,
    localparam int unsigned NSLOT    = NW + NS,
    localparam int unsigned SIW      = $clog2(NSLOT),
    localparam int unsigned AIW      = (NA > 1) ? $clog2(NA) : 1,
    localparam int unsigned ROW_BITS = WAYS * ENTRY_W,
    localparam int unsigned SORT_W   = REL_W + 1 + PORT_W
) (
    input logic                               clk,
    input logic              [DEADLINE_W-1:0] now64,
    input logic              [     GEN_W-1:0] first_valid_gen[NUM_SLOTS][CFG.num_groups],
    input logic              [   GROUP_W-1:0] read_group,
    input corr_stash_entry_t                  stash_entries  [       NS],
    input logic              [  ROW_BITS-1:0] rows           [        2],
    input gsb_tbl_op_t                        op,
    input gsb_tbl_op_t                        ahead_op       [       NA],
    input logic              [        NA-1:0] ahead_valid,
    input logic              [     NSLOT-1:0] stored_mask,
    input logic              [        NA-1:0] pending_mask,

    output logic       [      NW-1:0] way_reclaim,
    output logic       [      NW-1:0] way_stale,
    output logic       [      NW-1:0] way_free,
    output logic       [   NSLOT-1:0] stored_candidate,
    output logic       [  SORT_W-1:0] stored_key       [NSLOT],
    output corr_tick_t                stored_tick      [NSLOT],
    output logic       [      NA-1:0] pending_candidate,
    output logic       [  SORT_W-1:0] pending_key      [   NA],
    output logic       [      NA-1:0] pending_not_after,
    output logic       [         2:0] pending_fits     [   NA],
    output logic                      own_found,
    output logic       [     SIW-1:0] own_index,
    output logic                      own_ahead_found,
    output logic       [     AIW-1:0] own_ahead_index
);

  localparam int unsigned LBW = $clog2(CFG.buckets_per_half);

  // --------------------------------------------------------------------------
  // Stash snapshot and group settings
  // --------------------------------------------------------------------------

  corr_stash_entry_t                 snapshot_q [NS];
  logic              [    GEN_W-1:0] group_fvg_q[NUM_SLOTS];

  always_ff @(posedge clk) begin
    snapshot_q <= stash_entries;
    for (int n = 0; n < NUM_SLOTS; n++) begin
      group_fvg_q[n] <= first_valid_gen[n][read_group];
    end
  end

  // --------------------------------------------------------------------------
  // Slot judgement
  // --------------------------------------------------------------------------

  typedef struct packed {
    logic              reclaim;
    logic              stale;
    logic              present;
    logic              candidate;
    logic              own;
    logic [SORT_W-1:0] key;
    corr_tick_t        tick;
  } judged_t;

  logic [DEADLINE_W-1:0] op64;
  logic                  unused_op;

  assign op64      = time64(op.time16);
  assign unused_op = ^{op.epoch, op.locked, op.policy_first, op.sweep_bucket};

  // Tick time relative to the operation, saturated and offset binary so that
  // an unsigned compare orders signed offsets. On equal times a VALID tick
  // comes first, then the lower port, so no two ticks tie.
  function automatic logic [SORT_W-1:0] sort_key(logic [ENTRY_TIME_W-1:0] tick_time,
                                                 logic [ENTRY_TIME_W-1:0] op_time, logic pending,
                                                 logic [PORT_W-1:0] port);
    logic [ENTRY_TIME_W-1:0] rel;
    logic [       REL_W-1:0] sat;
    rel = tick_time - op_time;
    if (rel[ENTRY_TIME_W-1:REL_W-1] == '0 || rel[ENTRY_TIME_W-1:REL_W-1] == '1) begin
      sat = rel[REL_W-1:0];
    end else begin
      sat = rel[ENTRY_TIME_W-1] ? {1'b1, {(REL_W - 1) {1'b0}}} : {1'b0, {(REL_W - 1) {1'b1}}};
    end
    return {~sat[REL_W-1], sat[REL_W-2:0], pending, port};
  endfunction

  // A tick written after the operation's read is judged present, neither
  // reclaimable nor stale, because the operation ahead has just written it.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic judged_t judge(corr_stash_entry_t st, logic match_key, logic written);
    judged_t                 j;
    logic [ENTRY_TIME_W-1:0] op_time;
    logic [ENTRY_TIME_W-1:0] before_diff;
    logic                    is_valid;
    logic                    is_pending;
    logic                    eligible;
    logic                    live;
    logic                    later;
    logic                    earlier_copy;
    logic                    later_copy;

    op_time    = op.time16[ENTRY_TIME_W-1:0];
    match_key  = match_key && (st.group == op.group);
    is_valid   = st.state == ENTRY_VALID;
    is_pending = st.state == ENTRY_PENDING;

    // The deadline itself must have passed too, because the guard takes an
    // age limit near its top past half the serial range of the compare.
    j.reclaim  = !written && is_valid && passed64(now64, st.deadline) &&
        passed64(now64, st.deadline + DEADLINE_W'(GUARD64));
    j.stale = !written && is_pending &&
        passed64(now64, time64(TICK_TIME_W'(st.tick_time)) + DEADLINE_W'(STALE64));
    j.present = (is_valid && !j.reclaim) || (is_pending && !j.stale);
    eligible = !gen_older(st.gen, op.first_valid_gen);
    live = !passed64(op64, st.deadline);
    before_diff = op_time - st.tick_time;
    later = before_diff[ENTRY_TIME_W-1];

    // Copies: the earlier tick must be eligible under the later one's
    // generation and live at the later one's SOF, whichever commits first.
    // The later tick's first-valid generation is read from the live slot
    // table. The earlier tick is still in flight, so its generation has not
    // drained and the later one's slot has not been reused.
    earlier_copy = !later && eligible && live;
    later_copy = later && !gen_older(op.gen, group_fvg_q[gen_slot(st.gen)]) &&
        !passed64(time64(TICK_TIME_W'(st.tick_time)), op.deadline);

    // Tags restart at 0 after a port reset, and a retract held behind a
    // waiting order can meet a later tick of the port with the same tag.
    // The SOF time tells the two apart, because a PENDING entry goes stale
    // long before the stored time wraps.
    j.own = is_pending && j.present && match_key && (st.port == op.port) && (st.tag == op.tag) &&
        (st.tick_time == op_time);
    unique case (op.op)
      OP_LOOKUP, OP_ORDER_COMMIT: j.candidate = j.present && match_key && eligible && live && !later;
      OP_TICK_COMMIT:
      j.candidate = j.present && is_valid && match_key && (earlier_copy || later_copy);
      default: j.candidate = 1'b0;
    endcase
    j.key = sort_key(st.tick_time, op_time, is_pending, st.port);
    j.tick = '{
        pending: is_pending,
        not_after: !later,
        matched: st.matched,
        gen: st.gen,
        tick_time: st.tick_time,
        epoch: st.epoch,
        locked: st.locked,
        port: st.port,
        tag: st.tag
    };
    return j;
  endfunction

  // The tick that an insert or tick commit ahead writes, as an entry
  function automatic corr_stash_entry_t ahead_entry(gsb_tbl_op_t ahead);
    corr_stash_entry_t st;
    st           = '0;
    st.state     = (ahead.op == OP_INSERT) ? ENTRY_PENDING : ENTRY_VALID;
    st.key       = ahead.key[KEY_W-1:LEFT_IDX_LSB];
    st.group     = ahead.group;
    st.gen       = ahead.gen;
    st.tick_time = ahead.time16[ENTRY_TIME_W-1:0];
    st.epoch     = ahead.epoch;
    st.locked    = ahead.locked;
    st.port      = ahead.port;
    st.tag       = ahead.tag;
    st.deadline  = ahead.deadline;
    return st;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // --------------------------------------------------------------------------
  // Stored and pending slots
  // --------------------------------------------------------------------------

  logic       [       NW-1:0] reclaim_c;
  logic       [       NW-1:0] stale_c;
  logic       [       NW-1:0] free_c;
  logic       [    NSLOT-1:0] stored_c;
  logic       [   SORT_W-1:0] stored_key_c [NSLOT];
  corr_tick_t                 stored_tick_c[NSLOT];
  logic       [       NA-1:0] pending_c;
  logic       [   SORT_W-1:0] pending_key_c[   NA];
  logic       [       NA-1:0] not_after_c;
  logic       [          2:0] fits_c       [   NA];
  logic       [    NSLOT-1:0] own_c;
  logic       [       NA-1:0] own_ahead_c;
  logic                       own_found_c;
  logic       [      SIW-1:0] own_index_c;
  logic                       own_ahead_found_c;
  logic       [      AIW-1:0] own_ahead_index_c;

  // A masked slot holds the own entry of a retract or tick commit ahead,
  // which is no longer PENDING when this operation decides
  always_comb begin
    gsb_entry_t        way;
    corr_stash_entry_t st;
    logic              match_key;
    logic              adds;
    logic [       2:0] fits;
    judged_t           j;

    for (int i = 0; i < NSLOT; i++) begin
      if (i < NW) begin
        way          = gsb_entry_t'(rows[i/WAYS][(i%WAYS)*ENTRY_W+:ENTRY_W]);
        st           = '0;
        st.state     = way.state;
        st.matched   = way.matched;
        st.group     = way.group;
        st.gen       = way.gen;
        st.tick_time = way.tick_time;
        st.epoch     = way.epoch;
        st.locked    = way.locked;
        st.port      = way.port;
        st.tag       = way.tag;
        st.deadline  = way.deadline;
        // With fewer than 1,024 buckets a half, the index bits above the
        // bucket number are neither stored nor compared, so such keys alias.
        if (i < WAYS) begin
          match_key = (way.key_hi == op.key[KEY_W-1:KEY_HI_LSB]) &&
                      (way.key_alt == op.key[RIGHT_IDX_LSB+:BUCKET_W]);
        end else begin
          match_key = (way.key_hi == op.key[KEY_W-1:KEY_HI_LSB]) &&
                      (way.key_alt == op.key[LEFT_IDX_LSB+:BUCKET_W]);
        end
      end else begin
        st        = snapshot_q[i-NW];
        match_key = st.key == op.key[KEY_W-1:LEFT_IDX_LSB];
      end
      j = judge(st, match_key, 1'b0);
      if (i < NW) begin
        reclaim_c[i] = j.reclaim;
        stale_c[i]   = j.stale;
        free_c[i]    = !j.present;
      end
      own_c[i]         = j.own;
      stored_c[i]      = j.candidate && !stored_mask[i];
      stored_key_c[i]  = j.key;
      stored_tick_c[i] = j.tick;
    end

    // Pending slot v is the tick that the insert or tick commit v + 1 places
    // ahead may write after this operation's read. Its key is compared as
    // each of its possible places would compare it.
    for (int v = 0; v < NA; v++) begin
      st = ahead_entry(ahead_op[v]);
      adds = ahead_valid[v] &&
          ((ahead_op[v].op == OP_INSERT) || (ahead_op[v].op == OP_TICK_COMMIT));
      fits[FIT_LEFT] = (ahead_op[v].key[KEY_W-1:KEY_HI_LSB] == op.key[KEY_W-1:KEY_HI_LSB]) &&
          (ahead_op[v].key[RIGHT_IDX_LSB+:BUCKET_W] == op.key[RIGHT_IDX_LSB+:BUCKET_W]) &&
          (ahead_op[v].key[LEFT_IDX_LSB+:LBW] == op.key[LEFT_IDX_LSB+:LBW]);
      fits[FIT_RIGHT] = (ahead_op[v].key[KEY_W-1:KEY_HI_LSB] == op.key[KEY_W-1:KEY_HI_LSB]) &&
          (ahead_op[v].key[LEFT_IDX_LSB+:BUCKET_W] == op.key[LEFT_IDX_LSB+:BUCKET_W]) &&
          (ahead_op[v].key[RIGHT_IDX_LSB+:LBW] == op.key[RIGHT_IDX_LSB+:LBW]);
      fits[FIT_STASH] = st.key == op.key[KEY_W-1:LEFT_IDX_LSB];
      j = judge(st, adds && (fits != '0), 1'b1);
      own_ahead_c[v]   = j.own;
      pending_c[v]     = j.candidate && !pending_mask[v];
      pending_key_c[v] = j.key;
      not_after_c[v]   = j.tick.not_after;
      fits_c[v]        = fits;
    end
  end

  // Own entry, as read or pending. A tick is inserted once, so at most one
  // of the two is found.
  always_comb begin
    own_found_c = 1'b0;
    own_index_c = '0;
    for (int i = NSLOT - 1; i >= 0; i--) begin
      if (own_c[i]) begin
        own_found_c = 1'b1;
        own_index_c = SIW'(i);
      end
    end
    own_ahead_found_c = 1'b0;
    own_ahead_index_c = '0;
    for (int v = NA - 1; v >= 0; v--) begin
      if (own_ahead_c[v]) begin
        own_ahead_found_c = 1'b1;
        own_ahead_index_c = AIW'(v);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Flag register
  // --------------------------------------------------------------------------

  // The flags are registered before the selection tree, whose first level
  // would not fit in the same cycle as the time compares
  always_ff @(posedge clk) begin
    way_reclaim       <= reclaim_c;
    way_stale         <= stale_c;
    way_free          <= free_c;
    stored_candidate  <= stored_c;
    stored_key        <= stored_key_c;
    stored_tick       <= stored_tick_c;
    pending_candidate <= pending_c;
    pending_key       <= pending_key_c;
    pending_not_after <= not_after_c;
    pending_fits      <= fits_c;
    own_found         <= own_found_c;
    own_index         <= own_index_c;
    own_ahead_found   <= own_ahead_found_c;
    own_ahead_index   <= own_ahead_index_c;
  end

endmodule
