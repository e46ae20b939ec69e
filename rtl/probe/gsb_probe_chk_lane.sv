// ============================================================================
// gsb_probe_chk_lane.sv : PRBS checker lane of one receive port
// ============================================================================

module gsb_probe_chk_lane
  import gsb_pkg::*;
  import gsb_probe_chk_pkg::*;
#(
    parameter  gsb_cfg_t    CFG        = GSB_CFG_FULL,
    parameter  int unsigned PORT_INDEX = 0,
    localparam int unsigned NS         = CFG.probe_streams
) (
    input logic clk,
    input logic rst_n,
    input logic port_in_reset,

    input logic            word_valid,
    input gsb_probe_word_t word,

    input gsb_pchk_stream_cfg_t                     stream_cfg    [NUM_SLOTS][NS],
    input logic                 [        RUN_W-1:0] lock_run,
    input logic                 [LOCK_WINDOW_W-1:0] lock_window,
    input logic                 [  THRESHOLD_W-1:0] lock_threshold,

    output gsb_pchk_lane_event_t                 lane_event,
    output logic                                 locked,
    output logic                 [NUM_SLOTS-1:0] busy_slot
);

  localparam logic [PORT_W-1:0] PORT = PORT_W'(PORT_INDEX);
  localparam int unsigned INDEX_W = 3;
  localparam logic [INDEX_W-1:0] STREAM_WORD = 3'd1;  // byte 14
  localparam logic [INDEX_W-1:0] SEQ_WORD = 3'd2;  // bytes 16 to 19
  localparam logic [INDEX_W-1:0] PAYLOAD_WORD = 3'd4;  // byte 32
  localparam int unsigned STREAM_LSB = 48;
  localparam int unsigned FCS_BYTES = 4;
  localparam int unsigned PART_SUMS = WORD_BYTES;
  localparam int unsigned PART_W = BYTE_CNT_W;
  localparam int unsigned STREAM_SEL_W = $clog2(NS);

  typedef logic [PRBS_STATE_W-1:0] prbs_state_t;

  function automatic logic [63:0] byte_mask(logic [BYTE_CNT_W-1:0] bytes);
    logic [63:0] mask;
    for (int b = 0; b < WORD_BYTES; b++) begin
      mask[8*b+:8] = (BYTE_CNT_W'(b) < bytes) ? 8'hFF : 8'h00;
    end
    return mask;
  endfunction

  function automatic logic [PART_W-1:0] byte_popcount(logic [7:0] value);
    logic [PART_W-1:0] count;
    count = '0;
    for (int i = 0; i < 8; i++) begin
      count = count + PART_W'(value[i]);
    end
    return count;
  endfunction

  // --------------------------------------------------------------------------
  // Input register
  // --------------------------------------------------------------------------
  logic            in_valid_q;
  /* verilator lint_off UNUSEDSIGNAL */  // port, tag and time of a word are not needed
  gsb_probe_word_t in_q;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_q <= 1'b0;
    end else begin
      in_valid_q <= word_valid && !port_in_reset;
    end
  end

  always_ff @(posedge clk) begin
    if (word_valid) begin
      in_q <= word;
    end
  end

  // --------------------------------------------------------------------------
  // Header parse and frame decision
  // --------------------------------------------------------------------------
  gsb_pchk_stream_cfg_t                frame_cfg_q     [NS];
  logic                                in_frame_q;
  logic                 [ INDEX_W-1:0] index_q;
  logic                 [STREAM_W-1:0] stream_q;
  logic                                checked_q;

  logic                                ctx_valid_q;
  logic                 [STREAM_W-1:0] ctx_stream_q;
  gsb_prbs_e                           ctx_order_q;
  logic                 [   SEQ_W-1:0] ctx_next_seq_q;
  logic                                break_pending_q;

  logic                 [ INDEX_W-1:0] word_index;
  logic                                frame_word;
  logic                                truncated_word;
  logic                                broken_word;
  logic                                decide;
  logic                 [   SEQ_W-1:0] seq;
  gsb_pchk_stream_cfg_t                cfg;
  logic                                bound;
  logic                                new_chain;

  assign word_index = in_q.sof ? '0 : index_q;
  assign frame_word = in_valid_q && (in_q.sof || in_frame_q);
  assign truncated_word = frame_word && in_q.eof && in_q.fend.errors.truncated;

  // A frame that ended with an error other than its FCS may have lost or
  // gained payload words, so the next frame cannot continue its chain. A
  // frame that is not checked leaves the chain alone, even when it was cut.
  assign broken_word = frame_word && in_q.eof && (in_q.fend.errors.code_error ||
      in_q.fend.errors.runt || in_q.fend.errors.oversize || in_q.fend.errors.start_in_frame ||
      in_q.fend.errors.bad_preamble || in_q.fend.errors.truncated);
  assign seq = {in_q.data[7:0], in_q.data[15:8], in_q.data[23:16], in_q.data[31:24]};
  assign cfg = frame_cfg_q[stream_q[STREAM_SEL_W-1:0]];
  assign bound = int'(stream_q) < NS && cfg.enable && cfg.port == PORT;

  // A frame that ends before its sequence number is complete is ignored
  assign decide = frame_word && (word_index == SEQ_WORD) && !truncated_word &&
      (!in_q.eof || in_q.bytes >= BYTE_CNT_W'(FCS_BYTES));
  assign new_chain = !ctx_valid_q || (ctx_stream_q != stream_q) || (ctx_order_q != cfg.order) ||
      (seq != ctx_next_seq_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_frame_q <= 1'b0;
      index_q    <= '0;
      stream_q   <= '0;
      checked_q  <= 1'b0;
      for (int s = 0; s < NS; s++) begin
        frame_cfg_q[s] <= '0;
      end
    end else if (port_in_reset) begin
      in_frame_q <= 1'b0;
      checked_q  <= 1'b0;
    end else if (frame_word) begin
      in_frame_q <= !in_q.eof;
      index_q    <= (word_index == PAYLOAD_WORD) ? word_index : word_index + 1'b1;
      if (in_q.sof) begin
        frame_cfg_q <= stream_cfg[gen_slot(in_q.gen)];
        checked_q   <= 1'b0;
      end
      if (word_index == STREAM_WORD) begin
        stream_q <= in_q.data[STREAM_LSB+:STREAM_W];
      end
      if (decide) begin
        checked_q <= bound;
      end
    end
  end

  // Chain context of the stream this lane follows
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_valid_q    <= 1'b0;
      ctx_stream_q   <= '0;
      ctx_order_q    <= PRBS7;
      ctx_next_seq_q <= '0;
    end else if (port_in_reset || (broken_word && (checked_q || (decide && bound)))) begin
      ctx_valid_q <= 1'b0;
    end else if (decide && bound) begin
      ctx_valid_q    <= 1'b1;
      ctx_stream_q   <= stream_q;
      ctx_order_q    <= cfg.order;
      ctx_next_seq_q <= seq + 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // One-word lookahead
  // --------------------------------------------------------------------------
  // A payload word is held until the next word shows where the FCS starts.
  // An end word is released in the cycle after it arrives, when the next
  // arrival can only be a header word.
  logic                  held_valid_q;
  logic [          63:0] held_data_q;
  logic                  held_eof_q;
  logic [BYTE_CNT_W-1:0] held_bytes_q;

  logic                  payload_word;
  logic                  release_word;
  logic [BYTE_CNT_W-1:0] release_bytes;

  assign payload_word = frame_word && !in_q.sof && (word_index == PAYLOAD_WORD) && checked_q &&
      !truncated_word;

  always_comb begin
    release_word  = 1'b0;
    release_bytes = BYTE_CNT_W'(WORD_BYTES);
    if (held_valid_q && held_eof_q) begin
      release_word  = held_bytes_q > BYTE_CNT_W'(FCS_BYTES);
      release_bytes = held_bytes_q - BYTE_CNT_W'(FCS_BYTES);
    end else if (held_valid_q && frame_word && !in_q.sof && !truncated_word) begin
      release_word = 1'b1;
      if (in_q.eof && in_q.bytes < BYTE_CNT_W'(FCS_BYTES)) begin
        release_bytes = in_q.bytes + BYTE_CNT_W'(WORD_BYTES - FCS_BYTES);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_valid_q <= 1'b0;
      held_eof_q   <= 1'b0;
      held_bytes_q <= '0;
    end else if (port_in_reset) begin
      held_valid_q <= 1'b0;
    end else if (payload_word) begin
      held_valid_q <= 1'b1;
      held_eof_q   <= in_q.eof;
      held_bytes_q <= in_q.bytes;
    end else if (held_eof_q || frame_word) begin
      held_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (payload_word) begin
      held_data_q <= in_q.data;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      break_pending_q <= 1'b0;
    end else if (port_in_reset || (decide && bound && new_chain)) begin
      break_pending_q <= 1'b1;
    end else if (release_word) begin
      break_pending_q <= 1'b0;
    end
  end

  // --------------------------------------------------------------------------
  // Stage 1: chain continuation from received words
  // --------------------------------------------------------------------------
  logic                       s1_valid_q;
  logic      [          63:0] s1_data_q;
  logic      [BYTE_CNT_W-1:0] s1_bytes_q;
  logic                       s1_break_q;
  gsb_prbs_e                  s1_order_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= release_word;
    end
  end

  always_ff @(posedge clk) begin
    if (release_word) begin
      s1_data_q  <= held_data_q;
      s1_bytes_q <= release_bytes;
      s1_break_q <= break_pending_q;
      s1_order_q <= ctx_order_q;
    end
  end

  prbs_state_t        chain_q;
  logic               chain_valid_q;
  logic        [63:0] chain_bits;
  prbs_state_t        chain_advanced;
  prbs_state_t        chain_seed;
  prbs_state_t        chain_next;
  logic               chain_next_valid;
  logic        [63:0] s1_mask;
  logic               s1_full;

  /* verilator lint_off PINCONNECTEMPTY */
  gsb_prbs u_chain_prbs (
      .mode     (s1_order_q),
      .state    (chain_q),
      .rx_data  (s1_data_q),
      .gen_data (chain_bits),
      .gen_state(chain_advanced),
      .rx_error (),
      .rx_state (chain_seed)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign s1_mask = byte_mask(s1_bytes_q);
  assign s1_full = (s1_bytes_q == BYTE_CNT_W'(WORD_BYTES));

  // A full word seeds the chain. A partial word cannot, so the chain steps
  // over it by a whole word, as the generator does.
  always_comb begin
    if (s1_full) begin
      chain_next       = chain_seed;
      chain_next_valid = 1'b1;
    end else begin
      chain_next       = chain_advanced;
      chain_next_valid = chain_valid_q && !s1_break_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chain_q       <= '0;
      chain_valid_q <= 1'b0;
    end else if (s1_valid_q) begin
      chain_q       <= chain_next;
      chain_valid_q <= chain_next_valid;
    end
  end

  // --------------------------------------------------------------------------
  // Stage 2: match, match run and lock reference
  // --------------------------------------------------------------------------
  logic                         s2_valid_q;
  logic        [          63:0] s2_data_q;
  logic        [          63:0] s2_mask_q;
  logic        [          63:0] s2_mismatch_q;
  logic                         s2_chain_ok_q;
  prbs_state_t                  s2_chain_q;
  logic        [BYTE_CNT_W-1:0] s2_bytes_q;
  logic                         s2_full_q;
  logic                         s2_break_q;
  gsb_prbs_e                    s2_order_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid_q) begin
      s2_data_q     <= s1_data_q;
      s2_mask_q     <= s1_mask;
      s2_mismatch_q <= (s1_data_q ^ chain_bits) & s1_mask;
      s2_chain_ok_q <= chain_valid_q && !s1_break_q;
      s2_chain_q    <= chain_next;
      s2_bytes_q    <= s1_bytes_q;
      s2_full_q     <= s1_full;
      s2_break_q    <= s1_break_q;
      s2_order_q    <= s1_order_q;
    end
  end

  logic        [RUN_W-1:0] run_target;
  logic        [RUN_W-1:0] match_run_q;
  logic        [RUN_W-1:0] match_run_next;
  logic                    last_match_q;
  logic                    s2_match;
  logic                    s2_reload;
  prbs_state_t             reference_q;
  logic        [     63:0] reference_bits;
  prbs_state_t             reference_advanced;

  assign run_target     = (lock_run == '0) ? RUN_W'(1) : lock_run;
  // The few valid bits of a partial word can agree with a continuation built
  // on an errored word, so a partial word matches only when the word before
  // it matched. Otherwise it could reload the reference from that word.
  assign s2_match       = s2_chain_ok_q && (s2_mismatch_q == '0) && (s2_full_q || last_match_q);
  assign match_run_next = !s2_match ? '0 : (match_run_q == '1) ? match_run_q : match_run_q + 1'b1;

  /* verilator lint_off PINCONNECTEMPTY */
  gsb_prbs u_reference_prbs (
      .mode     (s2_order_q),
      .state    (reference_q),
      .rx_data  (s2_data_q),
      .gen_data (reference_bits),
      .gen_state(reference_advanced),
      .rx_error (),
      .rx_state ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // The reference is reloaded after every word that completes a match run,
  // whether or not the lane is locked. This keeps the lock decision out of
  // the reference loop. The run target taken here travels with the word, so
  // a LOCK_RUN write between this stage and the lock stage cannot lock the
  // lane at a word that did not reload the reference.
  assign s2_reload = s2_match && match_run_next >= run_target;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      match_run_q  <= '0;
      last_match_q <= 1'b0;
      reference_q  <= '0;
    end else if (s2_valid_q) begin
      match_run_q  <= match_run_next;
      last_match_q <= s2_match;
      reference_q  <= s2_reload ? s2_chain_q : reference_advanced;
    end
  end

  // --------------------------------------------------------------------------
  // Stages 3 and 4: error popcount
  // --------------------------------------------------------------------------
  logic                              s3_valid_q;
  logic [          63:0]             s3_errors_q;
  logic                              s3_match_q;
  logic                              s3_break_q;
  logic [BYTE_CNT_W-1:0]             s3_bytes_q;
  logic [     RUN_W-1:0]             s3_target_q;
  logic                              s3_reload_q;

  logic                              s4_valid_q;
  logic [ PART_SUMS-1:0][PART_W-1:0] s4_part_q;
  logic                              s4_match_q;
  logic                              s4_break_q;
  logic [BYTE_CNT_W-1:0]             s4_bytes_q;
  logic [     RUN_W-1:0]             s4_target_q;
  logic                              s4_reload_q;

  logic                              s5_valid_q;
  logic [ BIT_CNT_W-1:0]             s5_errors_q;
  logic                              s5_match_q;
  logic                              s5_break_q;
  logic [BYTE_CNT_W-1:0]             s5_bytes_q;
  logic [     RUN_W-1:0]             s5_target_q;
  logic                              s5_reload_q;
  logic [ BIT_CNT_W-1:0]             part_total;

  always_comb begin
    part_total = '0;
    for (int b = 0; b < PART_SUMS; b++) begin
      part_total = part_total + BIT_CNT_W'(s4_part_q[b]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_valid_q <= 1'b0;
      s4_valid_q <= 1'b0;
      s5_valid_q <= 1'b0;
    end else begin
      s3_valid_q <= s2_valid_q;
      s4_valid_q <= s3_valid_q;
      s5_valid_q <= s4_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (s2_valid_q) begin
      s3_errors_q <= (s2_data_q ^ reference_bits) & s2_mask_q;
      s3_match_q  <= s2_match;
      s3_break_q  <= s2_break_q;
      s3_bytes_q  <= s2_bytes_q;
      s3_target_q <= run_target;
      s3_reload_q <= s2_reload;
    end
    if (s3_valid_q) begin
      for (int b = 0; b < PART_SUMS; b++) begin
        s4_part_q[b] <= byte_popcount(s3_errors_q[8*b+:8]);
      end
      s4_match_q  <= s3_match_q;
      s4_break_q  <= s3_break_q;
      s4_bytes_q  <= s3_bytes_q;
      s4_target_q <= s3_target_q;
      s4_reload_q <= s3_reload_q;
    end
    if (s4_valid_q) begin
      s5_errors_q <= part_total;
      s5_match_q  <= s4_match_q;
      s5_break_q  <= s4_break_q;
      s5_bytes_q  <= s4_bytes_q;
      s5_target_q <= s4_target_q;
      s5_reload_q <= s4_reload_q;
    end
  end

  // --------------------------------------------------------------------------
  // Stage 5: lock state
  // --------------------------------------------------------------------------
  logic                     locked_q;
  logic [        RUN_W-1:0] lock_run_q;
  logic [LOCK_WINDOW_W-1:0] window_count_q;
  logic [ WINDOW_ERR_W-1:0] window_errors_q;

  logic                     locked_next;
  logic [        RUN_W-1:0] lock_run_next;
  logic [LOCK_WINDOW_W-1:0] window_count_next;
  logic [ WINDOW_ERR_W-1:0] window_errors_next;
  logic [LOCK_WINDOW_W-1:0] window_target;
  logic [ WINDOW_ERR_W-1:0] window_sum;
  logic [    BIT_CNT_W-1:0] word_bits;
  logic [    BIT_CNT_W-1:0] checked_bits;
  logic [    BIT_CNT_W-1:0] error_bits;
  logic [    BIT_CNT_W-1:0] unlocked_bits;
  logic                     gain;
  logic                     loss;

  assign window_target = (lock_window == '0) ? LOCK_WINDOW_W'(1) : lock_window;
  assign window_sum    = window_errors_q + WINDOW_ERR_W'(s5_errors_q);
  assign word_bits     = BIT_CNT_W'({s5_bytes_q, 3'b000});

  always_comb begin
    locked_next        = locked_q;
    lock_run_next      = lock_run_q;
    window_count_next  = window_count_q;
    window_errors_next = window_errors_q;
    checked_bits       = '0;
    error_bits         = '0;
    unlocked_bits      = '0;
    gain               = 1'b0;
    loss               = 1'b0;
    if (s5_valid_q) begin
      if (s5_break_q) begin
        locked_next   = 1'b0;
        lock_run_next = '0;
        loss          = locked_q;
        unlocked_bits = word_bits;
      end else if (locked_q) begin
        checked_bits = word_bits;
        error_bits   = s5_errors_q;
        if (window_sum > WINDOW_ERR_W'(lock_threshold)) begin
          locked_next   = 1'b0;
          lock_run_next = '0;
          loss          = 1'b1;
        end else if (window_count_q + 1'b1 >= window_target) begin
          window_count_next  = '0;
          window_errors_next = '0;
        end else begin
          window_count_next  = window_count_q + 1'b1;
          window_errors_next = window_sum;
        end
      end else begin
        unlocked_bits = word_bits;
        lock_run_next = !s5_match_q ? '0 : (lock_run_q == '1) ? lock_run_q : lock_run_q + 1'b1;
        if (lock_run_next >= s5_target_q) begin
          locked_next        = 1'b1;
          gain               = 1'b1;
          window_count_next  = '0;
          window_errors_next = '0;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      locked_q        <= 1'b0;
      lock_run_q      <= '0;
      window_count_q  <= '0;
      window_errors_q <= '0;
    end else begin
      locked_q        <= locked_next;
      lock_run_q      <= lock_run_next;
      window_count_q  <= window_count_next;
      window_errors_q <= window_errors_next;
    end
  end

  assign locked = locked_q;

  // --------------------------------------------------------------------------
  // Events
  // --------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_event <= '0;
    end else begin
      lane_event.checked_bits  <= checked_bits;
      lane_event.error_bits    <= error_bits;
      lane_event.unlocked_bits <= unlocked_bits;
      lane_event.lock_gain     <= gain;
      lane_event.lock_loss     <= loss;
      lane_event.frame         <= decide && bound;
      lane_event.misrouted     <= decide && !bound;
      lane_event.reseed        <= decide && bound && new_chain;
    end
  end

  // --------------------------------------------------------------------------
  // Settings slots in use
  // --------------------------------------------------------------------------
  // The frame's settings are copied at its first word, so only that word
  // holds a slot.
  always_comb begin
    busy_slot = '0;
    if (word_valid && word.sof) begin
      busy_slot[gen_slot(word.gen)] = 1'b1;
    end
    if (in_valid_q && in_q.sof) begin
      busy_slot[gen_slot(in_q.gen)] = 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_word_port :
  assert property (@(posedge clk) disable iff (!rst_n) word_valid |-> word.port == PORT);

  a_release_bytes :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_word |-> release_bytes != '0 && release_bytes <= BYTE_CNT_W'(WORD_BYTES));

  a_no_held_across_start :
  assert property (@(posedge clk) disable iff (!rst_n || port_in_reset)
      in_valid_q && in_q.sof |-> !held_valid_q || held_eof_q);

  a_partial_after_match :
  assert property (@(posedge clk) disable iff (!rst_n)
      s2_valid_q && s2_match && !s2_full_q |-> match_run_q != '0);

  a_gain_unlocked :
  assert property (@(posedge clk) disable iff (!rst_n) gain |-> !locked_q);

  a_gain_at_reload :
  assert property (@(posedge clk) disable iff (!rst_n) gain |-> s5_reload_q);

  a_errors_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) s5_valid_q |-> s5_errors_q <= word_bits);

`endif

endmodule
