// ============================================================================
// gsb_port_tx.sv : probe transmit with timestamp and FCS
// ============================================================================

module gsb_port_tx
  import gsb_pkg::*;
#(
    parameter gsb_cfg_t    CFG    = GSB_CFG_FULL,
    parameter int unsigned PTX_CW = $clog2(CFG.ptx_fifo_depth + 1)
) (
    input logic clk,
    input logic rst_n,

    // Replica time of this cycle
    input gsb_ts_t now,
    input logic    tx_enable,

    // Probe transmit FIFO read side
    input  logic                       ptx_valid,
    input  gsb_ptx_word_t              ptx_word,
    input  logic          [PTX_CW-1:0] ptx_count,
    output logic                       ptx_pop,

    // XGMII transmit
    output logic [XGMII_DATA_W-1:0] xgmii_txd,
    output logic [XGMII_CTRL_W-1:0] xgmii_txc
);

  localparam int unsigned START_WORDS = 8;
  localparam int unsigned GAP_SLOTS = 2;
  localparam int unsigned INDEX_W = 3;
  localparam int unsigned LOW_W = 32;
  localparam int unsigned FCS_BYTES = 4;

  // Start of frame reaches xgmii_txd this many cycles after its time is taken
  localparam int unsigned TX_LEAD_CYCLES = 7;
  localparam logic [LOW_W-1:0] PORT_PERIOD_U = 32'd167772;  // 2.56 ns in 1/65536 ns
  localparam logic [LOW_W-1:0] TX_LEAD_U = TX_LEAD_CYCLES * PORT_PERIOD_U;

  localparam int unsigned FLAGS_WORD = 1;
  localparam int unsigned FLAGS_LANE = 7;
  localparam int unsigned TIME_WORD = 2;
  localparam int unsigned TIME_LANE = 4;

  localparam logic [XGMII_DATA_W-1:0] IDLE_WORD = {LANES{XGMII_IDLE}};
  localparam logic [XGMII_DATA_W-1:0] PRE_WORD = {SFD, {6{PREAMBLE}}, XGMII_START};

  typedef enum logic [2:0] {
    SLOT_IDLE,
    SLOT_PRE,
    SLOT_DATA,
    SLOT_ABORT
  } slot_kind_e;

  typedef enum logic [1:0] {
    TX_IDLE,
    TX_SEND,
    TX_DROP
  } tx_state_e;

  typedef struct packed {
    slot_kind_e            kind;
    logic [63:0]           data;
    logic [BYTE_CNT_W-1:0] bytes;
    logic [INDEX_W-1:0]    index;
    logic                  first;
    logic                  last;
  } slot_t;

  // --------------------------------------------------------------------------
  // Slot control
  // --------------------------------------------------------------------------
  tx_state_e               state_q;
  logic      [        1:0] gap_q;
  logic      [INDEX_W-1:0] index_q;
  slot_t                   slot_next;
  slot_t                   slot_1;
  gsb_ts_t                 stamp_1;
  logic                    take_stamp;

  always_comb begin
    slot_next  = '0;
    ptx_pop    = 1'b0;
    take_stamp = 1'b0;
    unique case (state_q)
      TX_IDLE: begin
        if (gap_q == '0 && ptx_valid) begin
          if (!ptx_word.sof) begin
            ptx_pop = 1'b1;
          end else if (tx_enable && ptx_count >= PTX_CW'(START_WORDS)) begin
            slot_next.kind = SLOT_PRE;
            take_stamp     = 1'b1;
          end
        end
      end
      TX_SEND: begin
        if (!ptx_valid || (ptx_word.sof && index_q != '0)) begin
          // Underrun or a frame without its end: cut the frame short
          slot_next.kind = SLOT_ABORT;
        end else begin
          ptx_pop         = 1'b1;
          slot_next.kind  = SLOT_DATA;
          slot_next.data  = ptx_word.data;
          slot_next.bytes = ptx_word.bytes;
          slot_next.index = index_q;
          slot_next.first = index_q == '0;
          slot_next.last  = ptx_word.eof;
        end
      end
      TX_DROP: begin
        ptx_pop = ptx_valid && !(ptx_word.sof);
      end
      default: begin
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= TX_IDLE;
      gap_q   <= '0;
      index_q <= '0;
      slot_1  <= '0;
    end else begin
      slot_1 <= slot_next;
      if (gap_q != '0) begin
        gap_q <= gap_q - 1'b1;
      end
      unique case (state_q)
        TX_IDLE: begin
          if (slot_next.kind == SLOT_PRE) begin
            state_q <= TX_SEND;
            index_q <= '0;
          end
        end
        TX_SEND: begin
          if (slot_next.kind == SLOT_ABORT) begin
            state_q <= (ptx_valid && ptx_word.sof) ? TX_IDLE : TX_DROP;
            gap_q   <= 2'(GAP_SLOTS);
          end else if (slot_next.last) begin
            state_q <= TX_IDLE;
            gap_q   <= 2'(GAP_SLOTS);
          end else if (index_q != '1) begin
            index_q <= index_q + 1'b1;
          end
        end
        TX_DROP: begin
          if (ptx_valid && (ptx_word.sof || ptx_word.eof)) begin
            state_q <= TX_IDLE;
          end
        end
        default: begin
          state_q <= TX_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (take_stamp) begin
      stamp_1 <= now;
    end
  end

  // --------------------------------------------------------------------------
  // Transmit time: stamp plus the lead to the start on the wire
  // --------------------------------------------------------------------------
  slot_t                        slot_2;
  slot_t                        slot_3;
  logic      [         LOW_W:0] stamp_low_2;
  logic      [TIME_W-LOW_W-1:0] stamp_high_2;
  logic      [     EPOCH_W-1:0] stamp_epoch_2;
  logic                         stamp_locked_2;
  gsb_time_t                    stamp_u_3;
  logic      [     EPOCH_W-1:0] stamp_epoch_3;
  logic                         stamp_locked_3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_2 <= '0;
      slot_3 <= '0;
    end else begin
      slot_2 <= slot_1;
      slot_3 <= slot_2;
    end
  end

  always_ff @(posedge clk) begin
    if (slot_1.kind == SLOT_PRE) begin
      stamp_low_2    <= {1'b0, stamp_1.u[LOW_W-1:0]} + {1'b0, TX_LEAD_U};
      stamp_high_2   <= stamp_1.u[TIME_W-1:LOW_W];
      stamp_epoch_2  <= stamp_1.epoch;
      stamp_locked_2 <= stamp_1.locked;
    end
    if (slot_2.kind == SLOT_PRE) begin
      stamp_u_3 <= {stamp_high_2 + (TIME_W - LOW_W)'(stamp_low_2[LOW_W]), stamp_low_2[LOW_W-1:0]};
      stamp_epoch_3 <= stamp_epoch_2;
      stamp_locked_3 <= stamp_locked_2;
    end
  end

  // --------------------------------------------------------------------------
  // Header insertion, then CRC
  // --------------------------------------------------------------------------
  slot_t        slot_4;
  logic  [63:0] header_time;
  logic  [63:0] inserted;

  // Bytes 20 to 27 hold U[63:0] most significant byte first
  always_comb begin
    for (int i = 0; i < WORD_BYTES; i++) begin
      header_time[8*i+:8] = stamp_u_3[8*(WORD_BYTES-1-i)+:8];
    end
  end

  always_comb begin
    inserted = slot_3.data;
    if (slot_3.kind == SLOT_DATA) begin
      if (slot_3.index == INDEX_W'(FLAGS_WORD)) begin
        inserted[8*FLAGS_LANE+:8] = {5'b0, stamp_epoch_3, stamp_locked_3};
      end else if (slot_3.index == INDEX_W'(TIME_WORD)) begin
        inserted[8*TIME_LANE+:32] = header_time[31:0];
      end else if (slot_3.index == INDEX_W'(TIME_WORD + 1)) begin
        inserted[31:0] = header_time[63:32];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_4 <= '0;
    end else begin
      slot_4      <= slot_3;
      slot_4.data <= inserted;
    end
  end

  logic        crc_valid;
  logic [31:0] crc_value;
  /* verilator lint_off UNUSEDSIGNAL */  // transmit appends the FCS and never checks one
  logic        crc_residue_ok;
  /* verilator lint_on UNUSEDSIGNAL */

  gsb_crc32 u_crc (
      .clk           (clk),
      .rst_n         (rst_n),
      .in_valid      (slot_4.kind == SLOT_DATA),
      .in_sof        (slot_4.first),
      .in_data       (slot_4.data),
      .in_bytes      (slot_4.bytes),
      .out_valid     (crc_valid),
      .out_crc       (crc_value),
      .out_residue_ok(crc_residue_ok)
  );

  // --------------------------------------------------------------------------
  // Framing: preamble, FCS, terminate and idles
  // --------------------------------------------------------------------------
  slot_t                    slot_5;
  /* verilator lint_off UNUSEDSIGNAL */  // the word index is spent by the header insertion
  slot_t                    slot_6;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                     tail_q;
  logic  [  BYTE_CNT_W-1:0] tail_bytes_q;
  logic  [            31:0] tail_fcs_q;
  logic  [XGMII_DATA_W-1:0] txd_next;
  logic  [XGMII_CTRL_W-1:0] txc_next;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_5 <= '0;
      slot_6 <= '0;
    end else begin
      slot_5 <= slot_4;
      slot_6 <= slot_5;
    end
  end

  // The stream of the last word is its data, the four FCS bytes and a
  // terminate; what does not fit in the word spills into the next slot.
  always_comb begin
    logic        [16*8-1:0] stream;
    logic        [    15:0] stream_ctrl;
    int unsigned            used;

    txd_next    = IDLE_WORD;
    txc_next    = '1;
    stream      = {16{XGMII_IDLE}};
    stream_ctrl = '1;
    used        = 0;

    unique case (slot_6.kind)
      SLOT_PRE: begin
        txd_next = PRE_WORD;
        txc_next = 8'h01;
      end
      SLOT_ABORT: begin
        txd_next[7:0]  = XGMII_ERROR;
        txd_next[15:8] = XGMII_TERM;
      end
      SLOT_DATA: begin
        if (!slot_6.last) begin
          txd_next = slot_6.data;
          txc_next = '0;
        end else begin
          used = int'(slot_6.bytes);
          for (int i = 0; i < 16; i++) begin
            if (i < used) begin
              stream[8*i+:8] = slot_6.data[8*i+:8];
              stream_ctrl[i] = 1'b0;
            end else if (i < used + FCS_BYTES) begin
              stream[8*i+:8] = crc_value[8*(i-used)+:8];
              stream_ctrl[i] = 1'b0;
            end else if (i == used + FCS_BYTES) begin
              stream[8*i+:8] = XGMII_TERM;
            end
          end
          txd_next = stream[63:0];
          txc_next = stream_ctrl[7:0];
        end
      end
      default: begin
        if (tail_q) begin
          used = int'(tail_bytes_q);
          for (int i = 8; i < 16; i++) begin
            if (i >= used && i < used + FCS_BYTES) begin
              stream[8*i+:8] = tail_fcs_q[8*(i-used)+:8];
              stream_ctrl[i] = 1'b0;
            end else if (i == used + FCS_BYTES) begin
              stream[8*i+:8] = XGMII_TERM;
            end
          end
          txd_next = stream[127:64];
          txc_next = stream_ctrl[15:8];
        end
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_q       <= 1'b0;
      tail_bytes_q <= '0;
      tail_fcs_q   <= '0;
      xgmii_txd    <= IDLE_WORD;
      xgmii_txc    <= '1;
    end else begin
      tail_q       <= slot_6.kind == SLOT_DATA && slot_6.last &&
                      slot_6.bytes >= BYTE_CNT_W'(WORD_BYTES - FCS_BYTES);
      tail_bytes_q <= slot_6.bytes;
      tail_fcs_q <= crc_value;
      xgmii_txd <= txd_next;
      xgmii_txc <= txc_next;
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_pop_only_valid :
  assert property (@(posedge clk) disable iff (!rst_n) ptx_pop |-> ptx_valid);

  a_crc_ready_at_last :
  assert property (@(posedge clk) disable iff (!rst_n) slot_6.kind == SLOT_DATA |-> crc_valid);

  a_tail_in_gap :
  assert property (@(posedge clk) disable iff (!rst_n) tail_q |-> slot_6.kind == SLOT_IDLE);

  a_word_bytes_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      ptx_pop && state_q == TX_SEND |-> ptx_word.bytes >= 1 && ptx_word.bytes <= 8);
`endif

endmodule
