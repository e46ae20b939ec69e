// ============================================================================
// gsb_port_rx_admit.sv : core-side record admission and RAM FIFO
// ============================================================================

module gsb_port_rx_admit
  import gsb_pkg::*;
#(
    parameter gsb_cfg_t CFG = GSB_CFG_FULL,
    localparam int unsigned LEVEL_W = $clog2(CFG.rec_fifo_depth + 1)
) (
    input logic clk,
    input logic rst_n,

    // Port in reset: empties the FIFO
    input logic clear,

    // Clock-crossing FIFO read side, taken every cycle
    input  logic      cdc_valid,
    input  gsb_frec_t cdc_data,
    output logic      cdc_pop,

    // Toward the frame assembler
    output logic      rec_valid,
    output gsb_frec_t rec_data,
    input  logic      rec_pop,
    input  logic      rec_drop,
    output logic      rec_near_full,
    output logic      rec_keep_start,

    // Counter events
    output logic [      7:0] event_overruns,
    output logic             event_truncated,
    output logic [LEVEL_W:0] level
);

  localparam int unsigned DEPTH = CFG.rec_fifo_depth;
  localparam int unsigned MARKS_W = $clog2(NUM_SLOTS + 1);
  localparam int unsigned PROBE_BIT = 0;
  localparam int unsigned MARK_LSB = 1;
  localparam int unsigned OVR_LSB = 8;
  localparam int unsigned OVR_W = 8;

  // Entries kept back: one for the END of a cut frame and one marker for
  // each settings slot, so a marker or a frame end always finds a place.
  localparam int unsigned RESERVE = 1 + NUM_SLOTS;
  // A frame is admitted only with room for its whole window above RESERVE
  localparam int unsigned START_ROOM = 1 + WIN_WORDS + RESERVE;
  // The assembler drops a frame at its START while both window buffers are
  // taken and this few entries are free. This stays above RESERVE, so a
  // window stall alone never cuts a frame.
  localparam int unsigned NEAR_FULL_FREE = RESERVE + 3;

  // --------------------------------------------------------------------------
  // Narrow RAM entry
  // --------------------------------------------------------------------------
  // START fields and end fields are needed once per frame, so they share the
  // payload of a data word instead of each having columns of their own.
  typedef struct packed {
    logic [TAG_W-1:0]   tag;
    gsb_ts_t            ts;
    logic [GEN_W-1:0]   gen;
    logic               probe;
    logic [MARKS_W-1:0] marks;
  } start_fields_t;

  typedef struct packed {
    logic [63:0]           data;
    logic [BYTE_CNT_W-1:0] bytes;
    logic                  end_valid;
    gsb_frame_end_t        fend;
    logic                  marker;
    logic [GEN_W-1:0]      marker_gen;
  } word_fields_t;

  localparam int unsigned START_W = $bits(start_fields_t);
  localparam int unsigned WORD_W = $bits(word_fields_t);
  localparam int unsigned PAYLOAD_W = (START_W > WORD_W) ? START_W : WORD_W;

  typedef struct packed {
    gsb_frec_kind_e       kind;
    logic [PAYLOAD_W-1:0] payload;
  } entry_t;

  localparam int unsigned RAM_ENTRY_W = $bits(entry_t);

  function automatic entry_t pack_entry(gsb_frec_t frec);
    entry_t        entry;
    start_fields_t start;
    word_fields_t  word;
    start.tag = frec.start.tag;
    start.ts = frec.start.ts;
    start.gen = frec.start.gen;
    start.probe = frec.data[PROBE_BIT];
    start.marks = frec.data[MARK_LSB+:MARKS_W];
    word.data = frec.data;
    word.bytes = frec.bytes;
    word.end_valid = frec.end_valid;
    word.fend = frec.fend;
    word.marker = frec.marker;
    word.marker_gen = frec.start.gen;
    entry.kind = frec.kind;
    entry.payload   = (frec.kind == FREC_START || frec.kind == FREC_MARKER) ?
                      PAYLOAD_W'(start) : PAYLOAD_W'(word);
    return entry;
  endfunction

  function automatic gsb_frec_t unpack_entry(entry_t entry);
    gsb_frec_t     frec;
    start_fields_t start;
    word_fields_t  word;
    start = start_fields_t'(entry.payload[START_W-1:0]);
    word = word_fields_t'(entry.payload[WORD_W-1:0]);
    frec = '0;
    frec.kind = entry.kind;
    if (entry.kind == FREC_START || entry.kind == FREC_MARKER) begin
      frec.start.tag               = start.tag;
      frec.start.ts                = start.ts;
      frec.start.gen               = start.gen;
      frec.data[PROBE_BIT]         = start.probe;
      frec.data[MARK_LSB+:MARKS_W] = start.marks;
    end else begin
      frec.data      = word.data;
      frec.bytes     = word.bytes;
      frec.end_valid = word.end_valid;
      frec.fend      = word.fend;
      frec.marker    = word.marker;
      frec.start.gen = word.marker_gen;
    end
    return frec;
  endfunction

  // --------------------------------------------------------------------------
  // Input register
  // --------------------------------------------------------------------------
  logic      in_valid_q;
  gsb_frec_t in_q;

  assign cdc_pop = cdc_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_q <= 1'b0;
    end else begin
      in_valid_q <= cdc_valid && !clear;
    end
  end

  always_ff @(posedge clk) begin
    in_q <= cdc_data;
  end

  // --------------------------------------------------------------------------
  // Admission
  // --------------------------------------------------------------------------
  typedef enum logic [1:0] {
    ADMIT_IDLE,
    ADMIT_FRAME,
    ADMIT_DISCARD
  } admit_state_e;

  admit_state_e                 state_q;
  logic         [  LEVEL_W-1:0] free;
  logic         [    LEN_W-1:0] length_q;
  logic         [GAP_ERR_W-1:0] gap_carry_q;
  logic         [  GAP_ERR_W:0] gap_sum;
  logic         [GAP_ERR_W-1:0] gap_merged;
  logic                         write;
  gsb_frec_t                    write_frec;
  logic                         admit_start;
  logic                         drop_start;
  logic                         cut;
  logic                         frame_end;
  logic                         discard_end;
  logic                         cut_start_held;

  assign gap_sum    = (GAP_ERR_W + 1)'(gap_carry_q) + (GAP_ERR_W + 1)'(in_q.fend.gap_errors);
  assign gap_merged = gap_sum[GAP_ERR_W] ? '1 : gap_sum[GAP_ERR_W-1:0];

  always_comb begin
    admit_start = 1'b0;
    drop_start  = 1'b0;
    cut         = 1'b0;
    frame_end   = 1'b0;
    discard_end = 1'b0;
    write       = 1'b0;
    write_frec  = in_q;
    if (in_valid_q) begin
      unique case (in_q.kind)
        FREC_MARKER: begin
          write = 1'b1;
        end
        FREC_START: begin
          admit_start = free >= LEVEL_W'(START_ROOM) && !cut_start_held;
          drop_start  = !admit_start;
          write       = admit_start;
          // The markers due ahead of a refused frame still go in, as one
          // MARKER entry that keeps their count
          if (drop_start && in_q.data[MARK_LSB+:MARKS_W] != '0) begin
            write                              = 1'b1;
            write_frec                         = '0;
            write_frec.kind                    = FREC_MARKER;
            write_frec.start.gen               = in_q.start.gen;
            write_frec.data[MARK_LSB+:MARKS_W] = in_q.data[MARK_LSB+:MARKS_W];
          end
        end
        default: begin
          if (state_q == ADMIT_FRAME) begin
            if (in_q.end_valid) begin
              frame_end                  = 1'b1;
              write                      = 1'b1;
              write_frec.fend.gap_errors = gap_merged;
            end else if (free > LEVEL_W'(RESERVE)) begin
              write = 1'b1;
            end else begin
              // Cut the frame: a bad END takes the place of this word
              cut                              = 1'b1;
              write                            = 1'b1;
              write_frec                       = '0;
              write_frec.kind                  = FREC_END;
              write_frec.end_valid             = 1'b1;
              write_frec.fend.length           = length_q;
              write_frec.fend.errors.truncated = 1'b1;
              write_frec.fend.gap_errors       = gap_carry_q;
              write_frec.marker                = in_q.marker;
              write_frec.start.gen             = in_q.start.gen;
            end
          end else begin
            discard_end = in_q.end_valid;
            // The word goes but the marker on it must not
            if (in_q.marker) begin
              write                = 1'b1;
              write_frec           = '0;
              write_frec.kind      = FREC_MARKER;
              write_frec.start.gen = in_q.start.gen;
            end
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q     <= ADMIT_IDLE;
      length_q    <= '0;
      gap_carry_q <= '0;
    end else if (clear) begin
      state_q     <= ADMIT_IDLE;
      length_q    <= '0;
      gap_carry_q <= '0;
    end else begin
      if (admit_start) begin
        state_q  <= ADMIT_FRAME;
        length_q <= '0;
      end else if (drop_start || cut) begin
        state_q <= ADMIT_DISCARD;
      end else if (frame_end || discard_end) begin
        state_q <= ADMIT_IDLE;
      end else if (write && in_q.kind != FREC_MARKER) begin
        length_q <= length_q + LEN_W'(in_q.bytes);
      end

      // Gap errors of a frame that never reaches the assembler move on
      if (discard_end) begin
        gap_carry_q <= gap_merged;
      end else if (frame_end || cut) begin
        gap_carry_q <= '0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Cut frames in the FIFO
  // --------------------------------------------------------------------------
  // A cut frame can still have its START in the FIFO. That START is kept from
  // the assembler's drop, and no START is admitted behind it, because the cut
  // is already counted. A cut of a frame the assembler has dropped is not.
  logic [LEVEL_W-1:0] starts_written_q;
  logic [LEVEL_W-1:0] starts_read_q;
  logic               start_pop;
  logic               last_start_dropped_q;
  logic               cut_q;
  logic               cut_held_q;
  logic               cut_start_in_fifo;
  logic               cut_dropped;

  assign start_pop         = rec_pop && rec_data.kind == FREC_START;
  assign cut_start_in_fifo = starts_written_q != starts_read_q;
  assign cut_start_held    = (cut_held_q || cut_q) && cut_start_in_fifo;
  assign cut_dropped       = cut_q && !cut_start_in_fifo && last_start_dropped_q;
  assign rec_keep_start    = cut_start_held && starts_written_q == starts_read_q + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      starts_written_q     <= '0;
      starts_read_q        <= '0;
      last_start_dropped_q <= 1'b0;
      cut_q                <= 1'b0;
      cut_held_q           <= 1'b0;
    end else if (clear) begin
      starts_written_q     <= '0;
      starts_read_q        <= '0;
      last_start_dropped_q <= 1'b0;
      cut_q                <= cut;
      cut_held_q           <= 1'b0;
    end else begin
      if (admit_start) begin
        starts_written_q <= starts_written_q + 1'b1;
      end
      if (start_pop) begin
        starts_read_q        <= starts_read_q + 1'b1;
        last_start_dropped_q <= rec_drop;
      end
      cut_q      <= cut;
      cut_held_q <= cut_start_held;
    end
  end

  // --------------------------------------------------------------------------
  // RAM FIFO
  // --------------------------------------------------------------------------
  logic [RAM_ENTRY_W-1:0] ram_rdata;
  logic [LEVEL_W:0] ram_level;

  gsb_ram_fifo #(
      .WIDTH(RAM_ENTRY_W),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(clear),
      .push (write),
      .wdata(RAM_ENTRY_W'(pack_entry(write_frec))),
      .free (free),
      .pop  (rec_pop),
      .valid(rec_valid),
      .rdata(ram_rdata),
      .level(ram_level)
  );

  assign rec_data = unpack_entry(entry_t'(ram_rdata));

  // --------------------------------------------------------------------------
  // Status and events
  // --------------------------------------------------------------------------
  logic [OVR_W-1:0] overruns_in;

  assign overruns_in = (in_valid_q && in_q.kind == FREC_START) ? in_q.data[OVR_LSB+:OVR_W] : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_near_full   <= 1'b0;
      event_overruns  <= '0;
      event_truncated <= 1'b0;
      level           <= '0;
    end else begin
      rec_near_full   <= free <= LEVEL_W'(NEAR_FULL_FREE);
      event_overruns  <= (drop_start && overruns_in != '1) ? overruns_in + 1'b1 : overruns_in;
      event_truncated <= cut_q && !cut_dropped;
      level           <= ram_level;
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_write_has_room :
  assert property (@(posedge clk) disable iff (!rst_n || clear) write |-> free != '0);

  a_start_between_frames :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      in_valid_q && in_q.kind == FREC_START |-> state_q != ADMIT_FRAME);

  a_cut_only_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n || clear) cut |-> state_q == ADMIT_FRAME);

  a_start_counted :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      rec_valid && rec_data.kind == FREC_START |-> starts_written_q != starts_read_q);

  a_cut_start_not_dropped :
  assert property (@(posedge clk) disable iff (!rst_n || clear) rec_keep_start |-> !rec_drop);

  a_one_cut_start :
  assert property (@(posedge clk) disable iff (!rst_n || clear) cut_start_held |-> !admit_start);

  a_start_markers_kept :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      in_valid_q && in_q.kind == FREC_START && in_q.data[MARK_LSB+:MARKS_W] != '0 |->
      write && write_frec.data[MARK_LSB+:MARKS_W] == in_q.data[MARK_LSB+:MARKS_W] &&
      write_frec.start.gen == in_q.start.gen);

  a_carried_marker_kept :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      in_valid_q && in_q.kind inside {FREC_DATA, FREC_END} && in_q.marker |->
      write && (write_frec.kind == FREC_MARKER || write_frec.marker) &&
      write_frec.start.gen == in_q.start.gen);
`endif

endmodule
