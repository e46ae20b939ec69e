// ============================================================================
// gsb_correlator.sv : tick-to-order correlator
// ============================================================================

module gsb_correlator
  import gsb_pkg::*;
  import gsb_corr_pkg::*;
#(
    parameter gsb_cfg_t CFG       = GSB_CFG_FULL,
    parameter type      reg_req_t = gsb_reg_req_t,
    parameter type      reg_rsp_t = gsb_reg_rsp_t
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  reg_req_t                     reg_req,
    output reg_rsp_t                     reg_rsp,
    input  gsb_commit_t                  commit,
    input  gsb_ts_t                      now,
    input  logic                         desc_valid,
    input  gsb_desc_t                    desc,
    output logic                         desc_ready,
    input  logic                         vrd_valid,
    input  gsb_verdict_t                 vrd,
    output logic                         vrd_ready,
    output logic                         smp_valid,
    output gsb_sample_t                  smp,
    input  logic                         smp_ready,
    output logic         [NUM_SLOTS-1:0] busy_slot,
    output gsb_irq_src_t                 irq_src
);

  localparam int unsigned NP = CFG.num_ports;
  localparam int unsigned NB = CFG.table_banks;
  localparam int unsigned NG = CFG.num_groups;
  localparam int unsigned SCW = $clog2(CFG.stash_depth + 1);
  localparam int unsigned PW = (NP > 1) ? $clog2(NP) : 1;
  localparam int unsigned BW = (NB > 1) ? $clog2(NB) : 1;
  localparam int unsigned HELD_W = 16;
  localparam int unsigned SMP_DEPTH = 4;

  // --------------------------------------------------------------------------
  // Settings and registers
  // --------------------------------------------------------------------------

  logic                           policy_first   [NUM_SLOTS] [NG];
  logic         [AGE_LIMIT_W-1:0] age_limit      [NUM_SLOTS] [NG];
  logic         [      GEN_W-1:0] first_valid_gen[NUM_SLOTS] [NG];
  corr_events_t                   bank_events    [       NB];
  logic         [        SCW-1:0] stash_count    [       NB];
  logic                           all_idle;
  logic                           all_ready;
  logic                           sample_sent;

  gsb_corr_regs #(
      .CFG      (CFG),
      .reg_req_t(reg_req_t),
      .reg_rsp_t(reg_rsp_t)
  ) u_regs (
      .clk            (clk),
      .rst_n          (rst_n),
      .reg_req        (reg_req),
      .reg_rsp        (reg_rsp),
      .commit         (commit),
      .bank_events    (bank_events),
      .stash_count    (stash_count),
      .sample_sent    (sample_sent),
      .status_idle    (all_idle),
      .status_ready   (all_ready),
      .policy_first   (policy_first),
      .age_limit      (age_limit),
      .first_valid_gen(first_valid_gen),
      .irq_src        (irq_src)
  );

  // --------------------------------------------------------------------------
  // Descriptor intake
  // --------------------------------------------------------------------------

  logic                       ring_push       [NP];
  logic                       ring_full       [NP];
  logic                       ring_almost_full[NP];
  logic      [RING_IDX_W-1:0] ring_index      [NP];
  logic                       bank_push       [NB];
  logic                       bank_full       [NB];
  logic                       bank_almost_full[NB];
  logic                       bank_ready      [NB];

  // Input skid buffer, so desc_ready comes from a flop
  logic                       intake_valid_q  [ 2];
  gsb_desc_t                  intake_q        [ 2];
  logic                       intake_push;
  logic                       intake_pop;
  gsb_desc_t                  head;

  // Closed in reset and during the table clear
  logic                       intake_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) intake_open_q <= 1'b0;
    else intake_open_q <= all_ready;
  end

  assign desc_ready  = intake_open_q && !intake_valid_q[1];
  assign intake_push = desc_valid && desc_ready;
  assign head        = intake_q[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      intake_valid_q[0] <= 1'b0;
      intake_valid_q[1] <= 1'b0;
    end else if (intake_pop) begin
      intake_valid_q[0] <= intake_valid_q[1] || intake_push;
      intake_valid_q[1] <= 1'b0;
    end else if (intake_push) begin
      intake_valid_q[0] <= 1'b1;
      intake_valid_q[1] <= intake_valid_q[0];
    end
  end

  // Settings slot of each buffered descriptor, decoded, so busy_slot does not
  // load the descriptor fields
  logic [NUM_SLOTS-1:0] desc_slot_onehot;
  logic [NUM_SLOTS-1:0] intake_slot_q[2];

  always_comb begin
    desc_slot_onehot = '0;
    desc_slot_onehot[gen_slot(desc.gen)] = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (intake_pop) begin
      intake_q[0]      <= intake_valid_q[1] ? intake_q[1] : desc;
      intake_slot_q[0] <= intake_valid_q[1] ? intake_slot_q[1] : desc_slot_onehot;
    end else if (intake_push && !intake_valid_q[0]) begin
      intake_q[0]      <= desc;
      intake_slot_q[0] <= desc_slot_onehot;
    end
    if (intake_push && intake_valid_q[0] && !intake_pop) begin
      intake_q[1]      <= desc;
      intake_slot_q[1] <= desc_slot_onehot;
    end
  end

  // Request, deadline and room checks on the buffered descriptor
  corr_ring_entry_t              head_entry;
  corr_req_t                     head_req;
  logic             [    BW-1:0] head_bank;
  logic             [    PW-1:0] head_port;
  logic             [SLOT_W-1:0] head_slot;
  logic                          head_table;
  logic                          head_room;

  assign head_bank  = BW'(head.key[BANK_W-1:0]);
  assign head_port  = PW'(head.port);
  assign head_slot  = gen_slot(head.gen);
  assign head_table = (head.role == ROLE_TICK) || (head.role == ROLE_ORDER);

  always_comb begin
    logic [DEADLINE_W-1:0] deadline;
    deadline = time64(time16(head.ts.u)) + DEADLINE_W'(age_limit[head_slot][head.group]) + 1'b1;

    head_entry = '0;
    head_entry.is_order = head.role == ROLE_ORDER;
    head_entry.key = head.key;
    head_entry.group = head.group;
    head_entry.gen = head.gen;
    head_entry.ts = head.ts;
    head_entry.tag = head.tag;
    head_entry.first_valid_gen = first_valid_gen[head_slot][head.group];
    head_entry.policy_first = policy_first[head_slot][head.group];
    head_entry.deadline = deadline;

    head_req = '0;
    head_req.op.op = (head.role == ROLE_ORDER) ? OP_LOOKUP : OP_INSERT;
    head_req.op.key = head.key;
    head_req.op.group = head.group;
    head_req.op.gen = head.gen;
    head_req.op.time16 = time16(head.ts.u);
    head_req.op.epoch = head.ts.epoch;
    head_req.op.locked = head.ts.locked;
    head_req.op.port = head.port;
    head_req.op.tag = head.tag;
    head_req.op.deadline = deadline;
    head_req.op.policy_first = head_entry.policy_first;
    head_req.op.first_valid_gen = head_entry.first_valid_gen;
    head_req.ts = head.ts;

    // The enqueue is a cycle later, so room is counted after this cycle's
    // pushes. A bank queue is taken as full one entry early, so the room check
    // does not wait for the retirement arbiter. Descriptors of other roles are
    // not expected and are dropped.
    head_room = !ring_full[head_port] && !(ring_push[head_port] && ring_almost_full[head_port]) &&
        !bank_full[head_bank] && !bank_almost_full[head_bank];
    intake_pop = intake_valid_q[0] && all_ready && (!head_table || head_room);
  end

  // Enqueue into the ring and the bank queue
  corr_ring_entry_t                 desc_entry;
  corr_req_t                        desc_req;
  logic             [       BW-1:0] desc_bank;
  logic             [       PW-1:0] desc_port;
  logic             [   SLOT_W-1:0] desc_slot;
  logic             [NUM_SLOTS-1:0] desc_slot_q;
  logic                             desc_accept;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) desc_accept <= 1'b0;
    else desc_accept <= intake_pop && head_table;
  end

  always_ff @(posedge clk) begin
    if (intake_pop) begin
      desc_entry  <= head_entry;
      desc_req    <= head_req;
      desc_bank   <= head_bank;
      desc_port   <= head_port;
      desc_slot   <= head_slot;
      desc_slot_q <= intake_slot_q[0];
    end
  end

  always_comb begin
    for (int p = 0; p < NP; p++) ring_push[p] = desc_accept && (desc_port == PW'(p));
  end

  // Descriptors of each port still between the intake and its ring, which a
  // flush token must wait for
  logic [1:0] flush_ahead[NP];

  always_comb begin
    for (int p = 0; p < NP; p++) begin
      flush_ahead[p] = 2'(intake_valid_q[0] && (PW'(intake_q[0].port) == PW'(p))) +
          2'(intake_valid_q[1] && (PW'(intake_q[1].port) == PW'(p))) + 2'(ring_push[p]);
    end
  end

  // --------------------------------------------------------------------------
  // Rings
  // --------------------------------------------------------------------------

  logic           [ENTRY_TIME_W-1:0] retired_time  [NP];
  logic           [  RING_SEQ_W-1:0] retired_seq   [NP];
  logic           [          NP-1:0] ring_empty;
  logic                              port_op_valid [NP];
  corr_req_t                         port_op_req   [NP];
  logic           [          NP-1:0] port_grant;
  logic                              release_valid [NP];
  logic           [       GEN_W-1:0] release_gen   [NP];
  logic           [          NP-1:0] ring_idle;
  logic                              ring_vrd_ready[NP];
  logic                              lookup_valid  [NP];
  logic                              commit_valid  [NP];
  logic           [          NP-1:0] ring_lookup;
  logic           [          NP-1:0] ring_commit;
  corr_ring_rsp_t                    ring_rsp;
  logic           [          NP-1:0] mark_ren;
  logic                              mark_named    [NP];
  logic           [  RING_SEQ_W-1:0] mark_seq      [NP];
  corr_rsp_t                         merged_rsp;

  logic           [  DEADLINE_W-1:0] ring_now64;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ring_now64 <= '0;
    else ring_now64 <= time64(time16(now.u));
  end

  for (genvar p = 0; p < NP; p++) begin : g_ring
    gsb_corr_ring #(
        .CFG       (CFG),
        .PORT_INDEX(p)
    ) u_ring (
        .clk             (clk),
        .rst_n           (rst_n),
        .now64           (ring_now64),
        .push            (ring_push[p]),
        .push_entry      (desc_entry),
        .full            (ring_full[p]),
        .almost_full     (ring_almost_full[p]),
        .push_index      (ring_index[p]),
        .vrd_valid       (vrd_valid && vrd_ready && (PW'(vrd.port) == PW'(p))),
        .vrd             (vrd),
        .vrd_ready       (ring_vrd_ready[p]),
        .flush_ahead     (flush_ahead[p]),
        .lookup_valid    (ring_lookup[p]),
        .lookup_rsp      (ring_rsp),
        .commit_valid    (ring_commit[p]),
        .commit_rsp      (ring_rsp),
        .mark_ren        (mark_ren[p]),
        .mark_tag        (merged_rsp.tick.tag),
        .mark_time       (merged_rsp.tick.tick_time),
        .own_mark_named  (mark_named[p]),
        .own_mark_seq    (mark_seq[p]),
        .retired_time    (retired_time),
        .retired_seq     (retired_seq),
        .ring_empty      (ring_empty),
        .own_retired_time(retired_time[p]),
        .own_retired_seq (retired_seq[p]),
        .own_empty       (ring_empty[p]),
        .op_valid        (port_op_valid[p]),
        .op_req          (port_op_req[p]),
        .op_grant        (port_grant[p]),
        .release_valid   (release_valid[p]),
        .release_gen     (release_gen[p]),
        .idle            (ring_idle[p])
    );
  end

  // No verdict is taken before the table clear after reset has finished
  assign vrd_ready = ring_vrd_ready[PW'(vrd.port)] && all_ready;

  // --------------------------------------------------------------------------
  // Retirement arbiter into the bank queues
  // --------------------------------------------------------------------------

  logic [NP-1:0] port_eligible;
  logic          port_grant_valid;
  logic [PW-1:0] port_grant_index;
  logic [NP-1:0] port_grant_onehot;
  logic [NB-1:0] port_bank_hit     [NP];

  always_comb begin
    for (int p = 0; p < NP; p++) begin
      logic [BW-1:0] bank;
      bank = BW'(port_op_req[p].op.key[BANK_W-1:0]);
      port_bank_hit[p] = '0;
      port_bank_hit[p][bank] = 1'b1;
      // The descriptor takes its bank queue first in a cycle
      port_eligible[p] = port_op_valid[p] && !bank_full[bank] && !(desc_accept && (desc_bank == bank));
    end
  end

  gsb_rr_arbiter #(
      .N(NP)
  ) u_port_arbiter (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (port_eligible),
      .accept     (port_grant_valid),
      .grant      (port_grant_onehot),
      .grant_index(port_grant_index),
      .grant_valid(port_grant_valid)
  );

  assign port_grant = port_grant_onehot;

  // Granted operation, an AND-OR select on the one-hot grant
  logic      [$bits(corr_req_t)-1:0] granted_bits;
  corr_req_t                         granted_req;
  logic      [               NB-1:0] granted_bank;

  always_comb begin
    granted_bits = '0;
    granted_bank = '0;
    for (int p = 0; p < NP; p++) begin
      if (port_grant_onehot[p]) begin
        granted_bits = granted_bits | port_op_req[p];
        granted_bank = granted_bank | port_bank_hit[p];
      end
    end
    granted_req = granted_bits;
  end

  // --------------------------------------------------------------------------
  // Banks
  // --------------------------------------------------------------------------

  corr_req_t             bank_push_req [NB];
  logic                  bank_out_valid[NB];
  corr_rsp_t             bank_out_rsp  [NB];
  logic                  bank_out_pop  [NB];
  logic                  bank_idle     [NB];
  logic                  tick_done     [NB];
  logic      [GEN_W-1:0] tick_done_gen [NB];

  for (genvar b = 0; b < NB; b++) begin : g_bank
    always_comb begin
      bank_push[b]     = 1'b0;
      bank_push_req[b] = desc_req;
      if (desc_accept && (desc_bank == BW'(b))) begin
        bank_push[b] = 1'b1;
      end else if (granted_bank[b]) begin
        bank_push[b]     = 1'b1;
        bank_push_req[b] = granted_req;
      end
      if (desc_accept && (desc_bank == BW'(b))) begin
        bank_push_req[b].ring_index = ring_index[desc_port];
      end
    end

    gsb_corr_bank #(
        .CFG(CFG)
    ) u_bank (
        .clk            (clk),
        .rst_n          (rst_n),
        .now            (now),
        .first_valid_gen(first_valid_gen),
        .push           (bank_push[b]),
        .push_req       (bank_push_req[b]),
        .full           (bank_full[b]),
        .almost_full    (bank_almost_full[b]),
        .out_valid      (bank_out_valid[b]),
        .out_rsp        (bank_out_rsp[b]),
        .out_pop        (bank_out_pop[b]),
        .ready          (bank_ready[b]),
        .idle           (bank_idle[b]),
        .tick_done      (tick_done[b]),
        .tick_done_gen  (tick_done_gen[b]),
        .events         (bank_events[b]),
        .stash_count    (stash_count[b])
    );
  end

  // --------------------------------------------------------------------------
  // Result merge and samples
  // --------------------------------------------------------------------------

  logic        [                 NB-1:0] merge_req;
  logic        [                 NB-1:0] pick_grant;
  logic        [                 BW-1:0] pick_index;
  logic                                  pick_valid;
  logic                                  merge_valid;
  logic                                  smp_full;
  logic                                  smp_empty;
  logic                                  smp_push;
  logic                                  smp_room;
  gsb_sample_t                           sample;
  logic        [$clog2(SMP_DEPTH+1)-1:0] smp_count;

  // A result is picked in one cycle and used from a register in the next,
  // so the sample FIFO keeps a place for the one in the register
  localparam int unsigned SCNT_W = $clog2(SMP_DEPTH + 1);

  assign smp_room = (SCNT_W + 1)'(smp_count) + (SCNT_W + 1)'(merge_valid && merged_rsp.sample_valid) <
      (SCNT_W + 1)'(SMP_DEPTH);

  always_comb begin
    for (int b = 0; b < NB; b++) begin
      merge_req[b] = bank_out_valid[b] && (!bank_out_rsp[b].sample_valid || smp_room);
    end
  end

  gsb_rr_arbiter #(
      .N(NB)
  ) u_merge_arbiter (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (merge_req),
      .accept     (pick_valid),
      .grant      (pick_grant),
      .grant_index(pick_index),
      .grant_valid(pick_valid)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) merge_valid <= 1'b0;
    else merge_valid <= pick_valid;
  end

  always_ff @(posedge clk) begin
    merged_rsp <= bank_out_rsp[pick_index];
  end

  always_comb begin
    for (int b = 0; b < NB; b++) bank_out_pop[b] = pick_grant[b] && pick_valid;
    for (int p = 0; p < NP; p++) begin
      lookup_valid[p] = merge_valid && (merged_rsp.req.op.op == OP_LOOKUP) &&
                        (PW'(merged_rsp.req.op.port) == PW'(p));
      commit_valid[p] = merge_valid && (merged_rsp.req.op.op == OP_ORDER_COMMIT) &&
                        (PW'(merged_rsp.req.op.port) == PW'(p));
    end
  end

  // --------------------------------------------------------------------------
  // Results to the rings
  // --------------------------------------------------------------------------

  // A result that waits reads the mark of its tick in the tick's ring, and
  // the rings take the result two cycles later with the tick named by its
  // sequence number when the mark still holds it.
  corr_ring_rsp_t          result;
  logic           [NP-1:0] lookup_pipe_q[2];
  logic           [NP-1:0] commit_pipe_q[2];
  corr_ring_rsp_t          result_pipe_q[2];

  always_comb begin
    for (int p = 0; p < NP; p++) begin
      mark_ren[p] = merge_valid && merged_rsp.wait_valid && (PW'(merged_rsp.tick.port) == PW'(p));
    end
    result            = '0;
    result.ring_index = merged_rsp.req.ring_index;
    result.retry_slot = merged_rsp.req.retry_slot;
    result.wait_valid = merged_rsp.wait_valid;
    result.tick.port  = merged_rsp.tick.port;
    result.tick.mark  = merged_rsp.tick.tick_time;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_pipe_q[0] <= '0;
      lookup_pipe_q[1] <= '0;
      commit_pipe_q[0] <= '0;
      commit_pipe_q[1] <= '0;
    end else begin
      for (int p = 0; p < NP; p++) begin
        lookup_pipe_q[0][p] <= lookup_valid[p];
        commit_pipe_q[0][p] <= commit_valid[p];
      end
      lookup_pipe_q[1] <= lookup_pipe_q[0];
      commit_pipe_q[1] <= commit_pipe_q[0];
    end
  end

  always_ff @(posedge clk) begin
    result_pipe_q[0] <= result;
    result_pipe_q[1] <= result_pipe_q[0];
  end

  always_comb begin
    ring_rsp = result_pipe_q[1];
    if (mark_named[PW'(ring_rsp.tick.port)]) begin
      ring_rsp.tick.named = 1'b1;
      ring_rsp.tick.mark[RING_SEQ_W-1:0] = mark_seq[PW'(ring_rsp.tick.port)];
    end
  end

  assign ring_lookup = lookup_pipe_q[1];
  assign ring_commit = commit_pipe_q[1];

  // Latency modulo 2^31, sign-extended
  logic [ENTRY_TIME_W-1:0] latency;
  assign latency = ENTRY_TIME_W'(time16(merged_rsp.req.ts.u)) - merged_rsp.tick.tick_time;

  always_comb begin
    sample              = '0;
    sample.source       = SOURCE_W'(merged_rsp.req.op.group);
    sample.latency      = LATENCY_W'(signed'(latency));
    sample.gen          = merged_rsp.req.op.gen;
    sample.start_gen    = merged_rsp.tick.gen;
    sample.step         = merged_rsp.tick.epoch != merged_rsp.req.ts.epoch;
    sample.start_locked = merged_rsp.tick.locked;
    sample.end_locked   = merged_rsp.req.ts.locked;
    sample.start_port   = merged_rsp.tick.port;
    sample.end_port     = merged_rsp.req.op.port;
    sample.start_tag    = merged_rsp.tick.tag;
    sample.end_tag      = merged_rsp.req.op.tag;
    sample.seq          = '0;
    sample.end_ts       = merged_rsp.req.ts;
  end

  assign smp_push = merge_valid && merged_rsp.sample_valid;

  gsb_fifo #(
      .T    (gsb_sample_t),
      .DEPTH(SMP_DEPTH)
  ) u_samples (
      .clk  (clk),
      .rst_n(rst_n),
      .push (smp_push),
      .wdata(sample),
      .full (smp_full),
      .pop  (smp_ready),
      .rdata(smp),
      .empty(smp_empty),
      .count(smp_count)
  );

  assign smp_valid   = !smp_empty;
  assign sample_sent = smp_valid && smp_ready;

  // --------------------------------------------------------------------------
  // Generation tokens
  // --------------------------------------------------------------------------

  // A token is taken per descriptor and given back when the frame leaves:
  // tick operation written back, bad order retired, order commit answered
  // without a sample, or its sample handed to the router.
  logic [HELD_W-1:0] held_q[NUM_SLOTS];

  // A sample hands its token back a cycle after it leaves, because smp_ready
  // arrives late in the cycle. The slot reads busy for that extra cycle.
  logic [NUM_SLOTS-1:0] sample_given_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample_given_q <= '0;
    end else begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        sample_given_q[s] <= sample_sent && (gen_slot(smp.gen) == SLOT_W'(s));
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < NUM_SLOTS; s++) held_q[s] <= '0;
    end else begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        logic [HELD_W-1:0] taken;
        logic [HELD_W-1:0] given;
        taken = HELD_W'(desc_accept && (desc_slot == SLOT_W'(s)));
        given = '0;
        for (int p = 0; p < NP; p++) begin
          given += HELD_W'(release_valid[p] && (gen_slot(release_gen[p]) == SLOT_W'(s)));
        end
        for (int b = 0; b < NB; b++) begin
          given += HELD_W'(tick_done[b] && (gen_slot(tick_done_gen[b]) == SLOT_W'(s)));
        end
        given += HELD_W'(merge_valid && (merged_rsp.req.op.op == OP_ORDER_COMMIT) &&
                         !merged_rsp.wait_valid && !merged_rsp.sample_valid &&
                         (gen_slot(
            merged_rsp.req.op.gen
        ) == SLOT_W'(s)));
        given += HELD_W'(sample_given_q[s]);
        held_q[s] <= held_q[s] + taken - given;
      end
    end
  end

  always_comb begin
    // Descriptors in the intake hold their slot as well
    for (int s = 0; s < NUM_SLOTS; s++) begin
      busy_slot[s] = (held_q[s] != '0) || (desc_accept && desc_slot_q[s]);
      for (int i = 0; i < 2; i++) begin
        if (intake_valid_q[i] && intake_slot_q[i][s]) busy_slot[s] = 1'b1;
      end
    end
    all_idle  = 1'b1;
    all_ready = 1'b1;
    for (int b = 0; b < NB; b++) begin
      all_idle &= bank_idle[b];
      all_ready &= bank_ready[b];
    end
    all_idle = all_idle && (&ring_idle) && smp_empty && !intake_valid_q[0] && !desc_accept &&
        !merge_valid;
  end

  logic unused;
  assign unused = ^{smp_full, vrd.length, vrd.errors, vrd.tag, head.rule, head.probe, port_grant_index};

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_desc_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    desc_valid && !desc_ready |=> desc_valid && $stable(
      desc
  ));

  a_vrd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    vrd_valid && !vrd_ready |=> vrd_valid && $stable(
      vrd
  ));

  a_smp_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    smp_valid && !smp_ready |=> smp_valid && $stable(
      smp
  ));

  a_table_roles_only :
  assert property (@(posedge clk) disable iff (!rst_n) intake_valid_q[0] |-> head_table);

  a_ring_room :
  assert property (@(posedge clk) disable iff (!rst_n) desc_accept |-> !ring_full[desc_port]);

  a_bank_room :
  assert property (@(posedge clk) disable iff (!rst_n) desc_accept |-> !bank_full[desc_bank]);

  a_tokens_never_negative :
  assert property (@(posedge clk) disable iff (!rst_n)
    held_q[0] != '1 && held_q[1] != '1 && held_q[2] != '1 && held_q[3] != '1);

  // The copy test reads a stored tick's first-valid generation from its slot,
  // which stays valid only if no commit reuses a busy slot
  a_commit_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n) commit.valid |-> !busy_slot[gen_slot(
      commit.gen
  )]);

  a_intake_slot_decoded :
  assert property (@(posedge clk) disable iff (!rst_n)
    intake_valid_q[0] |-> intake_slot_q[0] == NUM_SLOTS'(1 << gen_slot(
      intake_q[0].gen
  )));

  a_desc_slot_decoded :
  assert property (@(posedge clk) disable iff (!rst_n)
    desc_accept |-> desc_slot_q == NUM_SLOTS'(1 << desc_slot));

  a_banks_four :
  assert property (@(posedge clk) NB == (1 << BANK_W));
`endif

endmodule
