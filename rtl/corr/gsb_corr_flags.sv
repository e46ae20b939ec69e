// ============================================================================
// gsb_corr_flags.sv : per-slot state and candidate flags
// ============================================================================

module gsb_corr_flags
  import gsb_pkg::*;
  import gsb_corr_pkg::*;
#(
    parameter  gsb_cfg_t    CFG      = GSB_CFG_FULL,
    localparam int unsigned WAYS     = CFG.ways,
    localparam int unsigned NW       = 2 * WAYS,
    localparam int unsigned NS       = CFG.stash_depth,
    localparam int unsigned NSLOT    = NW + NS,
    localparam int unsigned SIW      = $clog2(NSLOT),
    localparam int unsigned ROW_BITS = WAYS * ENTRY_W,
    localparam int unsigned SORT_W   = REL_W + 1
) (
    input logic                               clk,
    input logic              [DEADLINE_W-1:0] now64,
    input logic              [     GEN_W-1:0] first_valid_gen[NUM_SLOTS][CFG.num_groups],
    input logic              [   GROUP_W-1:0] read_group,
    input logic              [  ROW_BITS-1:0] read_row       [        2],
    input corr_stash_entry_t                  stash_entries  [       NS],
    input gsb_tbl_op_t                        op,

    output logic       [ROW_BITS-1:0] rows          [    2],
    output logic       [      NW-1:0] way_reclaim,
    output logic       [      NW-1:0] way_stale,
    output logic       [      NW-1:0] way_free,
    output logic       [   NSLOT-1:0] slot_candidate,
    output logic       [  SORT_W-1:0] slot_key      [NSLOT],
    output corr_tick_t                slot_tick     [NSLOT],
    output logic                      own_found,
    output logic       [     SIW-1:0] own_index
);

  // --------------------------------------------------------------------------
  // Rows, stash snapshot and group settings
  // --------------------------------------------------------------------------

  corr_stash_entry_t                snapshot_q [       NS];
  logic              [   GEN_W-1:0] group_fvg_q[NUM_SLOTS];

  logic              [ROW_BITS-1:0] row_q      [        2];

  always_ff @(posedge clk) begin
    row_q[0]   <= read_row[0];
    row_q[1]   <= read_row[1];
    snapshot_q <= stash_entries;
    for (int n = 0; n < NUM_SLOTS; n++) begin
      group_fvg_q[n] <= first_valid_gen[n][read_group];
    end
  end

  // --------------------------------------------------------------------------
  // Per-slot flags
  // --------------------------------------------------------------------------

  logic       [DEADLINE_W-1:0] op64;
  logic       [     NSLOT-1:0] slot_own;
  logic       [        NW-1:0] reclaim_c;
  logic       [        NW-1:0] stale_c;
  logic       [        NW-1:0] free_c;
  logic       [     NSLOT-1:0] candidate_c;
  logic       [    SORT_W-1:0] key_c       [NSLOT];
  corr_tick_t                  tick_c      [NSLOT];
  logic                        own_found_c;
  logic       [       SIW-1:0] own_index_c;
  logic                        unused_op;

  assign op64      = time64(op.time16);
  assign unused_op = ^{op.epoch, op.locked, op.policy_first, op.sweep_bucket};

  function automatic logic [SORT_W-1:0] sort_key(logic [ENTRY_TIME_W-1:0] tick_time,
                                                 logic [ENTRY_TIME_W-1:0] op_time, logic pending);
    logic [ENTRY_TIME_W-1:0] rel;
    logic [       REL_W-1:0] sat;
    rel = tick_time - op_time;
    if (rel[ENTRY_TIME_W-1:REL_W-1] == '0 || rel[ENTRY_TIME_W-1:REL_W-1] == '1) begin
      sat = rel[REL_W-1:0];
    end else begin
      sat = rel[ENTRY_TIME_W-1] ? {1'b1, {(REL_W - 1) {1'b0}}} : {1'b0, {(REL_W - 1) {1'b1}}};
    end
    // offset binary so that an unsigned compare orders signed offsets
    return {~sat[REL_W-1], sat[REL_W-2:0], pending};
  endfunction

  // The local copies of the operation and the entry use only some fields
  /* verilator lint_off UNUSEDSIGNAL */
  always_comb begin
    logic [ENTRY_TIME_W-1:0] op_time;
    logic [ENTRY_TIME_W-1:0] before_diff;
    logic match_key;
    logic eligible;
    logic live;
    logic later;
    logic earlier_copy;
    logic later_copy;
    logic present;
    logic is_valid;
    logic is_pending;
    logic reclaim;
    logic stale;
    gsb_entry_t way;
    corr_stash_entry_t st;

    op_time = op.time16[ENTRY_TIME_W-1:0];
    for (int i = 0; i < NSLOT; i++) begin
      if (i < NW) begin
        way          = gsb_entry_t'(row_q[i/WAYS][(i%WAYS)*ENTRY_W+:ENTRY_W]);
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
      match_key = match_key && (st.group == op.group);
      is_valid = st.state == ENTRY_VALID;
      is_pending = st.state == ENTRY_PENDING;
      // The deadline itself must have passed too, because the guard takes an
      // age limit near its top past half the serial range of the compare.
      reclaim = is_valid && passed64(now64, st.deadline) &&
          passed64(now64, st.deadline + DEADLINE_W'(GUARD64));
      stale = is_pending &&
          passed64(now64, time64(TICK_TIME_W'(st.tick_time)) + DEADLINE_W'(STALE64));
      present = (is_valid && !reclaim) || (is_pending && !stale);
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

      if (i < NW) begin
        reclaim_c[i] = reclaim;
        stale_c[i]   = stale;
        free_c[i]    = !present;
      end

      // Tags restart at 0 after a port reset, and a retract held behind a
      // waiting order can meet a later tick of the port with the same tag.
      // The SOF time tells the two apart, because a PENDING entry goes stale
      // long before the stored time wraps.
      slot_own[i] = is_pending && present && match_key && (st.port == op.port) &&
          (st.tag == op.tag) && (st.tick_time == op_time);
      unique case (op.op)
        OP_LOOKUP, OP_ORDER_COMMIT:
        candidate_c[i] = present && match_key && eligible && live && !later;
        OP_TICK_COMMIT:
        candidate_c[i] = present && is_valid && match_key && (earlier_copy || later_copy);
        default: candidate_c[i] = 1'b0;
      endcase
      key_c[i] = sort_key(st.tick_time, op_time, is_pending);
      tick_c[i] = '{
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
    end

    own_found_c = 1'b0;
    own_index_c = '0;
    for (int i = NSLOT - 1; i >= 0; i--) begin
      if (slot_own[i]) begin
        own_found_c = 1'b1;
        own_index_c = SIW'(i);
      end
    end
  end
  /* verilator lint_on UNUSEDSIGNAL */

  // --------------------------------------------------------------------------
  // Flag register
  // --------------------------------------------------------------------------

  // The flags are registered before the selection tree, whose first level
  // would not fit in the same cycle as the time compares
  always_ff @(posedge clk) begin
    rows           <= row_q;
    way_reclaim    <= reclaim_c;
    way_stale      <= stale_c;
    way_free       <= free_c;
    slot_candidate <= candidate_c;
    slot_key       <= key_c;
    slot_tick      <= tick_c;
    own_found      <= own_found_c;
    own_index      <= own_index_c;
  end

endmodule
