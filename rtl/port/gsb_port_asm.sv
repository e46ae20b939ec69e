// ============================================================================
// gsb_port_asm.sv : core-side frame assembler, windows and verdicts
// ============================================================================

module gsb_port_asm
  import gsb_pkg::*;
#(
    parameter int unsigned PORT_INDEX = 0
) (
    input logic clk,
    input logic rst_n,

    // Port reset seen in the core domain
    input logic port_reset,

    // Frame-record FIFO read side
    input  logic      rec_valid,
    input  gsb_frec_t rec_data,
    input  logic      rec_near_full,
    input  logic      rec_keep_start,
    output logic      rec_pop,
    output logic      rec_drop,

    // Windows and markers
    output logic        win_valid,
    output gsb_window_t win,
    input  logic        win_ready,

    // Verdicts and flush tokens
    output logic         vrd_valid,
    output gsb_verdict_t vrd,
    input  logic         vrd_ready,

    // Probe-EtherType words
    output logic            pword_valid,
    output gsb_probe_word_t pword,

    // Counter events
    output logic           event_valid,
    output gsb_frame_end_t event_end,
    output logic           event_dropped,

    output logic [NUM_SLOTS-1:0] busy_slot
);

  localparam int unsigned BUFFERS = 2;
  localparam int unsigned INDEX_W = $clog2(WIN_WORDS) + 1;
  localparam int unsigned VRD_DEPTH = 4;
  localparam int unsigned BUSY_W = 5;
  localparam int unsigned AHEAD_W = 4;
  localparam int unsigned MARKS_W = $clog2(NUM_SLOTS + 1);
  // Start entry data word: probe flag and the markers due ahead of the frame
  localparam int unsigned PROBE_BIT = 0;
  localparam int unsigned MARK_LSB = 1;
  localparam logic [PORT_W-1:0] PORT = PORT_W'(PORT_INDEX);

  typedef enum logic [1:0] {
    BUF_FREE,
    BUF_FILL,
    BUF_READY
  } buf_state_e;

  typedef struct packed {
    gsb_verdict_t      verdict;
    logic [SLOT_W-1:0] slot;
  } vrd_entry_t;

  // --------------------------------------------------------------------------
  // Window buffers
  // --------------------------------------------------------------------------
  buf_state_e  buf_state_q[BUFFERS];
  gsb_window_t buf_q      [BUFFERS];
  logic        fill_ptr_q;
  logic        send_ptr_q;
  logic        fill_free;

  assign fill_free = buf_state_q[fill_ptr_q] == BUF_FREE;
  assign win_valid = buf_state_q[send_ptr_q] == BUF_READY;
  assign win       = buf_q[send_ptr_q];

  // --------------------------------------------------------------------------
  // Entry decode
  // --------------------------------------------------------------------------
  logic                             frame_active_q;
  logic                             frame_probe_q;
  logic                             frame_window_q;
  logic             [  INDEX_W-1:0] frame_index_q;
  logic             [WIN_CNT_W-1:0] frame_bytes_q;
  logic                             frame_pword_q;
  gsb_frame_start_t                 frame_start_q;
  logic             [  MARKS_W-1:0] marks_done_q;
  logic             [  MARKS_W-1:0] start_marks;
  logic             [    GEN_W-1:0] marker_gen;
  logic                             marks_counted;
  logic                             flush_pending_q;

  logic                             vrd_push;
  vrd_entry_t                       vrd_in;
  logic                             vrd_full;
  logic                             vrd_empty;
  vrd_entry_t                       vrd_head;
  logic                             vrd_pop;
  logic                             vrd_discard;
  logic                             vrd_fifo_pop;

  logic                             do_marker;
  logic                             do_start;
  logic                             do_drop;
  logic                             discard_q;
  logic             [GAP_ERR_W-1:0] gap_carry_q;
  logic                             do_word;
  logic                             word_in_window;
  logic                             window_complete;
  logic                             accept_entry;

  always_comb begin
    do_marker = 1'b0;
    do_start = 1'b0;
    do_drop = 1'b0;
    do_word = 1'b0;
    rec_pop = 1'b0;
    accept_entry = rec_valid && !flush_pending_q && !port_reset;
    start_marks = rec_data.data[MARK_LSB+:MARKS_W];
    // A START that advances several generations brings their markers in
    // order, and so does the MARKER left by a START refused for room
    marks_counted = rec_data.kind == FREC_START ||
                    (rec_data.kind == FREC_MARKER && start_marks != '0);
    marker_gen     = marks_counted ?
                     rec_data.start.gen - GEN_W'(start_marks) + GEN_W'(marks_done_q) + 1'b1 :
                     rec_data.start.gen;
    word_in_window = frame_window_q && frame_index_q < INDEX_W'(WIN_WORDS);
    if (accept_entry) begin
      unique case (rec_data.kind)
        FREC_MARKER: begin
          do_marker = fill_free;
          rec_pop   = fill_free && (!marks_counted || marks_done_q + 1'b1 == start_marks);
        end
        FREC_START: begin
          if (marks_done_q != start_marks) begin
            do_marker = fill_free;
          end else begin
            do_start = fill_free;
            do_drop  = !fill_free && rec_near_full && !rec_keep_start;
            rec_pop  = fill_free || do_drop;
          end
        end
        default: begin
          // A marker carried on a word past the window needs a free buffer
          if ((!frame_active_q || !rec_data.end_valid || !vrd_full) &&
              (!rec_data.marker || fill_free)) begin
            do_word   = frame_active_q;
            do_marker = rec_data.marker;
            rec_pop   = 1'b1;
          end
        end
      endcase
    end
    window_complete = do_word && word_in_window &&
                      (rec_data.end_valid || frame_index_q == INDEX_W'(WIN_WORDS - 1));
  end

  assign rec_drop = do_drop;

  // --------------------------------------------------------------------------
  // Buffer and frame state
  // --------------------------------------------------------------------------
  logic win_accept;
  logic ahead_inc;
  logic ahead_dec;
  logic [AHEAD_W-1:0] ahead_q;
  logic flush_send;
  logic flush_hold_q;

  assign win_accept = win_valid && win_ready;
  assign ahead_inc  = win_accept && !buf_q[send_ptr_q].marker;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int b = 0; b < BUFFERS; b++) begin
        buf_state_q[b] <= BUF_FREE;
      end
      fill_ptr_q      <= 1'b0;
      send_ptr_q      <= 1'b0;
      frame_active_q  <= 1'b0;
      frame_probe_q   <= 1'b0;
      frame_window_q  <= 1'b0;
      frame_index_q   <= '0;
      frame_bytes_q   <= '0;
      frame_pword_q   <= 1'b0;
      marks_done_q    <= '0;
      flush_pending_q <= 1'b0;
    end else begin
      if (win_accept) begin
        buf_state_q[send_ptr_q] <= BUF_FREE;
        send_ptr_q              <= !send_ptr_q;
      end

      if (do_marker) begin
        buf_state_q[fill_ptr_q] <= BUF_READY;
        fill_ptr_q              <= !fill_ptr_q;
        if (marks_counted) begin
          marks_done_q <= rec_pop ? '0 : marks_done_q + 1'b1;
        end
      end

      if (do_start) begin
        buf_state_q[fill_ptr_q] <= BUF_FILL;
        frame_active_q          <= 1'b1;
        frame_probe_q           <= rec_data.data[PROBE_BIT];
        frame_window_q          <= 1'b1;
        frame_index_q           <= '0;
        frame_bytes_q           <= '0;
        frame_pword_q           <= 1'b0;
        marks_done_q            <= '0;
      end

      if (do_drop) begin
        marks_done_q <= '0;
      end

      if (do_word) begin
        if (frame_index_q != INDEX_W'(WIN_WORDS)) begin
          frame_index_q <= frame_index_q + 1'b1;
        end
        frame_bytes_q <= frame_bytes_q + WIN_CNT_W'(rec_data.bytes);
        if (frame_probe_q) begin
          frame_pword_q <= 1'b1;
        end
        if (window_complete) begin
          buf_state_q[fill_ptr_q] <= BUF_READY;
          fill_ptr_q              <= !fill_ptr_q;
          frame_window_q          <= 1'b0;
        end
        if (rec_data.end_valid) begin
          frame_active_q <= 1'b0;
        end
      end

      // A port reset drops the frame in progress and every window not yet
      // taken, because the classifier takes nothing from the port until the
      // flush token has left. A window taken in this cycle counts as delivered.
      if (port_reset) begin
        flush_pending_q <= 1'b1;
        frame_active_q  <= 1'b0;
        frame_window_q  <= 1'b0;
        marks_done_q    <= '0;
        for (int b = 0; b < BUFFERS; b++) begin
          buf_state_q[b] <= BUF_FREE;
        end
        send_ptr_q <= fill_ptr_q;
      end else if (flush_send && vrd_ready) begin
        flush_pending_q <= 1'b0;
      end
    end
  end

  // Window contents
  always_ff @(posedge clk) begin
    if (do_marker) begin
      buf_q[fill_ptr_q]        <= '0;
      buf_q[fill_ptr_q].port   <= PORT;
      buf_q[fill_ptr_q].gen    <= marker_gen;
      buf_q[fill_ptr_q].marker <= 1'b1;
    end
    if (do_start) begin
      buf_q[fill_ptr_q]      <= '0;
      buf_q[fill_ptr_q].port <= PORT;
      buf_q[fill_ptr_q].tag  <= rec_data.start.tag;
      buf_q[fill_ptr_q].ts   <= rec_data.start.ts;
      buf_q[fill_ptr_q].gen  <= rec_data.start.gen;
    end
    if (do_word && word_in_window) begin
      for (int w = 0; w < WIN_WORDS; w++) begin
        if (frame_index_q == INDEX_W'(w)) begin
          buf_q[fill_ptr_q].data[64*w+:64] <= rec_data.data;
        end
      end
      buf_q[fill_ptr_q].bytes <= frame_bytes_q + WIN_CNT_W'(rec_data.bytes);
      if (rec_data.end_valid) begin
        buf_q[fill_ptr_q].ended  <= 1'b1;
        buf_q[fill_ptr_q].length <= rec_data.fend.length;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (do_start) begin
      frame_start_q <= rec_data.start;
    end
  end

  // --------------------------------------------------------------------------
  // Verdict lane
  // --------------------------------------------------------------------------
  assign vrd_push              = do_word && rec_data.end_valid;
  assign vrd_in.verdict.kind   = VERDICT_END;
  assign vrd_in.verdict.port   = PORT;
  assign vrd_in.verdict.tag    = frame_start_q.tag;
  assign vrd_in.verdict.good   = rec_data.fend.good;
  assign vrd_in.verdict.length = rec_data.fend.length;
  assign vrd_in.verdict.errors = rec_data.fend.errors;
  assign vrd_in.slot           = gen_slot(frame_start_q.gen);

  /* verilator lint_off PINCONNECTEMPTY */  // occupancy not needed
  gsb_fifo #(
      .T    (vrd_entry_t),
      .DEPTH(VRD_DEPTH)
  ) u_vrd_fifo (
      .clk  (clk),
      .rst_n(rst_n),
      .push (vrd_push),
      .wdata(vrd_in),
      .full (vrd_full),
      .pop  (vrd_fifo_pop),
      .rdata(vrd_head),
      .empty(vrd_empty),
      .count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // A verdict waits until its own window has been accepted. The flush token
  // goes out once every verdict of a delivered window has been sent.
  logic verdict_send;

  assign verdict_send = !vrd_empty && ahead_q != '0;

  // Verdicts of windows dropped by a port reset lie behind those of the
  // delivered windows, so they are the ones left when ahead_q reaches zero
  assign vrd_discard = flush_pending_q && !vrd_empty && ahead_q == '0;
  assign vrd_fifo_pop = vrd_pop || vrd_discard;
  assign flush_send   = flush_pending_q && (!port_reset || flush_hold_q) && vrd_empty &&
                        buf_state_q[0] != BUF_READY && buf_state_q[1] != BUF_READY;
  assign vrd_valid = verdict_send || flush_send;
  assign vrd_pop = verdict_send && vrd_ready;
  assign ahead_dec = vrd_pop;

  always_comb begin
    vrd = vrd_head.verdict;
    if (!verdict_send) begin
      vrd      = '0;
      vrd.kind = VERDICT_FLUSH;
      vrd.port = PORT;
    end
  end

  // A presented flush token stays up even if another port reset begins
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_hold_q <= 1'b0;
    end else begin
      flush_hold_q <= flush_send && !vrd_ready;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ahead_q <= '0;
    end else if (flush_send && vrd_ready) begin
      ahead_q <= '0;
    end else if (ahead_inc != ahead_dec) begin
      ahead_q <= ahead_inc ? ahead_q + 1'b1 : ahead_q - 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Busy slots: frames from start pop to verdict or flush hand-off
  // --------------------------------------------------------------------------
  logic [BUSY_W-1:0] busy_q[NUM_SLOTS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        busy_q[s] <= '0;
      end
    end else if (flush_send && vrd_ready) begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        busy_q[s] <= '0;
      end
    end else begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if ((do_start && gen_slot(
                rec_data.start.gen
            ) == SLOT_W'(s)) != (vrd_fifo_pop && vrd_head.slot == SLOT_W'(s))) begin
          busy_q[s] <= (do_start && gen_slot(rec_data.start.gen) == SLOT_W'(s)) ? busy_q[s] + 1'b1 :
              busy_q[s] - 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      busy_slot[s] = busy_q[s] != '0;
    end
  end

  // --------------------------------------------------------------------------
  // Dropped frames
  // --------------------------------------------------------------------------
  // The entries of a dropped frame are popped with no frame active, so they
  // leave nothing behind. Its gap errors move to the next delivered frame,
  // unless a port reset discards them first.
  logic [GAP_ERR_W:0] gap_sum;
  logic discard_end;

  assign discard_end = discard_q && rec_pop && !frame_active_q && rec_data.kind != FREC_START &&
                       rec_data.kind != FREC_MARKER && rec_data.end_valid;
  assign gap_sum = (GAP_ERR_W + 1)'(gap_carry_q) + (GAP_ERR_W + 1)'(rec_data.fend.gap_errors);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      discard_q   <= 1'b0;
      gap_carry_q <= '0;
    end else begin
      if (port_reset) begin
        discard_q <= 1'b0;
      end else if (do_drop) begin
        discard_q <= 1'b1;
      end else if (discard_end) begin
        discard_q <= 1'b0;
      end

      if (port_reset) begin
        gap_carry_q <= '0;
      end else if (discard_end) begin
        gap_carry_q <= gap_sum[GAP_ERR_W] ? '1 : gap_sum[GAP_ERR_W-1:0];
      end else if (do_word && rec_data.end_valid) begin
        gap_carry_q <= '0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Probe words and counter events
  // --------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pword_valid   <= 1'b0;
      event_valid   <= 1'b0;
      event_dropped <= 1'b0;
    end else begin
      pword_valid <= (do_word && frame_probe_q) || (port_reset && frame_active_q && frame_pword_q);
      event_valid <= do_word && rec_data.end_valid;
      event_dropped <= do_drop;
    end
  end

  always_ff @(posedge clk) begin
    pword.port <= PORT;
    pword.tag  <= frame_start_q.tag;
    pword.ts   <= frame_start_q.ts;
    pword.gen  <= frame_start_q.gen;
    if (port_reset) begin
      // Frame cut by the reset: close it for the checker lane
      pword.sof                   <= 1'b0;
      pword.eof                   <= 1'b1;
      pword.data                  <= '0;
      pword.bytes                 <= '0;
      pword.fend                  <= '0;
      pword.fend.errors.truncated <= 1'b1;
    end else begin
      pword.sof   <= !frame_pword_q;
      pword.eof   <= rec_data.end_valid;
      pword.data  <= rec_data.data;
      pword.bytes <= rec_data.bytes;
      pword.fend  <= rec_data.fend;
    end
    event_end            <= rec_data.fend;
    event_end.gap_errors <= gap_sum[GAP_ERR_W] ? '1 : gap_sum[GAP_ERR_W-1:0];
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  // A port reset withdraws an offered window
  a_win_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      win_valid && !win_ready && !port_reset |=> win_valid && $stable(
      win
  ));

  a_vrd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      vrd_valid && !vrd_ready |=> vrd_valid && $stable(
      vrd
  ));

  a_no_verdict_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) vrd_push |-> !vrd_full);

  // A taken window without a verdict sent is of a frame in the verdict queue
  // or of the frame in progress
  a_ahead_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) ahead_q <= AHEAD_W'(VRD_DEPTH + 1));

  // Windows stay empty from a port reset until its flush token has gone
  a_no_window_in_flush :
  assert property (@(posedge clk) disable iff (!rst_n) flush_pending_q |-> !win_valid);

  a_no_carry_through_reset :
  assert property (@(posedge clk) disable iff (!rst_n) port_reset |=> gap_carry_q == '0);

  a_discard_not_sent :
  assert property (@(posedge clk) disable iff (!rst_n) vrd_discard |-> !vrd_valid);

  a_drop_needs_stall :
  assert property (@(posedge clk) disable iff (!rst_n) do_drop |-> !fill_free && !frame_active_q);

  a_pop_only_valid :
  assert property (@(posedge clk) disable iff (!rst_n) rec_pop |-> rec_valid);

  a_carried_marker_past_window :
  assert property (@(posedge clk) disable iff (!rst_n) do_marker && do_word |-> !word_in_window);

  a_carried_marker_with_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_pop && rec_data.kind inside {FREC_DATA, FREC_END} && rec_data.marker |-> do_marker);
`endif

endmodule
