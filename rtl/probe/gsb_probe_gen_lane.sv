// ============================================================================
// gsb_probe_gen_lane.sv : probe frame writer for one port
// ============================================================================

module gsb_probe_gen_lane
  import gsb_pkg::*;
  import gsb_probe_gen_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input gsb_probe_lane_cfg_t              slot_cfg     [NUM_SLOTS],
    input logic                [SLOT_W-1:0] current_slot,
    input logic                [      15:0] ethertype,
    input logic                             port_in_reset,

    output logic          ptx_valid,
    output gsb_ptx_word_t ptx_word,
    input  logic          ptx_ready,

    output logic [NUM_SLOTS-1:0] busy_slot,
    output logic                 busy,
    output logic                 frame_done,
    output logic                 frame_abandoned,
    output logic [    SEQ_W-1:0] next_sequence
);

  localparam logic [PRBS_STATE_W-1:0] PRBS_SEED = '1;
  localparam logic [LEN_W-1:0] WRITE_TAIL = LEN_W'(FCS_BYTES + 1);

  // --------------------------------------------------------------------------
  // Frame start
  // --------------------------------------------------------------------------
  /* verilator lint_off UNUSEDSIGNAL */  // the addresses come from the frame's slot later
  gsb_probe_lane_cfg_t                    current;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                   in_frame_q;
  logic                                   valid_q;
  gsb_ptx_word_t                          word_q;
  logic                [      SLOT_W-1:0] slot_q;
  gsb_prbs_e                              prbs_q;
  logic                [    STREAM_W-1:0] stream_q;
  logic                [WORD_INDEX_W-1:0] index_q;
  logic                [WORD_INDEX_W-1:0] last_index_q;
  logic                [  BYTE_CNT_W-1:0] last_bytes_q;
  logic                [       SEQ_W-1:0] sequence_q;
  logic                [       SEQ_W-1:0] frame_sequence_q;
  logic                                   fresh_q;
  logic                [GAP_CYCLES_W-1:0] wait_q;
  logic                [PRBS_STATE_W-1:0] prbs_state_q;

  logic                                   due;
  logic                                   start;
  logic                                   restart;
  logic                                   advance;
  logic                                   emit;
  logic                                   last;
  logic                                   payload;
  logic                                   abandon;
  logic                [       LEN_W-1:0] write_span;

  assign current    = slot_cfg[current_slot];
  assign due        = wait_q[GAP_CYCLES_W-1:1] == '0;
  assign start      = !in_frame_q && !valid_q && current.enable && due && !port_in_reset;
  assign restart    = fresh_q || current.stream != stream_q || current.prbs != prbs_q;
  assign advance    = !valid_q || ptx_ready;
  assign emit       = in_frame_q && advance && !port_in_reset;
  assign last       = index_q == last_index_q;
  assign payload    = index_q >= WORD_INDEX_W'(HEADER_WORDS);
  assign abandon    = port_in_reset && (in_frame_q || valid_q);
  assign write_span = current.length - WRITE_TAIL;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_q           <= '0;
      prbs_q           <= PRBS7;
      stream_q         <= '0;
      last_index_q     <= '0;
      last_bytes_q     <= '0;
      sequence_q       <= '0;
      frame_sequence_q <= '0;
    end else if (start) begin
      slot_q           <= current_slot;
      prbs_q           <= current.prbs;
      stream_q         <= current.stream;
      last_index_q     <= write_span[LEN_W-1:3];
      last_bytes_q     <= BYTE_CNT_W'(write_span[2:0]) + 1'b1;
      frame_sequence_q <= restart ? '0 : sequence_q;
      sequence_q       <= restart ? SEQ_W'(1) : sequence_q + 1'b1;
    end
  end

  // A generation with the lane disabled restarts the stream and forgets the
  // interval, so the first frame after enabling starts at once.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_q <= 1'b1;
      wait_q  <= '0;
    end else if (start) begin
      fresh_q <= 1'b0;
      wait_q  <= current.interval;
    end else if (!current.enable) begin
      fresh_q <= 1'b1;
      wait_q  <= '0;
    end else if (wait_q != '0) begin
      wait_q <= wait_q - 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Payload sequence
  // --------------------------------------------------------------------------
  logic [            63:0] prbs_word;
  logic [PRBS_STATE_W-1:0] prbs_next;
  /* verilator lint_off UNUSEDSIGNAL */  // the checker half of the step is not used here
  logic [            63:0] prbs_rx_error;
  logic [PRBS_STATE_W-1:0] prbs_rx_state;
  /* verilator lint_on UNUSEDSIGNAL */

  gsb_prbs u_prbs (
      .mode     (prbs_q),
      .state    (prbs_state_q),
      .rx_data  ('0),
      .gen_data (prbs_word),
      .gen_state(prbs_next),
      .rx_error (prbs_rx_error),
      .rx_state (prbs_rx_state)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prbs_state_q <= PRBS_SEED;
    end else if (start && restart) begin
      prbs_state_q <= PRBS_SEED;
    end else if (emit && payload) begin
      prbs_state_q <= prbs_next;
    end
  end

  // --------------------------------------------------------------------------
  // Word assembly
  // --------------------------------------------------------------------------
  // Header fields are big-endian, and byte 0 of the frame sits in bits 7:0
  function automatic logic [63:0] wire_order(logic [63:0] big_endian);
    logic [63:0] word;
    for (int k = 0; k < WORD_BYTES; k++) begin
      word[8*k+:8] = big_endian[8*(WORD_BYTES-1-k)+:8];
    end
    return word;
  endfunction

  // The addresses are read from the frame's own slot, which stays busy, so
  // unchanged, until the last word is out.
  logic [MAC_W-1:0] dst_mac;
  logic [MAC_W-1:0] src_mac;
  logic [     63:0] word_data;
  logic [     63:0] byte_mask;

  assign dst_mac = slot_cfg[slot_q].dst_mac;
  assign src_mac = slot_cfg[slot_q].src_mac;

  always_comb begin
    unique case (index_q)
      WORD_INDEX_W'(0): word_data = wire_order({dst_mac, src_mac[47:32]});
      WORD_INDEX_W'(1): word_data = wire_order({src_mac[31:0], ethertype, 5'b0, stream_q, 8'h00});
      WORD_INDEX_W'(2): word_data = wire_order({frame_sequence_q, 32'h0});
      WORD_INDEX_W'(3): word_data = '0;
      default: word_data = prbs_word;
    endcase
  end

  always_comb begin
    for (int k = 0; k < WORD_BYTES; k++) begin
      byte_mask[8*k+:8] = (!last || BYTE_CNT_W'(k) < last_bytes_q) ? 8'hFF : 8'h00;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_frame_q <= 1'b0;
      index_q    <= '0;
      valid_q    <= 1'b0;
      word_q     <= '0;
    end else if (port_in_reset) begin
      in_frame_q <= 1'b0;
      index_q    <= '0;
      valid_q    <= 1'b0;
    end else begin
      if (start) begin
        in_frame_q <= 1'b1;
        index_q    <= '0;
      end else if (emit) begin
        in_frame_q <= !last;
        index_q    <= index_q + 1'b1;
      end
      if (advance) begin
        valid_q <= emit;
      end
      if (emit) begin
        word_q.sof   <= index_q == '0;
        word_q.eof   <= last;
        word_q.data  <= word_data & byte_mask;
        word_q.bytes <= last ? last_bytes_q : BYTE_CNT_W'(WORD_BYTES);
      end
    end
  end

  assign ptx_valid       = valid_q && !port_in_reset;
  assign ptx_word        = word_q;

  // --------------------------------------------------------------------------
  // Status
  // --------------------------------------------------------------------------
  assign busy            = in_frame_q || valid_q;
  assign busy_slot       = busy ? NUM_SLOTS'(1) << slot_q : '0;
  assign frame_done      = ptx_valid && ptx_ready && word_q.eof;
  assign frame_abandoned = abandon;
  assign next_sequence   = sequence_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_offer_held :
  assert property (@(posedge clk) disable iff (!rst_n || port_in_reset)
      ptx_valid && !ptx_ready |=> ptx_valid && $stable(
      ptx_word
  ));

  a_no_offer_in_reset :
  assert property (@(posedge clk) disable iff (!rst_n) port_in_reset |-> !ptx_valid);

  a_length_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      start |-> current.length >= LEN_W'(MIN_FRAME) && current.length <= LEN_W'(MAX_FRAME));

  a_start_only_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !busy);

  // Once the first word is out, the offer register stays full to the last
  a_no_bubble_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n || port_in_reset)
      in_frame_q && index_q != '0 |-> valid_q);

  a_index_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n) in_frame_q |-> index_q <= last_index_q);

  a_bytes_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_q |-> word_q.bytes >= 1 && word_q.bytes <= BYTE_CNT_W'(WORD_BYTES));
`endif

endmodule
