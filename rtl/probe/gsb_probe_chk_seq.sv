// ============================================================================
// gsb_probe_chk_seq.sv : probe sequence tracking and latency samples
// ============================================================================

module gsb_probe_chk_seq
  import gsb_pkg::*;
  import gsb_probe_chk_pkg::*;
#(
    parameter  gsb_cfg_t    CFG = GSB_CFG_FULL,
    localparam int unsigned NP  = CFG.num_ports,
    localparam int unsigned NS  = CFG.probe_streams
) (
    input logic clk,
    input logic rst_n,

    input  logic         pdesc_valid,
    input  gsb_desc_t    pdesc,
    output logic         pdesc_ready,
    input  logic         pvrd_valid,
    input  gsb_verdict_t pvrd,
    output logic         pvrd_ready,

    output logic        psmp_valid,
    output gsb_sample_t psmp,
    input  logic        psmp_ready,

    input gsb_pchk_stream_cfg_t          stream_cfg[NUM_SLOTS][NS],
    input logic                 [NS-1:0] restart,

    output gsb_pchk_seq_event_t                 seq_event,
    output logic                [       NS-1:0] started,
    output logic                [    SEQ_W-1:0] expected [NS],
    output logic                [NUM_SLOTS-1:0] busy_slot
);

  localparam int unsigned PEND_DEPTH = CFG.probe_pend_depth;
  localparam int unsigned SAMPLE_DEPTH = CFG.probe_sample_depth;
  localparam int unsigned STREAM_SEL_W = $clog2(NS);
  localparam int unsigned PEND_CW = $clog2(PEND_DEPTH + 1);
  localparam int unsigned SAMPLE_CW = $clog2(SAMPLE_DEPTH + 1);
  localparam int unsigned HELD_W = $clog2(NP * PEND_DEPTH + SAMPLE_DEPTH + 1);
  localparam int unsigned INFLIGHT_W = 3;
  localparam int unsigned SHIFT_W = $clog2(WINDOW_FRAMES);

  typedef logic [STREAM_SEL_W-1:0] stream_sel_t;

  typedef struct packed {
    logic [TAG_W-1:0]            tag;
    logic [STREAM_W-1:0]         stream;
    logic [SEQ_W-1:0]            seq;
    logic signed [LATENCY_W-1:0] latency;
    logic                        step;
    logic                        start_locked;
    logic                        tracked;
    logic [GEN_W-1:0]            gen;
    gsb_ts_t                     ts;
  } pending_t;

  typedef struct packed {
    pending_t          frame;
    logic [PORT_W-1:0] port;
    logic              good;
    logic              flushed;
  } frame_t;

  typedef struct packed {
    gsb_verdict_t vrd;
    logic         keep;  // a descriptor of the flushed port came with the token
  } verdict_t;

  // --------------------------------------------------------------------------
  // Descriptor stage: settings, latency and queue push
  // --------------------------------------------------------------------------
  logic                               d1_valid_q;
  /* verilator lint_off UNUSEDSIGNAL */  // correlator fields and the PRBS order are not needed
  gsb_desc_t                          d1_q;
  gsb_pchk_stream_cfg_t               d1_cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  pending_t                           d1_frame;
  logic                 [PEND_CW-1:0] queue_count[NP];
  logic                               queue_full [NP];
  logic                               queue_empty[NP];
  pending_t                           queue_head [NP];
  logic                 [     NP-1:0] queue_pop;
  logic                 [  PEND_CW:0] load_next  [NP];
  logic                               room_q     [NP];
  logic                               desc_take;

  logic                               alive_q;

  // Neither input is taken until the cycle after reset ends
  assign pdesc_ready = alive_q && room_q[pdesc.port];
  assign desc_take   = pdesc_valid && pdesc_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alive_q    <= 1'b0;
      d1_valid_q <= 1'b0;
    end else begin
      alive_q    <= 1'b1;
      d1_valid_q <= desc_take;
    end
  end

  // Room of each port for one more descriptor, formed a cycle early from the
  // queue count, the descriptor in d1 and this cycle's push, take and pop.
  // This keeps pdesc_ready to a flop select by pdesc.port, because a count
  // and compare after the port select missed the input-to-output budget.
  always_comb begin
    for (int p = 0; p < NP; p++) begin
      load_next[p] = (PEND_CW + 1)'(queue_count[p]) +
          (PEND_CW + 1)'(d1_valid_q && int'(d1_q.port) == p && !queue_full[p]) -
          (PEND_CW + 1)'(queue_pop[p] && !queue_empty[p]) +
          (PEND_CW + 1)'(desc_take && int'(pdesc.port) == p);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < NP; p++) begin
        room_q[p] <= 1'b1;
      end
    end else begin
      for (int p = 0; p < NP; p++) begin
        room_q[p] <= load_next[p] < (PEND_CW + 1)'(PEND_DEPTH);
      end
    end
  end

  // d1_q loads every cycle and is read only with d1_valid_q, so pdesc_ready
  // drives no load enable of its width
  always_ff @(posedge clk) begin
    d1_q <= pdesc;
  end

  assign d1_cfg = stream_cfg[gen_slot(d1_q.gen)][d1_q.probe.stream[STREAM_SEL_W-1:0]];

  always_comb begin
    d1_frame.tag          = d1_q.tag;
    d1_frame.stream       = d1_q.probe.stream;
    d1_frame.seq          = d1_q.probe.seq;
    d1_frame.latency      = LATENCY_W'(time16(d1_q.ts.u) - time16(d1_q.probe.tx_ts.u));
    d1_frame.step         = d1_q.ts.epoch != d1_q.probe.tx_ts.epoch;
    d1_frame.start_locked = d1_q.probe.tx_ts.locked;
    d1_frame.tracked      = int'(d1_q.probe.stream) < NS && d1_cfg.enable &&
        d1_cfg.port == d1_q.port;
    d1_frame.gen          = d1_q.gen;
    d1_frame.ts           = d1_q.ts;
  end

  for (genvar p = 0; p < NP; p++) begin : g_queue
    gsb_fifo #(
        .T    (pending_t),
        .DEPTH(PEND_DEPTH)
    ) u_queue (
        .clk  (clk),
        .rst_n(rst_n),
        .push (d1_valid_q && int'(d1_q.port) == p),
        .wdata(d1_frame),
        .full (queue_full[p]),
        .pop  (queue_pop[p]),
        .rdata(queue_head[p]),
        .empty(queue_empty[p]),
        .count(queue_count[p])
    );
  end

  // --------------------------------------------------------------------------
  // Verdict stages
  // --------------------------------------------------------------------------
  // Two register stages put every verdict behind the push of its descriptor,
  // even one that arrives in the same cycle.
  logic                      v1_valid_q;
  verdict_t                  v1_q;
  logic                      v2_valid_q;
  verdict_t                  v2_q;
  logic                      v2_done;
  logic                      flush_started_q;
  logic     [   PEND_CW-1:0] flush_left_q;
  logic     [   PEND_CW-1:0] flush_left;
  logic                      pop_valid;
  logic     [    PORT_W-1:0] pop_port;
  logic                      pop_flushed;
  logic                      v2_is_flush;
  logic                      v1_is_flush;
  logic                      s1_valid_q;
  logic                      s2_valid_q;
  logic                      s3_valid_q;
  logic     [ SAMPLE_CW-1:0] sample_count;
  logic     [INFLIGHT_W-1:0] inflight;

  assign v1_is_flush = v1_valid_q && v1_q.vrd.kind == VERDICT_FLUSH;
  assign v2_is_flush = v2_valid_q && v2_q.vrd.kind == VERDICT_FLUSH;
  assign inflight = INFLIGHT_W'(v1_valid_q) + INFLIGHT_W'(v2_valid_q) + INFLIGHT_W'(s1_valid_q) +
      INFLIGHT_W'(s2_valid_q) + INFLIGHT_W'(s3_valid_q);

  // Room for every verdict in flight to leave a sample, plus this one
  assign pvrd_ready = alive_q && !v1_is_flush && !v2_is_flush &&
      ((SAMPLE_CW + 1)'(sample_count) + (SAMPLE_CW + 1)'(inflight) < (SAMPLE_CW + 1)'(SAMPLE_DEPTH));

  always_comb begin
    flush_left = flush_started_q ? flush_left_q : queue_count[v2_q.vrd.port] - PEND_CW'(v2_q.keep);
    pop_port = v2_q.vrd.port;
    pop_flushed = v2_is_flush;
    pop_valid = v2_valid_q && (!v2_is_flush || flush_left != '0);
    v2_done = !v2_is_flush || flush_left <= PEND_CW'(1);
    queue_pop = '0;
    queue_pop[pop_port] = pop_valid;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v1_valid_q      <= 1'b0;
      v2_valid_q      <= 1'b0;
      flush_started_q <= 1'b0;
      flush_left_q    <= '0;
    end else begin
      if (!v2_valid_q || v2_done) begin
        v2_valid_q <= v1_valid_q;
        v1_valid_q <= pvrd_valid && pvrd_ready;
      end
      if (v2_is_flush && !v2_done) begin
        flush_started_q <= 1'b1;
        flush_left_q    <= flush_left - PEND_CW'(pop_valid);
      end else begin
        flush_started_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!v2_valid_q || v2_done) begin
      v2_q <= v1_q;
      if (pvrd_valid && pvrd_ready) begin
        v1_q.vrd  <= pvrd;
        v1_q.keep <= desc_take && pdesc.port == pvrd.port;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Stage 1: distance to the expected number
  // --------------------------------------------------------------------------
  frame_t                     s1_q;
  frame_t                     s2_q;
  logic   [        SEQ_W-1:0] expected_q   [NS];
  logic   [WINDOW_FRAMES-1:0] bitmap_q     [NS];
  logic   [           NS-1:0] started_q;
  stream_sel_t                s1_stream;
  stream_sel_t                s2_stream;

  logic   [        SEQ_W-1:0] s2_next_q;
  logic   [        SEQ_W-1:0] s2_ahead_q;
  logic   [        SEQ_W-1:0] s2_behind_q;
  logic                       s2_started_q;
  logic                       s2_good;
  logic                       s2_advance;
  logic                       forward;
  logic   [        SEQ_W-1:0] s1_ahead;
  logic   [        SEQ_W-1:0] s1_behind;
  logic                       s1_started;

  assign s2_good    = s2_valid_q && s2_q.frame.tracked && s2_q.good && !s2_q.flushed;
  assign s2_advance = s2_good && (!s2_started_q || !s2_ahead_q[SEQ_W-1]);
  assign forward    = s2_advance && s2_q.frame.stream == s1_q.frame.stream;
  assign s1_stream  = s1_q.frame.stream[STREAM_SEL_W-1:0];
  assign s2_stream  = s2_q.frame.stream[STREAM_SEL_W-1:0];

  // Both differences are formed against the stored and the forwarded number,
  // and the choice is made after the subtracts. A restart also clears the
  // flag of the frame in this stage, which was read before the clear or
  // forwarded from stage 2, so the restart applies from this frame on.
  always_comb begin
    s1_ahead   = forward ? s1_q.frame.seq - s2_next_q : s1_q.frame.seq - expected_q[s1_stream];
    s1_behind  = forward ? s2_next_q - s1_q.frame.seq : expected_q[s1_stream] - s1_q.frame.seq;
    s1_started = (started_q[s1_stream] || (s2_good && s2_q.frame.stream == s1_q.frame.stream)) &&
        !restart[s1_stream];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= pop_valid;
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (pop_valid) begin
      s1_q.frame   <= queue_head[pop_port];
      s1_q.port    <= pop_port;
      s1_q.good    <= v2_q.vrd.good && !pop_flushed;
      s1_q.flushed <= pop_flushed;
    end
    if (s1_valid_q) begin
      s2_q         <= s1_q;
      s2_next_q    <= s1_q.frame.seq + 1'b1;
      s2_ahead_q   <= s1_ahead;
      s2_behind_q  <= s1_behind;
      s2_started_q <= s1_started;
    end
  end

  // --------------------------------------------------------------------------
  // Stage 2: window and counters
  // --------------------------------------------------------------------------
  logic                                    in_window;
  logic                [      SHIFT_W-1:0] window_bit;
  logic                [WINDOW_FRAMES-1:0] window;
  logic                [WINDOW_FRAMES-1:0] shifted;
  logic                                    seen;
  gsb_pchk_seq_event_t                     event_next;

  assign window = bitmap_q[s2_stream];
  assign in_window = (s2_behind_q != '0) && (s2_behind_q <= SEQ_W'(WINDOW_FRAMES));
  assign window_bit = SHIFT_W'(s2_behind_q - 1'b1);
  assign seen = window[window_bit];
  assign shifted    = (s2_ahead_q >= SEQ_W'(WINDOW_FRAMES - 1)) ? WINDOW_FRAMES'(1) :
      ((window << 1) << s2_ahead_q[SHIFT_W-1:0]) | WINDOW_FRAMES'(1);

  always_comb begin
    event_next        = '0;
    event_next.stream = s2_q.frame.stream;
    if (s2_valid_q && s2_q.frame.tracked) begin
      event_next.valid = 1'b1;
      if (s2_q.flushed) begin
        event_next.flushed = 1'b1;
      end else if (!s2_q.good) begin
        event_next.bad = 1'b1;
      end else begin
        event_next.received = 1'b1;
        if (s2_started_q && !s2_ahead_q[SEQ_W-1]) begin
          event_next.lost = s2_ahead_q;
        end else if (s2_started_q && in_window) begin
          event_next.duplicate = seen;
          event_next.reordered = !seen;
        end else if (s2_started_q) begin
          event_next.late = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q <= '0;
      for (int s = 0; s < NS; s++) begin
        expected_q[s] <= '0;
        bitmap_q[s]   <= '0;
      end
    end else begin
      if (s2_good) begin
        if (!s2_started_q) begin
          expected_q[s2_stream] <= s2_next_q;
          bitmap_q[s2_stream]   <= WINDOW_FRAMES'(1);
          started_q[s2_stream]  <= 1'b1;
        end else if (!s2_ahead_q[SEQ_W-1]) begin
          expected_q[s2_stream] <= s2_next_q;
          bitmap_q[s2_stream]   <= shifted;
        end else if (in_window && !seen) begin
          bitmap_q[s2_stream][window_bit] <= 1'b1;
        end
      end
      for (int s = 0; s < NS; s++) begin
        if (restart[s]) begin
          started_q[s] <= 1'b0;
        end
      end
    end
  end

  assign started  = started_q;
  assign expected = expected_q;

  // --------------------------------------------------------------------------
  // Stage 3: events and samples
  // --------------------------------------------------------------------------
  gsb_sample_t sample_q;
  logic        sample_push_q;
  logic        sample_empty;
  logic        sample_full;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_valid_q    <= 1'b0;
      sample_push_q <= 1'b0;
      seq_event     <= '0;
    end else begin
      s3_valid_q    <= s2_valid_q;
      sample_push_q <= s2_good;
      seq_event     <= event_next;
    end
  end

  always_ff @(posedge clk) begin
    if (s2_good) begin
      sample_q.source       <= SOURCE_W'(PROBE_SOURCE0) + SOURCE_W'(s2_q.frame.stream);
      sample_q.latency      <= s2_q.frame.latency;
      sample_q.gen          <= s2_q.frame.gen;
      sample_q.start_gen    <= s2_q.frame.gen;
      sample_q.step         <= s2_q.frame.step;
      sample_q.start_locked <= s2_q.frame.start_locked;
      sample_q.end_locked   <= s2_q.frame.ts.locked;
      sample_q.start_port   <= '0;
      sample_q.end_port     <= s2_q.port;
      sample_q.start_tag    <= '0;
      sample_q.end_tag      <= s2_q.frame.tag;
      sample_q.seq          <= s2_q.frame.seq;
      sample_q.end_ts       <= s2_q.frame.ts;
    end
  end

  gsb_fifo #(
      .T    (gsb_sample_t),
      .DEPTH(SAMPLE_DEPTH)
  ) u_samples (
      .clk  (clk),
      .rst_n(rst_n),
      .push (sample_push_q),
      .wdata(sample_q),
      .full (sample_full),
      .pop  (psmp_ready),
      .rdata(psmp),
      .empty(sample_empty),
      .count(sample_count)
  );

  assign psmp_valid = !sample_empty;

  // --------------------------------------------------------------------------
  // Settings slots in use
  // --------------------------------------------------------------------------
  logic [HELD_W-1:0] held_q     [NUM_SLOTS];
  logic              queue_push;
  logic [SLOT_W-1:0] push_slot;
  logic              queue_take;
  logic [SLOT_W-1:0] take_slot;
  logic              sample_pop;
  logic [SLOT_W-1:0] pop_slot;

  assign queue_push = d1_valid_q;
  assign push_slot  = gen_slot(d1_q.gen);
  assign queue_take = pop_valid;
  assign take_slot  = gen_slot(queue_head[pop_port].gen);
  assign sample_pop = psmp_valid && psmp_ready;
  assign pop_slot   = gen_slot(psmp.gen);

  // Frames in the queues and samples in the buffer, by generation slot
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int n = 0; n < NUM_SLOTS; n++) begin
        held_q[n] <= '0;
      end
    end else begin
      for (int n = 0; n < NUM_SLOTS; n++) begin
        held_q[n] <= held_q[n] + HELD_W'(queue_push && int'(push_slot) == n) +
            HELD_W'(sample_push_q && int'(gen_slot(sample_q.gen)) == n) - HELD_W
            '(queue_take && int'(take_slot) == n) - HELD_W'(sample_pop && int'(pop_slot) == n);
      end
    end
  end

  always_comb begin
    for (int n = 0; n < NUM_SLOTS; n++) begin
      busy_slot[n] = held_q[n] != '0;
    end
    if (d1_valid_q) begin
      busy_slot[push_slot] = 1'b1;
    end
    if (s1_valid_q) begin
      busy_slot[gen_slot(s1_q.frame.gen)] = 1'b1;
    end
    if (s2_valid_q) begin
      busy_slot[gen_slot(s2_q.frame.gen)] = 1'b1;
    end
    if (sample_push_q) begin
      busy_slot[gen_slot(sample_q.gen)] = 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  for (genvar p = 0; p < NP; p++) begin : g_room_check
    logic [PEND_CW:0] port_load;

    assign port_load = (PEND_CW + 1)'(queue_count[p]) +
        (PEND_CW + 1)'(d1_valid_q && int'(d1_q.port) == p);

    a_room_exact :
    assert property (@(posedge clk) disable iff (!rst_n)
        room_q[p] == (port_load < (PEND_CW + 1)'(PEND_DEPTH)));
  end

  a_untracked_stream :
  assert property (@(posedge clk) disable iff (!rst_n)
      s2_valid_q && s2_q.frame.tracked |-> int'(s2_q.frame.stream) < NS);

  a_queue_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) d1_valid_q |-> !queue_full[d1_q.port]);

  a_verdict_has_descriptor :
  assert property (@(posedge clk) disable iff (!rst_n)
      v2_valid_q && !v2_is_flush |-> !queue_empty[v2_q.vrd.port]);

  a_verdict_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      v2_valid_q && !v2_is_flush |-> queue_head[v2_q.vrd.port].tag == v2_q.vrd.tag);

  a_samples_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) sample_push_q |-> !sample_full);

  a_sample_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      psmp_valid && !psmp_ready |=> psmp_valid && $stable(
      psmp
  ));

  a_buffered_sample_slot_busy :
  assert property (@(posedge clk) disable iff (!rst_n) psmp_valid |-> busy_slot[gen_slot(
      psmp.gen
  )]);

  a_queued_slot_busy :
  assert property (@(posedge clk) disable iff (!rst_n) pop_valid |-> busy_slot[gen_slot(
      queue_head[pop_port].gen
  )]);

  a_no_verdict_behind_flush :
  assert property (@(posedge clk) disable iff (!rst_n) v2_is_flush && !v2_done |-> !v1_valid_q);
`endif

endmodule
