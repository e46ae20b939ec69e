// ============================================================================
// gsb_probe_chk_regs.sv : probe checker registers, slots and counters
// ============================================================================

module gsb_probe_chk_regs
  import gsb_pkg::*;
  import gsb_probe_chk_pkg::*;
#(
    parameter  gsb_cfg_t    CFG       = GSB_CFG_FULL,
    parameter  type         reg_req_t = gsb_reg_req_t,
    parameter  type         reg_rsp_t = gsb_reg_rsp_t,
    localparam int unsigned NP        = CFG.num_ports,
    localparam int unsigned NS        = CFG.probe_streams
) (
    input logic clk,
    input logic rst_n,

    input  reg_req_t             reg_req,
    output reg_rsp_t             reg_rsp,
    input  logic                 commit_valid,
    input  logic     [GEN_W-1:0] commit_gen,

    output gsb_pchk_stream_cfg_t                     stream_cfg    [NUM_SLOTS][NS],
    output logic                 [        RUN_W-1:0] lock_run,
    output logic                 [LOCK_WINDOW_W-1:0] lock_window,
    output logic                 [  THRESHOLD_W-1:0] lock_threshold,
    output logic                 [           NS-1:0] restart,

    input gsb_pchk_seq_event_t             seq_event,
    input gsb_pchk_lane_event_t            lane_event[   NP],
    input logic                 [  NP-1:0] locked,
    input logic                 [  NS-1:0] started,
    input logic                 [SEQ_W-1:0] expected  [   NS]
);

  localparam int unsigned STREAM_COUNTERS = NS * SCNT_NUM;
  localparam int unsigned COUNTERS = STREAM_COUNTERS + NP * LCNT_NUM;
  localparam int unsigned COUNTER_SEL_W = $clog2(COUNTERS);
  localparam int unsigned STREAM_SEL_W = $clog2(NS);
  localparam int unsigned LANE_SEL_W = (NP > 1) ? $clog2(NP) : 1;
  localparam int unsigned INDEX_SEL_W = 3;
  localparam logic [PCHK_OFFSET_W-1:0] STREAM_CNT_END =
      PCHK_STREAM_CNT_BASE + PCHK_OFFSET_W'(NS << PCHK_BLOCK_STRIDE_LSB);
  localparam logic [PCHK_OFFSET_W-1:0] LANE_CNT_END =
      PCHK_LANE_CNT_BASE + PCHK_OFFSET_W'(NP << PCHK_BLOCK_STRIDE_LSB);
  localparam logic [PCHK_OFFSET_W-1:0] ACTIVE_END =
      PCHK_ACTIVE_BASE + PCHK_OFFSET_W'(NUM_SLOTS << PCHK_SLOT_STRIDE_LSB);

  typedef enum logic [1:0] {
    READ_PLAIN,
    READ_LOW,
    READ_HIGH
  } read_kind_e;

  function automatic logic [REG_DATA_W-1:0] cfg_word(gsb_pchk_stream_cfg_t cfg);
    logic [REG_DATA_W-1:0] word;
    word                                      = '0;
    word[STREAM_EN_BIT]                       = cfg.enable;
    word[STREAM_PORT_LSB+:PORT_W]             = cfg.port;
    word[STREAM_ORDER_LSB+:$bits(gsb_prbs_e)] = cfg.order;
    return word;
  endfunction

  function automatic gsb_pchk_stream_cfg_t word_cfg(logic [REG_DATA_W-1:0] word);
    gsb_pchk_stream_cfg_t cfg;
    cfg.enable = word[STREAM_EN_BIT];
    cfg.port   = word[STREAM_PORT_LSB+:PORT_W];
    cfg.order  = gsb_prbs_e'(word[STREAM_ORDER_LSB+:$bits(gsb_prbs_e)]);
    return cfg;
  endfunction

  // --------------------------------------------------------------------------
  // Counters
  // --------------------------------------------------------------------------
  logic [ CNT_LOW_W-1:0] cnt_low    [COUNTERS];
  logic [CNT_HIGH_W-1:0] cnt_high   [COUNTERS];
  logic [CNT_PEND_W-1:0] cnt_pending[COUNTERS];
  logic                  clear;

  for (genvar s = 0; s < NS; s++) begin : g_stream
    logic                hit;
    /* verilator lint_off UNUSEDSIGNAL */  // the lost counter takes a count, not a flag
    logic [SCNT_NUM-1:0] flag;
    /* verilator lint_on UNUSEDSIGNAL */
    assign hit                  = seq_event.valid && int'(seq_event.stream) == s;
    assign flag[SCNT_RECEIVED]  = seq_event.received;
    assign flag[SCNT_LOST]      = 1'b0;
    assign flag[SCNT_DUPLICATE] = seq_event.duplicate;
    assign flag[SCNT_REORDERED] = seq_event.reordered;
    assign flag[SCNT_LATE]      = seq_event.late;
    assign flag[SCNT_BAD]       = seq_event.bad;
    assign flag[SCNT_FLUSHED]   = seq_event.flushed;

    for (genvar k = 0; k < SCNT_NUM; k++) begin : g_counter
      if (k == SCNT_LOST) begin : g_lost
        gsb_probe_chk_counter #(
            .WIDTH(FRAME_CNT_W),
            .INC_W(SEQ_W)
        ) u_counter (
            .clk    (clk),
            .rst_n  (rst_n),
            .clear  (clear),
            .inc    (hit ? seq_event.lost : '0),
            .low    (cnt_low[s*SCNT_NUM+k]),
            .high   (cnt_high[s*SCNT_NUM+k]),
            .pending(cnt_pending[s*SCNT_NUM+k])
        );
      end else begin : g_frames
        gsb_probe_chk_counter #(
            .WIDTH(FRAME_CNT_W),
            .INC_W(1)
        ) u_counter (
            .clk    (clk),
            .rst_n  (rst_n),
            .clear  (clear),
            .inc    (hit && flag[k]),
            .low    (cnt_low[s*SCNT_NUM+k]),
            .high   (cnt_high[s*SCNT_NUM+k]),
            .pending(cnt_pending[s*SCNT_NUM+k])
        );
      end
    end
  end

  for (genvar p = 0; p < NP; p++) begin : g_lane
    localparam int unsigned BASE = STREAM_COUNTERS + p * LCNT_NUM;
    /* verilator lint_off UNUSEDSIGNAL */  // bit counters take a count, not a flag
    logic [LCNT_NUM-1:0] flag;
    /* verilator lint_on UNUSEDSIGNAL */
    assign flag[LCNT_CHECKED_BITS]  = 1'b0;
    assign flag[LCNT_ERROR_BITS]    = 1'b0;
    assign flag[LCNT_UNLOCKED_BITS] = 1'b0;
    assign flag[LCNT_LOCK_GAINS]    = lane_event[p].lock_gain;
    assign flag[LCNT_LOCK_LOSSES]   = lane_event[p].lock_loss;
    assign flag[LCNT_FRAMES]        = lane_event[p].frame;
    assign flag[LCNT_MISROUTED]     = lane_event[p].misrouted;
    assign flag[LCNT_RESEEDS]       = lane_event[p].reseed;

    for (genvar k = 0; k < LCNT_NUM; k++) begin : g_counter
      if (k <= LCNT_UNLOCKED_BITS) begin : g_bits
        logic [BIT_CNT_W-1:0] amount;
        assign amount = (k == LCNT_CHECKED_BITS) ? lane_event[p].checked_bits :
            (k == LCNT_ERROR_BITS) ? lane_event[p].error_bits : lane_event[p].unlocked_bits;
        gsb_probe_chk_counter #(
            .WIDTH(BIT_COUNTER_W),
            .INC_W(BIT_CNT_W)
        ) u_counter (
            .clk    (clk),
            .rst_n  (rst_n),
            .clear  (clear),
            .inc    (amount),
            .low    (cnt_low[BASE+k]),
            .high   (cnt_high[BASE+k]),
            .pending(cnt_pending[BASE+k])
        );
      end else begin : g_frames
        gsb_probe_chk_counter #(
            .WIDTH(FRAME_CNT_W),
            .INC_W(1)
        ) u_counter (
            .clk    (clk),
            .rst_n  (rst_n),
            .clear  (clear),
            .inc    (flag[k]),
            .low    (cnt_low[BASE+k]),
            .high   (cnt_high[BASE+k]),
            .pending(cnt_pending[BASE+k])
        );
      end
    end
  end

  // --------------------------------------------------------------------------
  // Decode
  // --------------------------------------------------------------------------
  gsb_pchk_stream_cfg_t                     shadow_q         [       NS];
  gsb_pchk_stream_cfg_t                     slot_q           [NUM_SLOTS] [NS];
  logic                 [        RUN_W-1:0] lock_run_q;
  logic                 [LOCK_WINDOW_W-1:0] lock_window_q;
  logic                 [  THRESHOLD_W-1:0] lock_threshold_q;

  reg_rsp_t                                 rsp_q;
  logic                                     pending_q;
  logic                                     access;
  logic                                     write;
  logic                 [PCHK_OFFSET_W-1:0] offset;
  logic                 [ STREAM_SEL_W-1:0] stream_sel;
  logic                 [ STREAM_SEL_W-1:0] setting_sel;
  logic                 [   LANE_SEL_W-1:0] lane_sel;
  logic                 [  INDEX_SEL_W-1:0] index_sel;
  logic                 [       SLOT_W-1:0] slot_sel;
  logic                                     high_word;
  logic                                     stream_hit;
  logic                                     lane_hit;
  logic                                     active_hit;
  logic                                     shadow_hit;
  logic                                     error;
  read_kind_e                               kind;
  logic                 [   REG_DATA_W-1:0] plain_data;
  logic                 [COUNTER_SEL_W-1:0] counter_sel;

  // A request is held until the cycle after its response, and the response
  // comes two cycles after acceptance.
  assign access = reg_req.valid && !pending_q && !rsp_q.ready;
  assign write = reg_req.write;
  assign offset = reg_req.addr[PCHK_OFFSET_W-1:0];
  assign high_word = offset[2];
  assign index_sel = offset[5:3];
  assign stream_sel = STREAM_SEL_W'((offset - PCHK_STREAM_CNT_BASE) >> PCHK_BLOCK_STRIDE_LSB);
  assign lane_sel = LANE_SEL_W'((offset - PCHK_LANE_CNT_BASE) >> PCHK_BLOCK_STRIDE_LSB);
  assign slot_sel = offset[PCHK_SLOT_STRIDE_LSB+:SLOT_W];
  assign setting_sel = offset[2+:STREAM_SEL_W];
  assign stream_hit = offset >= PCHK_STREAM_CNT_BASE && offset < STREAM_CNT_END;
  assign lane_hit = offset >= PCHK_LANE_CNT_BASE && offset < LANE_CNT_END;
  assign active_hit = offset >= PCHK_ACTIVE_BASE && offset < ACTIVE_END &&
      int'(offset[PCHK_SLOT_STRIDE_LSB-1:2]) < NS;
  assign shadow_hit = offset >= PCHK_SHADOW_BASE &&
      offset < PCHK_SHADOW_BASE + PCHK_OFFSET_W'(4 * NS);

  always_comb begin
    error       = 1'b0;
    kind        = READ_PLAIN;
    plain_data  = '0;
    counter_sel = '0;
    if (stream_hit) begin
      error = write;
      if (int'(index_sel) == PCHK_EXPECTED_INDEX) begin
        plain_data = expected[stream_sel];
        error      = write || high_word;
      end else begin
        kind        = high_word ? READ_HIGH : READ_LOW;
        counter_sel = COUNTER_SEL_W'(int'(stream_sel) * SCNT_NUM + int'(index_sel));
      end
    end else if (lane_hit) begin
      error       = write;
      kind        = high_word ? READ_HIGH : READ_LOW;
      counter_sel = COUNTER_SEL_W'(STREAM_COUNTERS + int'(lane_sel) * LCNT_NUM + int'(index_sel));
    end else if (active_hit) begin
      error      = write;
      plain_data = cfg_word(slot_q[slot_sel][setting_sel]);
    end else if (shadow_hit) begin
      plain_data = cfg_word(shadow_q[setting_sel]);
    end else begin
      unique case (offset)
        PCHK_CONTROL:        plain_data = '0;
        PCHK_STATUS: begin
          plain_data = REG_DATA_W'({8'(NS), 8'(started), 8'(locked)});
          error      = write;
        end
        PCHK_LOCK_RUN:       plain_data = REG_DATA_W'(lock_run_q);
        PCHK_LOCK_WINDOW:    plain_data = REG_DATA_W'(lock_window_q);
        PCHK_LOCK_THRESHOLD: plain_data = REG_DATA_W'(lock_threshold_q);
        default:             error = 1'b1;
      endcase
    end
  end

  // --------------------------------------------------------------------------
  // Read pipeline
  // --------------------------------------------------------------------------
  read_kind_e                    sel_kind_q;
  logic                          sel_narrow_q;
  logic                          sel_error_q;
  logic                          sel_write_q;
  logic       [  REG_DATA_W-1:0] sel_plain_q;
  logic       [   CNT_LOW_W-1:0] sel_low_q;
  logic       [  CNT_HIGH_W-1:0] sel_high_q;
  logic       [  CNT_PEND_W-1:0] sel_pending_q;
  logic       [  REG_DATA_W-1:0] latch_q;
  logic       [  CNT_HIGH_W-1:0] high_total;
  logic       [2*REG_DATA_W-1:0] value;

  always_ff @(posedge clk) begin
    if (access) begin
      sel_kind_q    <= kind;
      sel_narrow_q  <= !lane_hit || int'(index_sel) > LCNT_UNLOCKED_BITS;
      sel_error_q   <= error;
      sel_write_q   <= write;
      sel_plain_q   <= plain_data;
      sel_low_q     <= cnt_low[counter_sel];
      sel_high_q    <= cnt_high[counter_sel];
      sel_pending_q <= cnt_pending[counter_sel];
    end
  end

  // Frame counters wrap at 48 bits
  always_comb begin
    high_total = sel_high_q + CNT_HIGH_W'(sel_pending_q);
    if (sel_narrow_q) begin
      high_total[CNT_HIGH_W-1:FRAME_CNT_W-CNT_LOW_W] = '0;
    end
  end
  assign value = {high_total, sel_low_q};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= 1'b0;
      rsp_q     <= '0;
      latch_q   <= '0;
    end else begin
      pending_q   <= access;
      rsp_q.ready <= pending_q;
      rsp_q.error <= pending_q && sel_error_q;
      rsp_q.rdata <= '0;
      if (pending_q && !sel_write_q && !sel_error_q) begin
        unique case (sel_kind_q)
          READ_LOW: begin
            rsp_q.rdata <= value[REG_DATA_W-1:0];
            latch_q     <= value[2*REG_DATA_W-1:REG_DATA_W];
          end
          READ_HIGH: rsp_q.rdata <= latch_q;
          default:   rsp_q.rdata <= sel_plain_q;
        endcase
      end
    end
  end

  assign reg_rsp = rsp_q;

  // --------------------------------------------------------------------------
  // Live registers
  // --------------------------------------------------------------------------
  logic control_write;
  logic clear_q;

  assign control_write = access && write && !error && offset == PCHK_CONTROL;
  assign restart = control_write ? reg_req.wdata[PCHK_RESTART_LSB+:NS] : '0;

  // The clear acts one edge after the write, so that it and a restart in the
  // same write divide the frames of a stream at one point, and its fan-out
  // to every counter starts at a flop.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_q <= 1'b0;
    end else begin
      clear_q <= control_write && reg_req.wdata[PCHK_CLEAR_BIT];
    end
  end

  assign clear = clear_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_run_q       <= LOCK_RUN_RESET;
      lock_window_q    <= LOCK_WINDOW_RESET;
      lock_threshold_q <= LOCK_THRESHOLD_RESET;
    end else if (access && write && !error) begin
      unique case (offset)
        PCHK_LOCK_RUN:       lock_run_q <= reg_req.wdata[RUN_W-1:0];
        PCHK_LOCK_WINDOW:    lock_window_q <= reg_req.wdata[LOCK_WINDOW_W-1:0];
        PCHK_LOCK_THRESHOLD: lock_threshold_q <= reg_req.wdata[THRESHOLD_W-1:0];
        default:             ;
      endcase
    end
  end

  assign lock_run       = lock_run_q;
  assign lock_window    = lock_window_q;
  assign lock_threshold = lock_threshold_q;

  // --------------------------------------------------------------------------
  // Shadow settings and commit copy
  // --------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < NS; s++) begin
        shadow_q[s] <= '0;
      end
    end else if (access && write && shadow_hit) begin
      shadow_q[setting_sel] <= word_cfg(reg_req.wdata);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int n = 0; n < NUM_SLOTS; n++) begin
        for (int s = 0; s < NS; s++) begin
          slot_q[n][s] <= '0;
        end
      end
    end else if (commit_valid) begin
      slot_q[gen_slot(commit_gen)] <= shadow_q;
    end
  end

  assign stream_cfg = slot_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_response_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_q.ready |=> !rsp_q.ready);

  a_response_only_to_request :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_q.ready |-> $past(reg_req.valid));

  a_decode_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {stream_hit, lane_hit, active_hit, shadow_hit}
  ));
`endif

endmodule
