// ============================================================================
// gsb_port_rx_align.sv : XGMII lane walk and start realignment
// ============================================================================

module gsb_port_rx_align
  import gsb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // XGMII receive
    input logic [XGMII_DATA_W-1:0] xgmii_rxd,
    input logic [XGMII_CTRL_W-1:0] xgmii_rxc,

    // Replica time of this cycle
    input gsb_ts_t now,
    input logic    now_valid,

    // Early copies for the generation logic
    output gsb_time_t now_time_b,
    output logic    start_b,
    output logic    pre_c,

    // Realigned word, byte 0 of the frame in lane 0
    output logic    [XGMII_DATA_W-1:0] data_r,
    output logic    [        LANE_W:0] first_r,
    output logic                       first_term_r,
    output logic                       first_start_r,
    output logic                       term_r,
    output logic                       pre_ok_r,
    output logic                       pre_term_r,
    output logic                       pre_r,
    output logic                       gap_r,
    output logic                       now_valid_r,
    output gsb_ts_t                    now_r,
    output logic    [      LANE_W-1:0] lane_r
);

  localparam int unsigned J_W = LANE_W + 1;

  typedef enum logic [1:0] {
    CHAR_TERM,
    CHAR_START,
    CHAR_OTHER
  } char_class_e;

  // --------------------------------------------------------------------------
  // Input register
  // --------------------------------------------------------------------------
  logic    [XGMII_DATA_W-1:0] rxd_a;
  logic    [XGMII_CTRL_W-1:0] rxc_a;
  gsb_ts_t                    now_a;
  logic                       now_valid_a;

  always_ff @(posedge clk) begin
    rxd_a <= xgmii_rxd;
    rxc_a <= xgmii_rxc;
    now_a <= now;
  end

  // The time flag travels with the word, so a start is judged by the time
  // of its own cycle rather than by the state a few cycles later.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_valid_a <= 1'b0;
    end else begin
      now_valid_a <= now_valid;
    end
  end

  // --------------------------------------------------------------------------
  // Raw lane walk: frame spans, start lane and gap errors
  // --------------------------------------------------------------------------
  logic                       inside_q;
  logic                       walk_inside;
  logic                       walk_start;
  logic    [      LANE_W-1:0] walk_lane;
  logic                       walk_gap;
  logic                       walk_term;
  logic                       walk_cut;
  logic    [XGMII_DATA_W-1:0] rxd_b;
  logic    [XGMII_CTRL_W-1:0] rxc_b;
  logic    [      LANE_W-1:0] lane_b;
  gsb_ts_t                    now_b;
  logic                       gap_b;
  logic                       now_valid_b;

  always_comb begin
    logic [7:0] lane_char;
    walk_inside = inside_q;
    walk_start  = 1'b0;
    walk_lane   = '0;
    walk_gap    = 1'b0;
    walk_term   = 1'b0;
    for (int i = 0; i < LANES; i++) begin
      lane_char = rxd_a[8*i+:8];
      if (!walk_inside) begin
        if (rxc_a[i] && lane_char == XGMII_START && !walk_term) begin
          walk_start  = 1'b1;
          walk_lane   = LANE_W'(i);
          walk_inside = 1'b1;
        end else if (!rxc_a[i] || lane_char == XGMII_ERROR || lane_char == XGMII_TERM ||
                     lane_char == XGMII_START) begin
          walk_gap = 1'b1;
        end
      end else if (rxc_a[i] && lane_char == XGMII_TERM) begin
        walk_inside = 1'b0;
        walk_term   = 1'b1;
      end
    end
  end

  // A start whose terminate follows in its own word ends before its SFD. It
  // begins no frame and counts as a gap error word, so the START slot of a
  // start in the next word stays free.
  assign walk_cut = walk_start && walk_term;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inside_q    <= 1'b0;
      start_b     <= 1'b0;
      gap_b       <= 1'b0;
      now_valid_b <= 1'b0;
    end else begin
      inside_q    <= walk_inside;
      start_b     <= walk_start && !walk_cut;
      gap_b       <= walk_gap || walk_cut;
      now_valid_b <= now_valid_a;
    end
  end

  always_ff @(posedge clk) begin
    rxd_b  <= rxd_a;
    rxc_b  <= rxc_a;
    now_b  <= now_a;
    lane_b <= walk_lane;
  end

  assign now_time_b = now_b.u;

  // --------------------------------------------------------------------------
  // Realignment: byte s of the start word moves to lane 0
  // --------------------------------------------------------------------------
  logic        [XGMII_DATA_W-1:0] rxd_c;
  logic        [XGMII_CTRL_W-1:0] rxc_c;
  gsb_ts_t                        now_c;
  logic                           gap_c;
  logic                           now_valid_c;
  logic        [      LANE_W-1:0] shift_q;
  logic        [XGMII_DATA_W-1:0] align_data;
  logic        [XGMII_CTRL_W-1:0] align_ctrl;
  logic        [         J_W-1:0] align_first;
  char_class_e                    align_class;
  logic                           align_term;
  logic                           align_pre_ok;
  logic                           align_pre_term;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pre_c       <= 1'b0;
      gap_c       <= 1'b0;
      now_valid_c <= 1'b0;
      shift_q     <= '0;
    end else begin
      pre_c       <= start_b;
      gap_c       <= gap_b;
      now_valid_c <= now_valid_b;
      if (start_b) begin
        shift_q <= lane_b;
      end
    end
  end

  always_ff @(posedge clk) begin
    rxd_c <= rxd_b;
    rxc_c <= rxc_b;
    now_c <= now_b;
  end

  assign align_data = XGMII_DATA_W'({rxd_b, rxd_c} >> (8 * shift_q));
  assign align_ctrl = XGMII_CTRL_W'({rxc_b, rxc_c} >> shift_q);

  always_comb begin
    logic [7:0] lane_char;
    align_first    = J_W'(LANES);
    align_class    = CHAR_OTHER;
    align_term     = 1'b0;
    align_pre_ok   = 1'b1;
    align_pre_term = 1'b0;
    for (int i = LANES - 1; i >= 0; i--) begin
      lane_char = align_data[8*i+:8];
      if (align_ctrl[i]) begin
        align_first = J_W'(i);
        if (lane_char == XGMII_TERM) begin
          align_class = CHAR_TERM;
        end else if (lane_char == XGMII_START) begin
          align_class = CHAR_START;
        end else begin
          align_class = CHAR_OTHER;
        end
      end
      if (align_ctrl[i] && lane_char == XGMII_TERM) begin
        align_term = 1'b1;
        if (i > 0) begin
          align_pre_term = 1'b1;
        end
      end
      if (i > 0) begin
        if (align_ctrl[i] || lane_char != ((i == LANES - 1) ? SFD : PREAMBLE)) begin
          align_pre_ok = 1'b0;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Registered realigned word
  // --------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pre_r       <= 1'b0;
      gap_r       <= 1'b0;
      now_valid_r <= 1'b0;
    end else begin
      pre_r       <= pre_c;
      gap_r       <= gap_c;
      now_valid_r <= now_valid_c;
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < LANES; i++) begin
      data_r[8*i+:8] <= (J_W'(i) < align_first) ? align_data[8*i+:8] : 8'h00;
    end
    first_r       <= align_first;
    first_term_r  <= align_class == CHAR_TERM;
    first_start_r <= align_class == CHAR_START;
    term_r        <= align_term;
    pre_ok_r      <= align_pre_ok;
    pre_term_r    <= align_pre_term;
    now_r         <= now_c;
    lane_r        <= shift_q;
  end
endmodule
