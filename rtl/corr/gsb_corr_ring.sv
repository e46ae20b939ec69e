// ============================================================================
// gsb_corr_ring.sv : per-port in-order ring and retirement
// ============================================================================

module gsb_corr_ring
  import gsb_pkg::*;
  import gsb_corr_pkg::*;
#(
    parameter  gsb_cfg_t    CFG        = GSB_CFG_FULL,
    parameter  int unsigned PORT_INDEX = 0,
    localparam int unsigned NP         = CFG.num_ports
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic [DEADLINE_W-1:0] now64,

    // Descriptors
    input  logic                              push,
    input  corr_ring_entry_t                  push_entry,
    output logic                              full,
    output logic                              almost_full,
    output logic             [RING_IDX_W-1:0] push_index,

    // Verdicts and flush token
    input  logic               vrd_valid,
    input  gsb_verdict_t       vrd,
    output logic               vrd_ready,
    input  logic         [1:0] flush_ahead,

    // Lookup results and order commit results
    input logic           lookup_valid,
    input corr_ring_rsp_t lookup_rsp,
    input logic           commit_valid,
    input corr_ring_rsp_t commit_rsp,

    // Mark of a waited-for tick of this port, two cycles after the read
    input  logic                    mark_ren,
    input  logic [       TAG_W-1:0] mark_tag,
    input  logic [ENTRY_TIME_W-1:0] mark_time,
    output logic                    own_mark_named,
    output logic [  RING_SEQ_W-1:0] own_mark_seq,

    // Retirement of every port
    input  logic [ENTRY_TIME_W-1:0] retired_time    [NP],
    input  logic [  RING_SEQ_W-1:0] retired_seq     [NP],
    input  logic [          NP-1:0] ring_empty,
    output logic [ENTRY_TIME_W-1:0] own_retired_time,
    output logic [  RING_SEQ_W-1:0] own_retired_seq,
    output logic                    own_empty,

    // Table operations
    output logic      op_valid,
    output corr_req_t op_req,
    input  logic      op_grant,

    output logic             release_valid,
    output logic [GEN_W-1:0] release_gen,
    output logic             idle
);

  localparam int unsigned RD = CFG.ring_depth;
  localparam int unsigned RIW = $clog2(RD);
  localparam int unsigned WAIT_W = 1 + $bits(corr_wait_t);
  localparam int unsigned VRD_DEPTH = 8;

  typedef logic [RIW:0] pointer_t;

  typedef struct packed {
    gsb_verdict_kind_e kind;
    logic              good;
    pointer_t          target;
  } verdict_item_t;

  typedef enum logic [1:0] {
    HEAD_IDLE,
    HEAD_READ,
    HEAD_READY
  } head_state_e;

  typedef enum logic [1:0] {
    SLOT_FREE,
    SLOT_IN_FLIGHT,
    SLOT_WAITING
  } slot_state_e;

  // A tick has retired once it has left the ring of its port. A named tick
  // has left when the ring has retired past its sequence number. Otherwise
  // the SOF times stand in for the order in the ring, which holds only while
  // the port's SOF times rise: the tick has left when the ring is empty or its
  // SOF is not after the last one retired. A sequence number fills only the
  // low bits of the mark, above which the tick time is kept.
  //
  // A wait also ends once the tick has gone stale. After a coarse set moves a
  // port's SOF times back, two rings can each hold their head on a tick
  // behind the other's, and only the stale limit breaks that cycle. The tick
  // time is taken in 256 ns units and rounded up, so the wait never ends
  // before the table has stopped seeing the tick.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic retired(
      logic named, logic [ENTRY_TIME_W-1:0] mark, logic [RING_SEQ_W-1:0] head_seq,
      logic [ENTRY_TIME_W-1:0] last_time, logic empty, logic [DEADLINE_W-1:0] time_now);
    logic [  RING_SEQ_W-1:0] ahead;
    logic [ENTRY_TIME_W-1:0] behind;
    logic [  DEADLINE_W-1:0] stale_at;
    ahead    = head_seq - mark[RING_SEQ_W-1:0] - 1'b1;
    behind   = last_time - mark;
    stale_at = {mark[RING_SEQ_W+:DEADLINE_W-2], 2'b11} + DEADLINE_W'(STALE64);
    if (passed64(time_now, stale_at)) return 1'b1;
    if (named) return !ahead[RING_SEQ_W-1];
    return empty || !behind[ENTRY_TIME_W-1];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // --------------------------------------------------------------------------
  // Pointers and per-entry flags
  // --------------------------------------------------------------------------

  pointer_t              head_q;
  pointer_t              tail_q;
  pointer_t              verdict_q;
  pointer_t              flush_end_q;
  logic                  flushing_q;
  logic        [ RD-1:0] is_order_q;
  logic        [ RD-1:0] looked_up_q;
  logic        [ RD-1:0] good_q;
  head_state_e           head_state_q;
  logic                  advance;

  logic        [RIW-1:0] head_index;
  logic        [RIW-1:0] tail_index;
  logic        [RIW-1:0] verdict_index;
  logic                  has_entry;
  logic                  has_verdict;

  assign head_index    = head_q[RIW-1:0];
  assign tail_index    = tail_q[RIW-1:0];
  assign verdict_index = verdict_q[RIW-1:0];
  assign full          = (head_q ^ tail_q) == {1'b1, {RIW{1'b0}}};
  assign almost_full   = pointer_t'(tail_q - head_q) == pointer_t'(RD - 1);
  assign push_index    = RING_IDX_W'(tail_index);
  assign has_entry     = head_q != tail_q;
  assign has_verdict   = head_q != verdict_q;

  // --------------------------------------------------------------------------
  // Verdict queue
  // --------------------------------------------------------------------------

  // Verdicts are taken whenever the queue has room and applied in order. An
  // END waits for its descriptor to reach the ring. A flush token also counts
  // the port's descriptors still in the intake, and its walk starts once they
  // have been pushed, so they are retracted with the rest.
  logic                                    vrd_full;
  logic                                    vrd_empty;
  verdict_item_t                           vrd_item;
  verdict_item_t                           vrd_head;
  logic          [$clog2(VRD_DEPTH+1)-1:0] vrd_count;
  logic                                    flush_start;
  logic                                    end_apply;
  logic                                    target_reached;
  pointer_t                                target_gap;

  always_comb begin
    vrd_item        = '0;
    vrd_item.kind   = vrd.kind;
    vrd_item.good   = vrd.good;
    vrd_item.target = tail_q + pointer_t'(flush_ahead);
  end

  gsb_fifo #(
      .T    (verdict_item_t),
      .DEPTH(VRD_DEPTH)
  ) u_verdicts (
      .clk  (clk),
      .rst_n(rst_n),
      .push (vrd_valid),
      .wdata(vrd_item),
      .full (vrd_full),
      .pop  (flush_start || end_apply),
      .rdata(vrd_head),
      .empty(vrd_empty),
      .count(vrd_count)
  );

  assign vrd_ready = !vrd_full;
  assign target_gap = tail_q - vrd_head.target;
  assign target_reached = !target_gap[RIW];
  assign flush_start    = !flushing_q && !vrd_empty && (vrd_head.kind == VERDICT_FLUSH) &&
                          target_reached;
  assign end_apply      = !flushing_q && !vrd_empty && (vrd_head.kind == VERDICT_END) && (verdict_q != tail_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_q      <= '0;
      verdict_q   <= '0;
      flushing_q  <= 1'b0;
      flush_end_q <= '0;
      is_order_q  <= '0;
      looked_up_q <= '0;
      good_q      <= '0;
    end else begin
      if (push) begin
        tail_q                  <= tail_q + 1'b1;
        is_order_q[tail_index]  <= push_entry.is_order;
        looked_up_q[tail_index] <= 1'b0;
      end
      if (lookup_valid) looked_up_q[lookup_rsp.ring_index[RIW-1:0]] <= 1'b1;

      // A flush token walks the entries without a verdict, one per cycle
      if (flushing_q) begin
        if (verdict_q == flush_end_q) begin
          flushing_q <= 1'b0;
        end else begin
          good_q[verdict_index] <= 1'b0;
          verdict_q             <= verdict_q + 1'b1;
        end
      end else if (flush_start) begin
        flushing_q  <= 1'b1;
        flush_end_q <= vrd_head.target;
      end else if (end_apply) begin
        good_q[verdict_index] <= vrd_head.good;
        verdict_q             <= verdict_q + 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Entry and wait-record storage
  // --------------------------------------------------------------------------

  corr_ring_entry_t              head_entry;
  logic             [WAIT_W-1:0] head_wait_word;
  logic                          ring_ren;
  corr_ring_entry_t              entry_q;
  logic             [WAIT_W-1:0] wait_q;
  logic                          entry_good_q;

  gsb_sram_1r1w #(
      .WORDS(RD),
      .WIDTH($bits(corr_ring_entry_t))
  ) u_entries (
      .clk  (clk),
      .ren  (ring_ren),
      .raddr(head_index),
      .rdata(head_entry),
      .wen  (push),
      .waddr(tail_index),
      .wdata(push_entry)
  );

  gsb_sram_1r1w #(
      .WORDS(RD),
      .WIDTH(WAIT_W)
  ) u_waits (
      .clk  (clk),
      .ren  (ring_ren),
      .raddr(head_index),
      .rdata(head_wait_word),
      .wen  (lookup_valid),
      .waddr(lookup_rsp.ring_index[RIW-1:0]),
      .wdata({lookup_rsp.wait_valid, lookup_rsp.tick})
  );

  // --------------------------------------------------------------------------
  // Tick marks and sequence numbers
  // --------------------------------------------------------------------------

  // A tick is marked under the low bits of its tag with its sequence number.
  // A waiting order names the tick by that number only if the mark still
  // holds the tick's whole tag and time, because a later tick of the port
  // can take the same low tag bits, after a port reset or 128 frames later.
  logic            [      RING_SEQ_W-1:0] tail_seq_q;
  logic            [      RING_SEQ_W-1:0] head_seq_q;
  corr_tick_mark_t                        push_mark;
  corr_tick_mark_t                        read_mark;
  logic            [TAG_W-MARK_TAG_W-1:0] mark_tag_high_q;
  logic            [    ENTRY_TIME_W-1:0] mark_time_q;
  logic                                   mark_match;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) tail_seq_q <= '0;
    else if (push) tail_seq_q <= tail_seq_q + 1'b1;
  end

  assign push_mark.tag_high  = push_entry.tag[TAG_W-1:MARK_TAG_W];
  assign push_mark.tick_time = ENTRY_TIME_W'(time16(push_entry.ts.u));
  assign push_mark.seq       = tail_seq_q;

  gsb_sram_1r1w #(
      .WORDS(1 << MARK_TAG_W),
      .WIDTH($bits(corr_tick_mark_t))
  ) u_marks (
      .clk  (clk),
      .ren  (mark_ren),
      .raddr(mark_tag[MARK_TAG_W-1:0]),
      .rdata(read_mark),
      .wen  (push && !push_entry.is_order),
      .waddr(push_entry.tag[MARK_TAG_W-1:0]),
      .wdata(push_mark)
  );

  assign mark_match = (read_mark.tag_high == mark_tag_high_q) &&
      (read_mark.tick_time == mark_time_q);

  always_ff @(posedge clk) begin
    mark_tag_high_q <= mark_tag[TAG_W-1:MARK_TAG_W];
    mark_time_q     <= mark_time;
    own_mark_named  <= mark_match;
    own_mark_seq    <= read_mark.seq;
  end

  // --------------------------------------------------------------------------
  // Retry slots for order commits
  // --------------------------------------------------------------------------

  slot_state_e                   slot_state_q   [RETRY_SLOTS];
  corr_req_t                     slot_req_q     [RETRY_SLOTS];
  corr_wait_t                    slot_wait_q    [RETRY_SLOTS];
  logic                          slot_free;
  logic        [    RETRY_W-1:0] free_slot;
  logic                          reissue;
  logic        [    RETRY_W-1:0] reissue_slot;
  logic        [RETRY_SLOTS-1:0] slot_ready;
  logic                          slot_take;

  // Allocation order of the slots: older_q[s][o] is set when slot s was
  // taken before slot o. It replaces an age compare on the retirement path.
  logic        [RETRY_SLOTS-1:0] older_q        [RETRY_SLOTS];

  // Retirement of a waited-for tick is compared a cycle ahead and registered,
  // because the retired times come from every other ring. A slot is ready
  // only while it is still WAITING, so a flag taken before a reissue cannot
  // repeat it.
  logic        [RETRY_SLOTS-1:0] slot_retired_q;
  logic                          head_retired_q;
  logic                          head_checked_q;

  always_comb begin
    slot_free    = 1'b0;
    free_slot    = '0;
    reissue      = 1'b0;
    reissue_slot = '0;
    for (int s = RETRY_SLOTS - 1; s >= 0; s--) begin
      if (slot_state_q[s] == SLOT_FREE) begin
        slot_free = 1'b1;
        free_slot = RETRY_W'(s);
      end
      slot_ready[s] = (slot_state_q[s] == SLOT_WAITING) && slot_retired_q[s];
    end

    // Ready slots issue again oldest first, keeping the port's order
    for (int s = 0; s < RETRY_SLOTS; s++) begin
      logic oldest;
      oldest = slot_ready[s];
      for (int o = 0; o < RETRY_SLOTS; o++) begin
        if ((o != s) && slot_ready[o] && older_q[o][s]) oldest = 1'b0;
      end
      if (oldest && !reissue) begin
        reissue      = 1'b1;
        reissue_slot = RETRY_W'(s);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Head retirement
  // --------------------------------------------------------------------------

  logic                          head_wait_valid;
  corr_wait_t                    head_wait;
  logic                          head_blocked;
  logic                          head_wants_op;
  logic                          head_drops;
  corr_req_t                     head_req;
  logic                          take_head;
  logic       [ENTRY_TIME_W-1:0] last_time_q;
  logic       [ENTRY_TIME_W-1:0] head_time;
  logic       [ENTRY_TIME_W-1:0] push_time;
  logic       [ENTRY_TIME_W-1:0] head_ahead;
  logic                          ring_drains;

  assign {head_wait_valid, head_wait} = wait_q;
  assign head_time = ENTRY_TIME_W'(time16(entry_q.ts.u));
  assign push_time = ENTRY_TIME_W'(time16(push_entry.ts.u));
  assign head_ahead = head_time - last_time_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_retired_q <= '0;
      head_retired_q <= 1'b0;
      head_checked_q <= 1'b0;
    end else begin
      for (int s = 0; s < RETRY_SLOTS; s++) begin
        slot_retired_q[s] <= (slot_state_q[s] == SLOT_WAITING) && retired(
            slot_wait_q[s].named,
            slot_wait_q[s].mark,
            retired_seq[slot_wait_q[s].port],
            retired_time[slot_wait_q[s].port],
            ring_empty[slot_wait_q[s].port],
            now64
        );
      end
      head_retired_q <= retired(
          head_wait.named,
          head_wait.mark,
          retired_seq[head_wait.port],
          retired_time[head_wait.port],
          ring_empty[head_wait.port],
          now64
      );
      head_checked_q <= head_state_q == HEAD_READY;
    end
  end

  assign ring_ren = (head_state_q == HEAD_IDLE) && has_entry && has_verdict &&
                    (!is_order_q[head_index] || looked_up_q[head_index]);

  always_comb begin
    head_req                    = '0;
    head_req.op.key             = entry_q.key;
    head_req.op.group           = entry_q.group;
    head_req.op.gen             = entry_q.gen;
    head_req.op.time16          = time16(entry_q.ts.u);
    head_req.op.epoch           = entry_q.ts.epoch;
    head_req.op.locked          = entry_q.ts.locked;
    head_req.op.port            = PORT_W'(PORT_INDEX);
    head_req.op.tag             = entry_q.tag;
    head_req.op.policy_first    = entry_q.policy_first;
    head_req.op.first_valid_gen = entry_q.first_valid_gen;
    head_req.op.deadline        = entry_q.deadline;
    head_req.ts                 = entry_q.ts;
    head_req.ring_index         = RING_IDX_W'(head_index);
    head_req.retry_slot         = free_slot;
    if (!entry_q.is_order) head_req.op.op = entry_good_q ? OP_TICK_COMMIT : OP_RETRACT;
    else head_req.op.op = OP_ORDER_COMMIT;

    head_blocked = head_wait_valid && !(head_retired_q && head_checked_q);
    head_drops = (head_state_q == HEAD_READY) && entry_q.is_order && !entry_good_q;
    head_wants_op = (head_state_q == HEAD_READY) &&
                    (!entry_q.is_order || (entry_good_q && !head_blocked && slot_free));

    op_valid = reissue || head_wants_op;
    op_req = reissue ? slot_req_q[reissue_slot] : head_req;
    take_head = op_grant && !reissue;
    advance = head_drops || (take_head && head_wants_op);
    slot_take = take_head && head_wants_op && entry_q.is_order;
    ring_drains = !has_entry || (advance && (pointer_t'(tail_q - head_q) == pointer_t'(1)));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_state_q <= HEAD_IDLE;
      head_q       <= '0;
      head_seq_q   <= '0;
      last_time_q  <= '0;
    end else begin
      unique case (head_state_q)
        HEAD_IDLE:  if (ring_ren) head_state_q <= HEAD_READ;
        HEAD_READ:  head_state_q <= HEAD_READY;
        HEAD_READY: if (advance) head_state_q <= HEAD_IDLE;
        default:    head_state_q <= HEAD_IDLE;
      endcase
      if (advance) begin
        head_q     <= head_q + 1'b1;
        head_seq_q <= head_seq_q + 1'b1;
      end

      // A frame pushed into a ring that is left empty has no older frame of
      // the port still in the ring. Otherwise the retired time never moves
      // back, so a tick read as retired by time stays so even if a replica's
      // coarse set gave a later frame an earlier SOF.
      if (push && ring_drains) begin
        last_time_q <= push_time - 1'b1;
      end else if (advance && !head_ahead[ENTRY_TIME_W-1]) begin
        last_time_q <= head_time;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (head_state_q == HEAD_READ) begin
      entry_q      <= head_entry;
      wait_q       <= head_wait_word;
      entry_good_q <= good_q[head_index];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < RETRY_SLOTS; s++) slot_state_q[s] <= SLOT_FREE;
    end else begin
      for (int s = 0; s < RETRY_SLOTS; s++) begin
        if (commit_valid && (commit_rsp.retry_slot == RETRY_W'(s))) begin
          slot_state_q[s] <= commit_rsp.wait_valid ? SLOT_WAITING : SLOT_FREE;
        end else if (op_grant && reissue && (reissue_slot == RETRY_W'(s))) begin
          slot_state_q[s] <= SLOT_IN_FLIGHT;
        end else if (slot_take && (free_slot == RETRY_W'(s))) begin
          slot_state_q[s] <= SLOT_IN_FLIGHT;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < RETRY_SLOTS; s++) older_q[s] <= '0;
    end else if (slot_take) begin
      for (int s = 0; s < RETRY_SLOTS; s++) begin
        if (free_slot == RETRY_W'(s)) older_q[s] <= '0;
        else older_q[s][free_slot] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < RETRY_SLOTS; s++) begin
      if (slot_take && (free_slot == RETRY_W'(s))) slot_req_q[s] <= head_req;
      if (commit_valid && commit_rsp.wait_valid && (commit_rsp.retry_slot == RETRY_W'(s))) begin
        slot_wait_q[s] <= commit_rsp.tick;
      end
    end
  end

  assign own_retired_time = last_time_q;
  assign own_retired_seq  = head_seq_q;
  assign own_empty        = !has_entry;
  assign release_valid    = head_drops;
  assign release_gen      = entry_q.gen;

  logic unused;
  assign unused = ^{vrd, lookup_rsp.retry_slot, commit_rsp.ring_index, vrd_count};

  always_comb begin
    idle = !has_entry && !flushing_q && vrd_empty;
    for (int s = 0; s < RETRY_SLOTS; s++) if (slot_state_q[s] != SLOT_FREE) idle = 1'b0;
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_push_not_full :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !full);

  a_verdict_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) vrd_valid |-> !vrd_full);

  a_flush_target_close :
  assert property (@(posedge clk) disable iff (!rst_n)
    !vrd_empty && (vrd_head.kind == VERDICT_FLUSH) |-> (pointer_t'(vrd_head.target - tail_q) <= 3) ||
        target_reached);

  a_verdict_not_before_head :
  assert property (@(posedge clk) disable iff (!rst_n)
    (pointer_t'(verdict_q - head_q)) <= pointer_t'(tail_q - head_q));

  a_commit_result_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n)
    commit_valid |-> slot_state_q[commit_rsp.retry_slot] == SLOT_IN_FLIGHT);

  a_request_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    op_valid && !op_grant && !reissue |=> op_valid);

  // Every two taken slots are ordered one way round
  logic order_consistent;

  always_comb begin
    order_consistent = 1'b1;
    for (int s = 0; s < RETRY_SLOTS; s++) begin
      for (int o = 0; o < RETRY_SLOTS; o++) begin
        if ((s != o) && (slot_state_q[s] != SLOT_FREE) && (slot_state_q[o] != SLOT_FREE) &&
            (older_q[s][o] == older_q[o][s])) begin
          order_consistent = 1'b0;
        end
      end
    end
  end

  a_slot_order :
  assert property (@(posedge clk) disable iff (!rst_n) order_consistent);

  // A mark that holds the waited-for tick names a frame already pushed
  logic mark_read_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) mark_read_q <= 1'b0;
    else mark_read_q <= mark_ren;
  end

  a_mark_pushed :
  assert property (@(posedge clk) disable iff (!rst_n)
    mark_read_q && mark_match |-> tail_seq_q != read_mark.seq);
`endif

endmodule
