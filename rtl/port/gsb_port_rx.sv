// ============================================================================
// gsb_port_rx.sv : XGMII receive, timestamp and frame records
// ============================================================================

module gsb_port_rx
  import gsb_pkg::*;
#(
    parameter gsb_cfg_t    CFG    = GSB_CFG_FULL,
    parameter int unsigned REC_CW = $clog2(CFG.rec_cdc_depth + 1)
) (
    input logic clk,
    input logic rst_n,

    // XGMII receive
    input logic [XGMII_DATA_W-1:0] xgmii_rxd,
    input logic [XGMII_CTRL_W-1:0] xgmii_rxc,

    // Replica time of this cycle, valid once set from the core
    input gsb_ts_t now,
    input logic    now_valid,

    // Static settings
    input logic             rx_enable,
    input logic [LEN_W-1:0] max_length,
    input logic [     15:0] probe_type,

    // Time/control messages
    input  logic                  commit_valid,
    input  logic      [GEN_W-1:0] commit_gen,
    input  gsb_time_t             commit_time,
    output logic                  commit_ready,
    input  logic                  sync_valid,
    input  logic      [GEN_W-1:0] sync_gen,
    output logic                  synced,

    // Frame-record FIFO write side
    output logic                   rec_push,
    output gsb_frec_t              rec_data,
    input  logic                   rec_full,
    input  logic      [REC_CW-1:0] rec_free
);

  localparam int unsigned INDEX_W = $clog2(WIN_WORDS) + 1;
  localparam int unsigned J_W = LANE_W + 1;
  localparam int unsigned LOW_W = 32;
  localparam int unsigned MARKS_W = $clog2(NUM_SLOTS + 1);
  // A start entry has no data of its own. Its data word carries the probe
  // flag, the number of generation markers due ahead of the frame, and the
  // frames dropped by ingress overrun since the previous start entry.
  localparam int unsigned PROBE_BIT = 0;
  localparam int unsigned MARK_LSB = 1;
  localparam int unsigned OVR_LSB = 8;
  localparam int unsigned OVR_W = 8;
  // The core side takes an entry from the clock-crossing FIFO in every core
  // cycle whatever its own state, so the port sees at most about eight
  // entries queued. A start that finds fewer than ROOM free is a fault and is
  // dropped whole as an ingress overrun.
  localparam int unsigned ROOM = 4;

  typedef enum logic [1:0] {
    ITEM_NONE,
    ITEM_START,
    ITEM_DATA,
    ITEM_END
  } item_kind_e;

  typedef enum logic [1:0] {
    RX_IDLE,
    RX_FRAME,
    RX_DISCARD,
    RX_END_EMPTY
  } rx_state_e;

  typedef struct packed {
    item_kind_e            kind;
    logic [63:0]           data;
    logic [BYTE_CNT_W-1:0] bytes;
    logic [INDEX_W-1:0]    index;
    logic                  last;
    logic                  terminated;
    logic [LEN_W-1:0]      length;
    gsb_frame_err_t        errors;
    logic                  gap;
  } item_t;

  // --------------------------------------------------------------------------
  // Lane walk and realignment
  // --------------------------------------------------------------------------
  gsb_time_t                    now_time_b;
  logic                         start_b;
  logic                         pre_c;
  logic      [XGMII_DATA_W-1:0] data_r;
  logic      [         J_W-1:0] first_r;
  logic                         first_term_r;
  logic                         first_start_r;
  logic                         term_r;
  logic                         pre_ok_r;
  logic                         pre_term_r;
  logic                         pre_r;
  logic                         gap_r;
  logic                         now_valid_r;
  gsb_ts_t                      now_r;
  logic      [      LANE_W-1:0] lane_r;

  gsb_port_rx_align u_align (
      .clk          (clk),
      .rst_n        (rst_n),
      .xgmii_rxd    (xgmii_rxd),
      .xgmii_rxc    (xgmii_rxc),
      .now          (now),
      .now_valid    (now_valid),
      .now_time_b   (now_time_b),
      .start_b      (start_b),
      .pre_c        (pre_c),
      .data_r       (data_r),
      .first_r      (first_r),
      .first_term_r (first_term_r),
      .first_start_r(first_start_r),
      .term_r       (term_r),
      .pre_ok_r     (pre_ok_r),
      .pre_term_r   (pre_term_r),
      .pre_r        (pre_r),
      .gap_r        (gap_r),
      .now_valid_r  (now_valid_r),
      .now_r        (now_r),
      .lane_r       (lane_r)
  );


  // --------------------------------------------------------------------------
  // Frame state machine
  // --------------------------------------------------------------------------
  logic      [  LEN_W-1:0] frame_max_length_q;
  logic      [       15:0] frame_probe_type_q;
  rx_state_e               state_q;
  rx_state_e               state_next;
  logic      [INDEX_W-1:0] index_q;
  logic      [INDEX_W-1:0] index_next;
  logic      [  LEN_W-1:0] length_q;
  logic      [  LEN_W-1:0] length_next;
  logic                    pre_error_q;
  logic                    pre_error_next;
  item_t                   item_next;
  logic                    mark_previous;
  item_t                   end_fields;

  always_comb begin
    logic [     LEN_W-1:0] sum;
    logic                  oversize;
    logic                  end_here;
    logic [BYTE_CNT_W-1:0] count;

    state_next                       = state_q;
    index_next                       = index_q;
    length_next                      = length_q;
    pre_error_next                   = pre_error_q;
    item_next                        = '0;
    item_next.gap                    = gap_r;
    mark_previous                    = 1'b0;
    end_fields                       = '0;

    count                            = BYTE_CNT_W'(first_r);
    sum                              = length_q + LEN_W'(count);
    oversize                         = sum > frame_max_length_q;
    end_here                         = (first_r != J_W'(LANES)) || oversize;

    end_fields.last                  = end_here;
    end_fields.terminated            = (first_r != J_W'(LANES)) && first_term_r;
    end_fields.length                = sum;
    end_fields.errors.runt           = end_fields.terminated && sum < LEN_W'(MIN_FRAME);
    end_fields.errors.oversize       = oversize;
    end_fields.errors.code_error     = (first_r != J_W'(LANES)) && !first_term_r && !first_start_r;
    end_fields.errors.start_in_frame = (first_r != J_W'(LANES)) && first_start_r;
    end_fields.errors.bad_preamble   = pre_error_q;

    if (state_q == RX_END_EMPTY) begin
      // Preamble cut by a terminate in the next word. The next start comes
      // two words later at the earliest, so this slot is free.
      item_next.kind                = ITEM_END;
      item_next.last                = 1'b1;
      item_next.terminated          = 1'b1;
      item_next.errors.runt         = 1'b1;
      item_next.errors.bad_preamble = 1'b1;
      state_next                    = RX_IDLE;
    end else if (pre_r) begin
      if (rx_enable && synced && now_valid_r) begin
        item_next.kind = ITEM_START;
        index_next     = '0;
        length_next    = '0;
        pre_error_next = !pre_ok_r;
        state_next     = pre_term_r ? RX_END_EMPTY : RX_FRAME;
      end else begin
        state_next = pre_term_r ? RX_IDLE : RX_DISCARD;
      end
    end else begin
      unique case (state_q)
        RX_FRAME: begin
          if (count != '0) begin
            item_next       = end_fields;
            item_next.kind  = ITEM_DATA;
            item_next.data  = data_r;
            item_next.bytes = count;
            item_next.index = index_q;
            item_next.gap   = gap_r;
            index_next      = (index_q == INDEX_W'(WIN_WORDS)) ? index_q : index_q + 1'b1;
            length_next     = sum;
          end else if (index_q == '0) begin
            item_next      = end_fields;
            item_next.kind = ITEM_END;
            item_next.gap  = gap_r;
          end else begin
            mark_previous = 1'b1;
          end
          if (end_here) begin
            state_next = term_r ? RX_IDLE : RX_DISCARD;
          end
        end
        RX_DISCARD: begin
          if (term_r) begin
            state_next = RX_IDLE;
          end
        end
        default: begin
        end
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q     <= RX_IDLE;
      index_q     <= '0;
      length_q    <= '0;
      pre_error_q <= 1'b0;
    end else begin
      state_q     <= state_next;
      index_q     <= index_next;
      length_q    <= length_next;
      pre_error_q <= pre_error_next;
    end
  end

  // Settings of the frame, taken at its accepted start. The host may change
  // them once RX_ENABLE is clear, while this frame is still arriving.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_max_length_q <= '0;
      frame_probe_type_q <= '0;
    end else if (item_next.kind == ITEM_START) begin
      frame_max_length_q <= max_length;
      frame_probe_type_q <= probe_type;
    end
  end

  // --------------------------------------------------------------------------
  // Item pipeline: end resolution, CRC and timestamp
  // --------------------------------------------------------------------------
  item_t                      item_d;
  item_t                      item_e;
  item_t                      item_f;
  item_t                      item_g;
  item_t                      item_d_resolved;
  logic    [         LOW_W:0] ts_low_d;
  logic    [TIME_W-LOW_W-1:0] ts_high_d;
  logic    [     EPOCH_W-1:0] ts_epoch_d;
  logic                       ts_locked_d;
  gsb_ts_t                    ts_e;
  gsb_ts_t                    ts_f;
  gsb_ts_t                    ts_g;
  logic                       crc_valid;
  /* verilator lint_off UNUSEDSIGNAL */  // only the residue check is needed on receive
  logic    [            31:0] crc_value;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                       crc_residue_ok;
  logic                       residue_ok_g;
  logic                       bad_fcs_g;
  logic                       probe_match_e;

  always_comb begin
    item_d_resolved = item_d;
    if (mark_previous) begin
      item_d_resolved.last       = 1'b1;
      item_d_resolved.terminated = end_fields.terminated;
      item_d_resolved.length     = end_fields.length;
      item_d_resolved.errors     = end_fields.errors;
    end
  end

  // The probe EtherType is compared at stage d, one stage ahead of its use. A
  // start just after a short frame takes its own settings before the second
  // word of that frame reaches stage e.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      item_d        <= '0;
      item_e        <= '0;
      item_f        <= '0;
      item_g        <= '0;
      probe_match_e <= 1'b0;
    end else begin
      item_d        <= item_next;
      item_e        <= item_d_resolved;
      item_f        <= item_e;
      item_g        <= item_f;
      probe_match_e <= {item_d.data[39:32], item_d.data[47:40]} == frame_probe_type_q;
    end
  end

  gsb_crc32 u_crc (
      .clk           (clk),
      .rst_n         (rst_n),
      .in_valid      (item_d.kind == ITEM_DATA),
      .in_sof        (item_d.index == '0),
      .in_data       (item_d.data),
      .in_bytes      (item_d.bytes),
      .out_valid     (crc_valid),
      .out_crc       (crc_value),
      .out_residue_ok(crc_residue_ok)
  );

  // SOF time: low half add, then carry into the high half
  always_ff @(posedge clk) begin
    ts_low_d     <= {1'b0, now_r.u[LOW_W-1:0]} + (LOW_W + 1)'(LANE_OFFSET[lane_r]);
    ts_high_d    <= now_r.u[TIME_W-1:LOW_W];
    ts_epoch_d   <= now_r.epoch;
    ts_locked_d  <= now_r.locked;

    ts_e.u       <= {ts_high_d + (TIME_W - LOW_W)'(ts_low_d[LOW_W]), ts_low_d[LOW_W-1:0]};
    ts_e.epoch   <= ts_epoch_d;
    ts_e.locked  <= ts_locked_d;

    ts_f         <= ts_e;
    ts_g         <= ts_f;
    residue_ok_g <= crc_residue_ok;
  end

  // --------------------------------------------------------------------------
  // Generation of each frame
  // --------------------------------------------------------------------------
  logic [  GEN_W-1:0] frame_gen;
  logic [MARKS_W-1:0] frame_marks;
  logic               marker_due;
  logic [  GEN_W-1:0] marker_gen;
  logic               start_push;
  logic               marker_push;

  gsb_port_rx_gen u_gen (
      .clk         (clk),
      .rst_n       (rst_n),
      .commit_valid(commit_valid),
      .commit_gen  (commit_gen),
      .commit_time (commit_time),
      .commit_ready(commit_ready),
      .sync_valid  (sync_valid),
      .sync_gen    (sync_gen),
      .synced      (synced),
      .sof_time_e  (ts_e.u),
      .now_time_b  (now_time_b),
      .frame_gen   (frame_gen),
      .frame_marks (frame_marks),
      .start_taken (start_push),
      .marker_due  (marker_due),
      .marker_gen  (marker_gen),
      .marker_taken(marker_push)
  );

  // --------------------------------------------------------------------------
  // Record push
  // --------------------------------------------------------------------------
  logic                 frame_active_q;
  logic                 frame_drop_q;
  logic                 frame_probe_q;
  logic                 frame_window_done_q;
  logic [GAP_ERR_W-1:0] frame_gap_q;
  logic [GAP_ERR_W-1:0] gap_count_q;
  logic [GAP_ERR_W-1:0] gap_total;
  logic [    OVR_W-1:0] overrun_q;
  logic [    TAG_W-1:0] tag_q;
  logic                 probe_e;
  logic                 room;
  logic                 data_push;
  logic                 upstream_start;
  logic                 window_open;
  logic                 marker_ready;
  logic                 marker_alone;
  logic                 marker_carried;

  assign bad_fcs_g = item_g.kind == ITEM_DATA && item_g.terminated && !residue_ok_g;

  assign probe_e = item_e.kind == ITEM_DATA && item_e.index == INDEX_W'(1) &&
                   item_e.bytes >= BYTE_CNT_W'(6) && probe_match_e;

  assign gap_total = (gap_count_q == '1) ? gap_count_q : gap_count_q + GAP_ERR_W'(item_g.gap);
  assign room = rec_free >= REC_CW'(ROOM);

  assign start_push = item_g.kind == ITEM_START && room;
  assign data_push  = frame_active_q && !frame_drop_q &&
                      ((item_g.kind == ITEM_END) ||
                       (item_g.kind == ITEM_DATA &&
                        (item_g.index < INDEX_W'(WIN_WORDS) || frame_probe_q || item_g.last)));

  // A frame still short of its window end, or a start anywhere upstream, may
  // be of the older generation, so the marker waits for it.
  assign upstream_start = start_b || pre_c || pre_r || item_d.kind == ITEM_START ||
                          item_e.kind == ITEM_START || item_f.kind == ITEM_START ||
                          item_g.kind == ITEM_START || state_q == RX_END_EMPTY;
  assign window_open = frame_active_q && !frame_drop_q && !frame_window_done_q;
  assign marker_ready = marker_due && !upstream_start && !window_open && !sync_valid;
  assign marker_alone = marker_ready && !data_push && !rec_full;

  // A probe frame pushes every word past its window, so a marker due then
  // rides on the word instead of waiting up to 1,152 cycles for the frame
  // end. Past the window a data push is always a DATA entry.
  assign marker_carried = marker_ready && data_push;
  assign marker_push = marker_alone || marker_carried;

  always_comb begin
    rec_push = start_push || data_push || marker_push;
    rec_data = '0;
    if (start_push) begin
      rec_data.kind                    = FREC_START;
      rec_data.start.tag               = tag_q;
      rec_data.start.ts                = ts_g;
      rec_data.start.gen               = frame_gen;
      rec_data.data[PROBE_BIT]         = probe_e;
      rec_data.data[MARK_LSB+:MARKS_W] = frame_marks;
      rec_data.data[OVR_LSB+:OVR_W]    = overrun_q;
    end else if (data_push) begin
      rec_data.kind                = (item_g.kind == ITEM_END) ? FREC_END : FREC_DATA;
      rec_data.data                = item_g.data;
      rec_data.bytes               = item_g.bytes;
      rec_data.end_valid           = item_g.last;
      rec_data.fend.length         = item_g.length;
      rec_data.fend.errors         = item_g.errors;
      rec_data.fend.errors.bad_fcs = bad_fcs_g;
      rec_data.fend.gap_errors     = frame_gap_q;
      rec_data.fend.good           = !bad_fcs_g && item_g.errors == '0;
      rec_data.marker              = marker_carried;
      rec_data.start.gen           = marker_gen;
    end else if (marker_push) begin
      rec_data.kind      = FREC_MARKER;
      rec_data.start.gen = marker_gen;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_active_q      <= 1'b0;
      frame_drop_q        <= 1'b0;
      frame_probe_q       <= 1'b0;
      frame_window_done_q <= 1'b0;
      frame_gap_q         <= '0;
      gap_count_q         <= '0;
      overrun_q           <= '0;
      tag_q               <= '0;
    end else begin
      // Frame state at the push stage
      if (item_g.kind == ITEM_START) begin
        frame_active_q      <= 1'b1;
        frame_drop_q        <= !room;
        frame_probe_q       <= probe_e;
        frame_window_done_q <= 1'b0;
      end else if (item_g.kind == ITEM_DATA || item_g.kind == ITEM_END) begin
        if (item_g.last) begin
          frame_active_q <= 1'b0;
        end
        if (item_g.last || item_g.index == INDEX_W'(WIN_WORDS - 1)) begin
          frame_window_done_q <= 1'b1;
        end
      end

      // Gap errors move to the next accepted frame
      if (start_push) begin
        frame_gap_q <= gap_total;
        gap_count_q <= '0;
      end else begin
        gap_count_q <= gap_total;
      end

      // Ingress overruns ride on the next start entry
      if (start_push) begin
        overrun_q <= '0;
        tag_q     <= tag_q + 1'b1;
      end else if (item_g.kind == ITEM_START && overrun_q != '1) begin
        overrun_q <= overrun_q + 1'b1;
      end

    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) rec_push |-> !rec_full);

  a_settings_held_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q != RX_IDLE |-> item_next.kind != ITEM_START);

  a_start_only_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) pre_r |-> state_q == RX_IDLE);

  a_frame_ends_before_next_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      item_g.kind == ITEM_START |-> !frame_active_q);

  a_crc_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) item_f.kind == ITEM_DATA |-> crc_valid);

  a_marker_carried_past_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      marker_carried |-> item_g.kind == ITEM_DATA && item_g.index == INDEX_W'(WIN_WORDS));

  // A due marker waits for one header window and the START pipeline at most
  localparam int unsigned MARKER_WAIT_MAX = WIN_WORDS + 8;
  int unsigned marker_wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      marker_wait_q <= 0;
    end else if (!marker_due || marker_push || start_push) begin
      marker_wait_q <= 0;
    end else if (!rec_full && !sync_valid) begin
      marker_wait_q <= marker_wait_q + 1;
    end
  end

  a_marker_wait_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) marker_wait_q <= MARKER_WAIT_MAX);
`endif

endmodule
