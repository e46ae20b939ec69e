// ============================================================================
// gsb_corr_decide.sv : bank decision and way updates per operation
// ============================================================================

module gsb_corr_decide
  import gsb_pkg::*;
  import gsb_corr_pkg::*;
#(
    parameter  gsb_cfg_t    CFG      = GSB_CFG_FULL,
    localparam int unsigned WAYS     = CFG.ways,
    localparam int unsigned NW       = 2 * WAYS,
    localparam int unsigned NSLOT    = NW + CFG.stash_depth,
    localparam int unsigned SIW      = $clog2(NSLOT),
    localparam int unsigned ROW_BITS = WAYS * ENTRY_W
) (
    input corr_req_t                          req,
    input logic       [    1:0][ROW_BITS-1:0] rows,
    input logic       [ NW-1:0]               reclaim,
    input logic       [ NW-1:0]               stale,
    input logic       [ NW-1:0]               free,
    input logic                               own_found,
    input logic       [SIW-1:0]               own_index,
    input logic                               win_found,
    input logic       [SIW-1:0]               win_index,
    input corr_tick_t                         win_tick,

    output gsb_entry_t              ways_next  [NW],
    output logic              [1:0] row_changed,
    output logic              [NW-1:0] way_inserted,
    output corr_stash_write_t       write_a,
    output corr_stash_write_t       write_b,
    output logic                    alloc,
    output corr_stash_entry_t       alloc_entry,
    output corr_rsp_t               rsp,
    output logic                    rsp_push,
    output corr_events_t            events
);

  function automatic gsb_entry_t way_of(int unsigned i);
    return gsb_entry_t'(rows[i/WAYS][(i%WAYS)*ENTRY_W+:ENTRY_W]);
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  always_comb begin
    gsb_tbl_op_t           op;
    logic        [WAY_W:0] free_left;
    logic        [WAY_W:0] free_right;
    logic        [ NW-1:0] insert_way;
    gsb_entry_t            fresh;

    op             = req.op;
    row_changed    = '0;
    write_a        = '0;
    write_b        = '0;
    alloc          = 1'b0;
    rsp            = '0;
    rsp.req        = rsp_req_of(req);
    rsp.tick       = win_tick;
    rsp_push       = 1'b0;
    events         = '0;
    events.stale   = '0;
    events.expired = '0;

    // Reclaim in the write-back. A way that a forwarded write-back has
    // already freed is neither freed nor counted again.
    for (int i = 0; i < NW; i++) begin
      ways_next[i] = way_of(i);
      if ((reclaim[i] && (ways_next[i].state == ENTRY_VALID)) ||
          (stale[i] && (ways_next[i].state == ENTRY_PENDING))) begin
        ways_next[i].state  = ENTRY_FREE;
        row_changed[i/WAYS] = 1'b1;
        if (reclaim[i] && !ways_next[i].matched) events.expired += 1'b1;
        if (stale[i]) events.stale += 1'b1;
      end
    end

    fresh                 = '0;
    fresh.state           = ENTRY_PENDING;
    fresh.key_hi          = op.key[KEY_W-1:KEY_HI_LSB];
    fresh.group           = op.group;
    fresh.gen             = op.gen;
    fresh.tick_time       = op.time16[ENTRY_TIME_W-1:0];
    fresh.epoch           = op.epoch;
    fresh.locked          = op.locked;
    fresh.port            = op.port;
    fresh.tag             = op.tag;
    fresh.deadline        = op.deadline;

    alloc_entry           = '0;
    alloc_entry.state     = ENTRY_PENDING;
    alloc_entry.key       = op.key[KEY_W-1:LEFT_IDX_LSB];
    alloc_entry.group     = op.group;
    alloc_entry.gen       = op.gen;
    alloc_entry.tick_time = op.time16[ENTRY_TIME_W-1:0];
    alloc_entry.epoch     = op.epoch;
    alloc_entry.locked    = op.locked;
    alloc_entry.port      = op.port;
    alloc_entry.tag       = op.tag;
    alloc_entry.deadline  = op.deadline;

    free_left             = '0;
    free_right            = '0;
    for (int i = 0; i < WAYS; i++) begin
      free_left += (WAY_W + 1)'(free[i]);
      free_right += (WAY_W + 1)'(free[WAYS+i]);
    end

    insert_way = '0;
    way_inserted = '0;
    unique case (op.op)
      OP_INSERT: begin
        if (free_left != '0 && free_left >= free_right) begin
          for (int i = WAYS - 1; i >= 0; i--) if (free[i]) insert_way = NW'(1) << i;
          fresh.key_alt = op.key[RIGHT_IDX_LSB+:BUCKET_W];
        end else if (free_right != '0) begin
          for (int i = WAYS - 1; i >= 0; i--) if (free[WAYS+i]) insert_way = NW'(1) << (WAYS + i);
          fresh.key_alt = op.key[LEFT_IDX_LSB+:BUCKET_W];
        end else begin
          alloc = 1'b1;
        end
        for (int i = 0; i < NW; i++) begin
          if (insert_way[i]) begin
            ways_next[i]        = fresh;
            row_changed[i/WAYS] = 1'b1;
          end
        end
        way_inserted = insert_way;
      end

      OP_LOOKUP: begin
        rsp_push = 1'b1;
        if (win_found && win_tick.pending) begin
          rsp.wait_valid = 1'b1;
          events.waited  = 1'b1;
        end
      end

      OP_TICK_COMMIT: begin
        if (!own_found) begin
          events.table_full = 1'b1;
        end else if (!win_found) begin
          write_a = slot_write(own_index, op.port, op.tag, ENTRY_PENDING, ENTRY_VALID, 1'b0);
        end else if (win_tick.not_after) begin
          events.duplicate = 1'b1;
          write_a = slot_write(own_index, op.port, op.tag, ENTRY_PENDING, ENTRY_FREE, 1'b0);
        end else begin
          events.duplicate = 1'b1;
          write_a =
              slot_write(own_index, op.port, op.tag, ENTRY_PENDING, ENTRY_VALID, win_tick.matched);
          write_b = slot_write(win_index, win_tick.port, win_tick.tag, ENTRY_VALID, ENTRY_FREE,
                               win_tick.matched);
        end
      end

      OP_RETRACT: begin
        events.retract = 1'b1;
        if (own_found) begin
          write_a = slot_write(own_index, op.port, op.tag, ENTRY_PENDING, ENTRY_FREE, 1'b0);
        end
      end

      OP_ORDER_COMMIT: begin
        rsp_push = 1'b1;
        if (!win_found) begin
          events.unmatched = 1'b1;
        end else if (win_tick.pending) begin
          rsp.wait_valid = 1'b1;
          events.waited  = 1'b1;
        end else if (op.policy_first && win_tick.matched) begin
          events.repeated = 1'b1;
        end else begin
          rsp.sample_valid = 1'b1;
          write_a =
              slot_write(win_index, win_tick.port, win_tick.tag, ENTRY_VALID, ENTRY_VALID, 1'b1);
        end
      end

      default: ;
    endcase

    // Way targets of the slot writes
    for (int i = 0; i < NW; i++) begin
      if (write_a.valid && (int'(write_a.index) == i)) begin
        ways_next[i].state   = write_a.state;
        ways_next[i].matched = write_a.matched;
        row_changed[i/WAYS]  = 1'b1;
      end
      if (write_b.valid && (int'(write_b.index) == i)) begin
        ways_next[i].state   = write_b.state;
        ways_next[i].matched = write_b.matched;
        row_changed[i/WAYS]  = 1'b1;
      end
    end
  end
  /* verilator lint_on UNUSEDSIGNAL */

  // Slot write: ways are written through the row, stash entries by index
  function automatic corr_stash_write_t slot_write(
      logic [SIW-1:0] index, logic [PORT_W-1:0] port, logic [TAG_W-1:0] tag,
      gsb_entry_state_e expect_state, gsb_entry_state_e state, logic matched);
    corr_stash_write_t w;
    w              = '0;
    w.valid        = 1'b1;
    w.index        = STASH_IDX_W'(index);
    w.port         = port;
    w.tag          = tag;
    w.expect_state = expect_state;
    w.state        = state;
    w.matched      = matched;
    return w;
  endfunction

endmodule
