// ============================================================================
// gsb_classifier.sv : window arbiter, commit barrier and classifier pipeline
// ============================================================================

module gsb_classifier
  import gsb_pkg::*;
  import gsb_cls_pkg::*;
#(
    parameter  gsb_cfg_t    CFG       = GSB_CFG_FULL,
    parameter  type         reg_req_t = gsb_reg_req_t,
    parameter  type         reg_rsp_t = gsb_reg_rsp_t,
    localparam int unsigned NP        = CFG.num_ports
) (
    input logic clk,
    input logic rst_n,

    input  reg_req_t reg_req,
    output reg_rsp_t reg_rsp,

    input  gsb_commit_t commit,
    output logic        barrier_done,

    // Ports
    input  logic                  win_valid    [NP],
    input  gsb_window_t           win          [NP],
    output logic                  win_ready    [NP],
    input  logic                  vrd_valid    [NP],
    input  gsb_verdict_t          vrd          [NP],
    output logic                  vrd_ready    [NP],
    input  logic         [NP-1:0] port_in_reset,
    input  logic         [NP-1:0] port_unsynced,

    // Tick and order frames
    output logic         cdesc_valid,
    output gsb_desc_t    cdesc,
    input  logic         cdesc_ready,
    output logic         cvrd_valid,
    output gsb_verdict_t cvrd,
    input  logic         cvrd_ready,

    // Probe frames
    output logic         pdesc_valid,
    output gsb_desc_t    pdesc,
    input  logic         pdesc_ready,
    output logic         pvrd_valid,
    output gsb_verdict_t pvrd,
    input  logic         pvrd_ready,

    output logic         [NUM_SLOTS-1:0] busy_slot,
    output gsb_irq_src_t                 irq_src
);

  localparam int unsigned NR = CFG.num_rules;
  localparam int unsigned NPROF = CFG.num_profiles;
  localparam int unsigned IW = (NP > 1) ? $clog2(NP) : 1;
  localparam int unsigned DESC_DEPTH = 16;
  localparam int unsigned DESC_CW = $clog2(DESC_DEPTH + 1);
  localparam int unsigned PIPE_W = 5;  // windows between accept and exit, at most 12

  typedef struct packed {
    cls_meta_t           meta;
    logic [WIN_W-1:0]    data;
    logic [OFFSET_W-1:0] payload;
  } match_side_t;

  // --------------------------------------------------------------------------
  // Barrier state
  // --------------------------------------------------------------------------
  logic        [CLS_BARRIER_CNT_W-1:0] queued_q;
  logic        [CLS_BARRIER_CNT_W-1:0] queued_next;
  logic        [            GEN_W-1:0] queue_gen_q      [CLS_BARRIER_DEPTH];
  logic        [            GEN_W-1:0] queue_gen_next   [CLS_BARRIER_DEPTH];
  logic        [               NP-1:0] queue_seen_q     [CLS_BARRIER_DEPTH];
  logic        [               NP-1:0] queue_seen_next  [CLS_BARRIER_DEPTH];
  logic                                pending_q;
  logic                                pending_next;
  logic        [            GEN_W-1:0] barrier_gen_q;
  logic        [            GEN_W-1:0] active_gen_q;
  logic        [            GEN_W-1:0] active_gen_next;
  logic        [               NP-1:0] arrived_q;
  logic        [               NP-1:0] port_absent;
  logic                                copy_q;
  logic                                copy_start;
  logic        [           PIPE_W-1:0] pipe_count_q;
  logic        [               NP-1:0] flush_block;

  // --------------------------------------------------------------------------
  // Window arbiter
  // --------------------------------------------------------------------------
  logic        [          DESC_CW-1:0] c_count;
  logic        [          DESC_CW-1:0] p_count;
  logic                                credit_ok;
  logic        [               NP-1:0] offer_held_q;
  logic        [               NP-1:0] marker_held_q;
  logic        [               NP-1:0] stale_marker_q;
  logic        [               NP-1:0] barrier_marker_q;
  logic        [               NP-1:0] req;
  logic        [               NP-1:0] grant;
  logic        [               IW-1:0] grant_index;
  logic                                grant_valid;
  logic                                grant_live;
  gsb_window_t                         chosen;
  logic                                take_window;
  logic                                take_marker;
  logic                                take_stale;

  // A window is taken only when both descriptor queues can hold every
  // window in flight, so the pipeline never stalls.
  assign credit_ok = (32'(pipe_count_q) + 32'(c_count) < DESC_DEPTH) &&
      (32'(pipe_count_q) + 32'(p_count) < DESC_DEPTH);

  // Requests are registered, so no input reaches the arbiter and a window is
  // taken one cycle after it is first offered at the earliest. A held window
  // stays offered until it is taken, so the registered copy is still valid.
  // Marker classes are registered against the barrier state of the next
  // cycle for the same reason.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_held_q     <= '0;
      marker_held_q    <= '0;
      stale_marker_q   <= '0;
      barrier_marker_q <= '0;
    end else begin
      for (int p = 0; p < NP; p++) begin
        offer_held_q[p] <= win_valid[p] && !win_ready[p] && !port_in_reset[p];
        marker_held_q[p] <= win[p].marker;
        stale_marker_q[p] <= win[p].marker && !gen_older(active_gen_next, win[p].gen);
        barrier_marker_q[p] <= win[p].marker && pending_next && (win[p].gen == queue_gen_next[0]);
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NP; p++) begin
      req[p] = offer_held_q[p] && !arrived_q[p] && !flush_block[p] &&
          (marker_held_q[p] ? (stale_marker_q[p] || barrier_marker_q[p]) : credit_ok);
    end
  end

  gsb_rr_arbiter #(
      .N(NP)
  ) u_arbiter (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (req),
      .accept     (grant_live),
      .grant      (grant),
      .grant_index(grant_index),
      .grant_valid(grant_valid)
  );

  // A port that enters reset in this cycle loses its grant
  assign grant_live = grant_valid && !port_in_reset[grant_index];

  always_comb begin
    for (int p = 0; p < NP; p++) begin
      win_ready[p] = grant[p] && !port_in_reset[p];
    end
  end

  // The map_swap flag concerns the router only
  logic unused_map_swap;
  assign unused_map_swap = commit.map_swap;

  assign chosen = win[grant_index];
  assign take_window = grant_live && !marker_held_q[grant_index];
  assign take_marker = grant_live && marker_held_q[grant_index] && barrier_marker_q[grant_index];
  assign take_stale = grant_live && marker_held_q[grant_index] && !barrier_marker_q[grant_index];

  // --------------------------------------------------------------------------
  // Commit barrier
  // --------------------------------------------------------------------------
  // Pending barriers in generation order, the oldest in entry 0. An entry
  // also latches every port seen in reset or without its SYNC while it was
  // queued, because such a port sends no marker for it.
  //
  // port_unsynced comes straight from the time port's flop, without a
  // register stage. A SYNC is never loaded in a commit cycle or the three
  // after it, so the value seen in the commit cycle is the one the time port
  // tests three cycles later when it queues the announcement. One cycle of
  // lag would let a commit just after a SYNC skip a port that does send its
  // marker.
  assign port_absent = port_in_reset | port_unsynced;
  assign copy_start = pending_q && (&arrived_q) && (pipe_count_q == '0) && !copy_q;
  assign pending_q = (queued_q != '0);
  assign barrier_gen_q = queue_gen_q[0];
  assign arrived_q = queue_seen_q[0];

  always_comb begin
    queued_next     = queued_q + CLS_BARRIER_CNT_W'(commit.valid) - CLS_BARRIER_CNT_W'(copy_q);
    pending_next    = (queued_next != '0);
    active_gen_next = copy_q ? barrier_gen_q : active_gen_q;
    queue_gen_next  = queue_gen_q;
    queue_seen_next = queue_seen_q;

    // Arrivals
    for (int k = 0; k < CLS_BARRIER_DEPTH; k++) begin
      if (k < int'(queued_q)) queue_seen_next[k] = queue_seen_q[k] | port_absent;
    end
    if (take_marker) queue_seen_next[0] = queue_seen_next[0] | grant;

    // Pop the completed head
    if (copy_q) begin
      for (int k = 0; k < CLS_BARRIER_DEPTH - 1; k++) begin
        if (k + 1 < int'(queued_q)) begin
          queue_gen_next[k]  = queue_gen_next[k+1];
          queue_seen_next[k] = queue_seen_next[k+1];
        end else begin
          queue_seen_next[k] = '0;
        end
      end
      queue_seen_next[CLS_BARRIER_DEPTH-1] = '0;
    end

    // Push the new commit behind the others
    for (int k = 0; k < CLS_BARRIER_DEPTH; k++) begin
      if (commit.valid && k == int'(queued_q) - int'(copy_q)) begin
        queue_gen_next[k]  = commit.gen;
        queue_seen_next[k] = port_absent;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queued_q     <= '0;
      active_gen_q <= '0;
      copy_q       <= 1'b0;
      barrier_done <= 1'b0;
      for (int k = 0; k < CLS_BARRIER_DEPTH; k++) begin
        queue_gen_q[k]  <= '0;
        queue_seen_q[k] <= '0;
      end
    end else begin
      copy_q       <= copy_start;
      barrier_done <= copy_q;
      queued_q     <= queued_next;
      active_gen_q <= active_gen_next;
      queue_gen_q  <= queue_gen_next;
      queue_seen_q <= queue_seen_next;
    end
  end

  // --------------------------------------------------------------------------
  // Pipeline entry
  // --------------------------------------------------------------------------
  logic                      s0_valid_q;
  cls_meta_t                 s0_meta_q;
  logic      [    WIN_W-1:0] s0_data_q;
  logic      [WIN_CNT_W-1:0] s0_bytes_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s0_valid_q <= 1'b0;
    end else begin
      s0_valid_q <= take_window;
    end
  end

  always_ff @(posedge clk) begin
    if (take_window) begin
      s0_meta_q        <= '0;
      s0_meta_q.port   <= PORT_W'(grant_index);
      s0_meta_q.tag    <= chosen.tag;
      s0_meta_q.ts     <= chosen.ts;
      s0_meta_q.gen    <= chosen.gen;
      s0_meta_q.ended  <= chosen.ended;
      s0_meta_q.length <= chosen.length;
      s0_data_q        <= chosen.data;
      s0_bytes_q       <= chosen.bytes;
    end
  end

  // --------------------------------------------------------------------------
  // Registers and rule sets
  // --------------------------------------------------------------------------
  logic         [              NR-1:0][RULE_KEY_W-1:0] rule_value;
  logic         [              NR-1:0][RULE_KEY_W-1:0] rule_mask;
  logic         [              NR-1:0]                 rule_valid;
  cls_result_t  [              NR-1:0]                 rule_result;
  cls_profile_t [           NPROF-1:0]                 profile;
  logic         [CLS_NUM_COUNTERS-1:0]                 count_event;
  logic         [       MAX_PORTS-1:0]                 arrived_status;

  assign arrived_status = MAX_PORTS'(arrived_q);

  gsb_cls_regs #(
      .CFG      (CFG),
      .reg_req_t(reg_req_t),
      .reg_rsp_t(reg_rsp_t)
  ) u_regs (
      .clk            (clk),
      .rst_n          (rst_n),
      .reg_req        (reg_req),
      .reg_rsp        (reg_rsp),
      .copy           (copy_q),
      .barrier_pending(pending_q),
      .barrier_count  (queued_q),
      .arrived        (arrived_status),
      .barrier_gen    (barrier_gen_q),
      .active_gen     (active_gen_q),
      .count_event    (count_event),
      .rule_value     (rule_value),
      .rule_mask      (rule_mask),
      .rule_valid     (rule_valid),
      .rule_result    (rule_result),
      .profile        (profile)
  );

  // --------------------------------------------------------------------------
  // Parse, match, key
  // --------------------------------------------------------------------------
  logic                         parse_valid;
  cls_meta_t                    parse_meta;
  logic          [   WIN_W-1:0] parse_data;
  cls_rule_key_t                parse_key;
  logic          [OFFSET_W-1:0] parse_payload;
  match_side_t                  parse_side;

  gsb_cls_parse u_parse (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (s0_valid_q),
      .in_meta    (s0_meta_q),
      .in_data    (s0_data_q),
      .in_bytes   (s0_bytes_q),
      .out_valid  (parse_valid),
      .out_meta   (parse_meta),
      .out_data   (parse_data),
      .out_key    (parse_key),
      .out_payload(parse_payload)
  );

  assign parse_side = '{meta: parse_meta, data: parse_data, payload: parse_payload};

  logic                         match_valid;
  match_side_t                  match_side;
  logic                         match_hit;
  logic        [RULE_IDX_W-1:0] match_rule;
  cls_result_t                  match_result;

  gsb_cls_match #(
      .NUM_RULES(NR),
      .side_t   (match_side_t)
  ) u_match (
      .clk        (clk),
      .rst_n      (rst_n),
      .rule_value (rule_value),
      .rule_mask  (rule_mask),
      .rule_valid (rule_valid),
      .rule_result(rule_result),
      .in_valid   (parse_valid),
      .in_key     (parse_key),
      .in_side    (parse_side),
      .out_valid  (match_valid),
      .out_side   (match_side),
      .out_hit    (match_hit),
      .out_rule   (match_rule),
      .out_result (match_result)
  );

  logic      exit_valid;
  gsb_desc_t exit_desc;
  logic      exit_miss;
  logic      exit_demote;

  gsb_cls_key #(
      .NUM_PROFILES(NPROF)
  ) u_key (
      .clk       (clk),
      .rst_n     (rst_n),
      .profile   (profile),
      .in_valid  (match_valid),
      .in_meta   (match_side.meta),
      .in_data   (match_side.data),
      .in_payload(match_side.payload),
      .in_hit    (match_hit),
      .in_rule   (match_rule),
      .in_result (match_result),
      .out_valid (exit_valid),
      .out_desc  (exit_desc),
      .out_miss  (exit_miss),
      .out_demote(exit_demote)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_count_q <= '0;
    end else begin
      pipe_count_q <= pipe_count_q + PIPE_W'(take_window) - PIPE_W'(exit_valid);
    end
  end

  // --------------------------------------------------------------------------
  // Descriptor queues and verdict lane
  // --------------------------------------------------------------------------
  gsb_cls_exit #(
      .NP        (NP),
      .DESC_DEPTH(DESC_DEPTH)
  ) u_exit (
      .clk          (clk),
      .rst_n        (rst_n),
      .take_window  (take_window),
      .take_port    (PORT_W'(grant_index)),
      .take_tag     (chosen.tag),
      .take_gen     (chosen.gen),
      .exit_valid   (exit_valid),
      .exit_desc    (exit_desc),
      .vrd_valid    (vrd_valid),
      .vrd          (vrd),
      .vrd_ready    (vrd_ready),
      .port_in_reset(port_in_reset),
      .cdesc_valid  (cdesc_valid),
      .cdesc        (cdesc),
      .cdesc_ready  (cdesc_ready),
      .cvrd_valid   (cvrd_valid),
      .cvrd         (cvrd),
      .cvrd_ready   (cvrd_ready),
      .pdesc_valid  (pdesc_valid),
      .pdesc        (pdesc),
      .pdesc_ready  (pdesc_ready),
      .pvrd_valid   (pvrd_valid),
      .pvrd         (pvrd),
      .pvrd_ready   (pvrd_ready),
      .c_count      (c_count),
      .p_count      (p_count),
      .flush_block  (flush_block),
      .busy_slot    (busy_slot)
  );


  // --------------------------------------------------------------------------
  // Counter events and interrupt sources
  // --------------------------------------------------------------------------
  logic stale_q;

  always_comb begin
    count_event              = '0;
    count_event[CNT_TICK]    = exit_valid && exit_desc.role == ROLE_TICK;
    count_event[CNT_ORDER]   = exit_valid && exit_desc.role == ROLE_ORDER;
    count_event[CNT_PROBE]   = exit_valid && exit_desc.role == ROLE_PROBE;
    count_event[CNT_IGNORE]  = exit_valid && exit_desc.role == ROLE_IGNORE;
    count_event[CNT_MISS]    = exit_valid && exit_miss;
    count_event[CNT_DEMOTE]  = exit_valid && exit_demote;
    count_event[CNT_STALE]   = take_stale;
    count_event[CNT_BARRIER] = copy_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stale_q <= 1'b0;
    end else begin
      stale_q <= take_stale;
    end
  end

  always_comb begin
    irq_src             = '0;
    irq_src.commit_done = barrier_done;
    irq_src.error       = stale_q;
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_barrier_queue_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit.valid |-> int'(queued_q) < CLS_BARRIER_DEPTH || copy_q);

  a_barrier_queue_count :
  assert property (@(posedge clk) disable iff (!rst_n) int'(queued_q) <= CLS_BARRIER_DEPTH);

  a_commit_generation_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit.valid && pending_q |-> commit.gen == queue_gen_q[int'(queued_q) - 1] + 1'b1);

  a_commit_newer_than_active :
  assert property (@(posedge clk) disable iff (!rst_n) commit.valid |-> gen_older(
      active_gen_q, commit.gen
  ));

  a_copy_only_when_pending :
  assert property (@(posedge clk) disable iff (!rst_n) copy_q |-> pending_q);

  a_marker_class_stale :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_live && chosen.marker |->
      stale_marker_q[grant_index] == !gen_older(
      active_gen_q, chosen.gen
  ));

  a_marker_class_barrier :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_live && chosen.marker |->
      barrier_marker_q[grant_index] == (pending_q && chosen.gen == barrier_gen_q));

  a_window_port :
  assert property (@(posedge clk) disable iff (!rst_n) grant_live |-> chosen.port == PORT_W'(grant_index));

  a_window_kind_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_live |-> win_valid[grant_index] && chosen.marker == marker_held_q[grant_index]);


  a_window_generation :
  assert property (@(posedge clk) disable iff (!rst_n) take_window |-> chosen.gen == active_gen_q);

  a_pipe_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) pipe_count_q <= PIPE_W'(12));

  a_copy_pipeline_empty :
  assert property (@(posedge clk) disable iff (!rst_n) copy_q |-> pipe_count_q == '0 && !take_window);

  a_barrier_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) barrier_done |=> !barrier_done);

  for (genvar p = 0; p < NP; p++) begin : g_port_checks
    // Registered copy instead of $stable, which misreads this wide struct
    logic        held_q;
    gsb_window_t offered_q;

    always_ff @(posedge clk) begin
      held_q    <= win_valid[p] && !win_ready[p] && !port_in_reset[p];
      offered_q <= win[p];
    end

    a_win_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        held_q && !port_in_reset[p] |-> win_valid[p] && win[p] == offered_q);

    a_no_grant_in_reset :
    assert property (@(posedge clk) disable iff (!rst_n) port_in_reset[p] |-> !win_ready[p]);

    a_no_window_after_arrival :
    assert property (@(posedge clk) disable iff (!rst_n) arrived_q[p] |-> !win_ready[p]);
  end
`endif

endmodule
