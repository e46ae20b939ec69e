// ============================================================================
// gsb_hist_regs.sv : histogram registers, settings slots and readout
// ============================================================================

module gsb_hist_regs
  import gsb_pkg::*;
  import gsb_hist_pkg::*;
#(
    parameter  int unsigned NUM_HISTS = 32,
    parameter  int unsigned NUM_BINS  = 512,
    parameter  type         reg_req_t = gsb_reg_req_t,
    parameter  type         reg_rsp_t = gsb_reg_rsp_t,
    localparam int unsigned HW        = (NUM_HISTS > 1) ? $clog2(NUM_HISTS) : 1,
    localparam int unsigned BW        = $clog2(NUM_BINS),
    localparam int unsigned AW        = HW + BW
) (
    input logic clk,
    input logic rst_n,

    input  reg_req_t    reg_req,
    output reg_rsp_t    reg_rsp,
    input  gsb_commit_t commit,

    // Settings
    output map_cfg_t                  slot_cfg[NUM_SLOTS][NUM_HISTS],
    output logic     [QUANTILE_W-1:0] fraction[QUANTILES],

    // State of the banks and the scanner
    input logic                  active_bank,
    input logic                  frozen_valid,
    input logic                  frozen_bank,
    input logic [INTERVAL_W-1:0] frozen_interval,
    input logic [INTERVAL_W-1:0] bank_interval  [        2],
    input logic                  scan_busy,
    input logic                  init_busy,
    input logic                  result_ready,
    input logic [        BW-1:0] result_bin     [NUM_HISTS][QUANTILES],
    input logic                  result_valid   [NUM_HISTS][QUANTILES],

    // Frozen bank readout
    output logic                 bin_ren,
    output logic        [AW-1:0] bin_raddr,
    input  bin_word_t            bin_rdata,
    output logic                 stats_ren,
    input  logic                 stats_grant,
    output logic        [HW-1:0] stats_raddr,
    input  stats_word_t          stats_rdata
);

  // --------------------------------------------------------------------------
  // Register offsets
  // --------------------------------------------------------------------------

  localparam logic [15:0] OFS_STATUS = 16'h0000;
  localparam logic [15:0] OFS_BANK0_INTERVAL = 16'h0004;
  localparam logic [15:0] OFS_BANK1_INTERVAL = 16'h0008;
  localparam logic [15:0] OFS_FROZEN_INTERVAL = 16'h000C;
  localparam logic [6:0] PAGE_RESULT = 7'h02;  // 0x0400, 512 bytes
  localparam logic [4:0] PAGE_STATS = 5'h02;  // 0x1000, 2 KiB
  localparam logic [7:0] PAGE_MAP = 8'h80;  // 0x8000, 256 bytes
  localparam logic [11:0] PAGE_FRACTION = 12'h840;  // 0x8400, 16 bytes
  localparam int unsigned BIN_STRIDE_W = 9;  // 512 bins per histogram in the map
  localparam int unsigned BIN_LSB = 3;
  localparam int unsigned HIGH_HALF_BIT = 2;
  localparam int unsigned SHIFT_LSB = 8;

  typedef enum logic [3:0] {
    STAT_COUNT_LO = 4'd0,
    STAT_COUNT_HI = 4'd1,
    STAT_MIN      = 4'd2,
    STAT_MAX      = 4'd3,
    STAT_SUM_LO   = 4'd4,
    STAT_SUM_HI   = 4'd5,
    STAT_SUMSQ_0  = 4'd6,
    STAT_SUMSQ_1  = 4'd7,
    STAT_SUMSQ_2  = 4'd8
  } stat_field_e;

  typedef enum logic [3:0] {
    REG_IDLE,
    REG_BIN_READ,
    REG_BIN_WAIT,
    REG_BIN_DATA,
    REG_STATS_READ,
    REG_STATS_WAIT,
    REG_STATS_DATA,
    REG_STATS_RESOLVE,
    REG_RESPOND,
    REG_GAP
  } reg_state_e;

  localparam int unsigned CHUNK_W = REG_DATA_W;
  localparam int unsigned CHUNKS = SUMSQ_W / CHUNK_W;
  localparam int unsigned CHUNK_IW = $clog2(CHUNKS + 1);

  // --------------------------------------------------------------------------
  // Decode
  // --------------------------------------------------------------------------

  logic [  15:0] offset;
  logic          in_bins;
  logic          in_block;
  logic [HW-1:0] bin_hist;
  logic [BW-1:0] bin_index;
  logic          bin_mapped;
  logic [HW-1:0] page_hist;
  logic [   1:0] page_quantile;
  logic [HW-1:0] stats_hist;
  logic [   3:0] stats_field;
  logic [HW-1:0] map_hist;
  logic          is_status;
  logic          is_interval0;
  logic          is_interval1;
  logic          is_frozen_interval;
  logic          is_result;
  logic          is_stats;
  logic          is_map;
  logic          is_fraction;

  assign offset = reg_req.addr[15:0];
  assign in_bins       = (reg_req.addr[REG_ADDR_W-1:BLK_LSB] == BLK_HIST_BINS)
                      || (reg_req.addr[REG_ADDR_W-1:BLK_LSB] == BLK_HIST_BIN2);
  assign in_block = reg_req.addr[REG_ADDR_W-1:BLK_LSB] == BLK_HIST;
  assign bin_hist = HW'(reg_req.addr[BLK_LSB:BIN_LSB+BIN_STRIDE_W]);
  assign bin_index = BW'(reg_req.addr[BIN_LSB+BIN_STRIDE_W-1:BIN_LSB]);
  assign bin_mapped    = in_bins
                      && (32'(reg_req.addr[BLK_LSB:BIN_LSB+BIN_STRIDE_W]) < NUM_HISTS)
                      && (32'(reg_req.addr[BIN_LSB+BIN_STRIDE_W-1:BIN_LSB]) < NUM_BINS);
  assign page_hist = HW'(offset[8:4]);
  assign page_quantile = offset[3:2];
  assign stats_hist = HW'(offset[10:6]);
  assign stats_field = offset[5:2];
  assign map_hist = HW'(offset[7:3]);

  assign is_status = in_block && (offset == OFS_STATUS);
  assign is_interval0 = in_block && (offset == OFS_BANK0_INTERVAL);
  assign is_interval1 = in_block && (offset == OFS_BANK1_INTERVAL);
  assign is_frozen_interval = in_block && (offset == OFS_FROZEN_INTERVAL);
  assign is_result = in_block && (offset[15:9] == PAGE_RESULT) && (32'(offset[8:4]) < NUM_HISTS);
  assign is_stats           = in_block && (offset[15:11] == PAGE_STATS)
                           && (32'(offset[10:6]) < NUM_HISTS) && (stats_field <= STAT_SUMSQ_2);
  assign is_map = in_block && (offset[15:8] == PAGE_MAP) && (32'(offset[7:3]) < NUM_HISTS);
  assign is_fraction = in_block && (offset[15:4] == PAGE_FRACTION);

  // --------------------------------------------------------------------------
  // Shadow and slots
  // --------------------------------------------------------------------------

  map_cfg_t                  shadow_cfg_q     [NUM_HISTS];
  logic     [QUANTILE_W-1:0] shadow_fraction_q[QUANTILES];
  logic                      accept;
  logic                      shadow_write;
  logic                      unused_map_swap;

  assign shadow_write    = accept && reg_req.write;
  assign unused_map_swap = commit.map_swap;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int h = 0; h < NUM_HISTS; h++) shadow_cfg_q[h] <= '0;
      shadow_fraction_q <= QUANTILE_RESET;
    end else if (shadow_write && is_map) begin
      if (offset[HIGH_HALF_BIT]) begin
        shadow_cfg_q[map_hist].offset <= reg_req.wdata;
      end else begin
        shadow_cfg_q[map_hist].mode  <= gsb_map_mode_e'(reg_req.wdata[0]);
        shadow_cfg_q[map_hist].shift <= reg_req.wdata[SHIFT_LSB+:SHIFT_W];
      end
    end else if (shadow_write && is_fraction) begin
      shadow_fraction_q[page_quantile] <= reg_req.wdata[QUANTILE_W-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        for (int h = 0; h < NUM_HISTS; h++) slot_cfg[s][h] <= '0;
      end
      fraction <= QUANTILE_RESET;
    end else if (commit.valid) begin
      slot_cfg[gen_slot(commit.gen)] <= shadow_cfg_q;
      fraction                       <= shadow_fraction_q;
    end
  end

  // --------------------------------------------------------------------------
  // Request sequencer
  // --------------------------------------------------------------------------

  reg_state_e                   state_q;
  logic                         read_live_q;
  logic        [REG_DATA_W-1:0] rdata_q;
  logic                         error_q;
  logic        [        AW-1:0] bin_addr_q;
  logic                         bin_high_q;
  logic        [        HW-1:0] stats_hist_q;
  stat_field_e                  stats_field_q;
  logic        [   COUNT_W-1:0] stats_count_q;
  logic        [ LATENCY_W-1:0] stats_min_q;
  logic        [ LATENCY_W-1:0] stats_max_q;
  logic                         stats_empty_q;
  logic        [  CHUNK_IW-1:0] chunk_q;
  logic                         sum_carry_q;
  logic                         sumsq_carry_q;
  logic        [     SUM_W-1:0] sum_data_q;
  logic        [     SUM_W-1:0] sum_carries_q;
  logic        [   SUMSQ_W-1:0] sumsq_data_q;
  logic        [   SUMSQ_W-1:0] sumsq_carries_q;
  logic        [REG_DATA_W-1:0] simple_rdata;
  logic                         simple_error;
  logic        [REG_DATA_W-1:0] stats_rdata_value;
  logic        [     CHUNK_W:0] sum_chunk;
  logic        [     CHUNK_W:0] sumsq_chunk;
  logic                         sum_active;

  assign accept = (state_q == REG_IDLE) && reg_req.valid;

  // Registers answered in the next cycle
  always_comb begin
    simple_rdata = '0;
    simple_error = 1'b0;
    if (is_status) begin
      simple_rdata[0] = active_bank;
      simple_rdata[1] = frozen_valid;
      simple_rdata[2] = frozen_bank;
      simple_rdata[3] = scan_busy;
      simple_rdata[4] = init_busy;
      simple_rdata[5] = result_ready;
      simple_error    = reg_req.write;
    end else if (is_interval0) begin
      simple_rdata = REG_DATA_W'(bank_interval[0]);
      simple_error = reg_req.write;
    end else if (is_interval1) begin
      simple_rdata = REG_DATA_W'(bank_interval[1]);
      simple_error = reg_req.write;
    end else if (is_frozen_interval) begin
      simple_rdata = frozen_valid ? REG_DATA_W'(frozen_interval) : '0;
      simple_error = reg_req.write;
    end else if (is_result) begin
      if (frozen_valid && result_valid[page_hist][page_quantile]) begin
        simple_rdata[REG_DATA_W-1] = 1'b1;
        simple_rdata[BW-1:0]       = result_bin[page_hist][page_quantile];
      end
      simple_error = reg_req.write;
    end else if (is_map) begin
      if (offset[HIGH_HALF_BIT]) begin
        simple_rdata = shadow_cfg_q[map_hist].offset;
      end else begin
        simple_rdata[0]                  = shadow_cfg_q[map_hist].mode;
        simple_rdata[SHIFT_LSB+:SHIFT_W] = shadow_cfg_q[map_hist].shift;
      end
    end else if (is_fraction) begin
      simple_rdata = REG_DATA_W'(shadow_fraction_q[page_quantile]);
    end else if ((is_stats || bin_mapped) && reg_req.write) begin
      simple_error = 1'b1;
    end else if (!(is_stats || bin_mapped)) begin
      simple_error = 1'b1;
    end
  end

  // Statistics field of the resolved word
  always_comb begin
    stats_rdata_value = '0;
    if (!stats_empty_q) begin
      unique case (stats_field_q)
        STAT_COUNT_LO: stats_rdata_value = stats_count_q[REG_DATA_W-1:0];
        STAT_COUNT_HI: stats_rdata_value = REG_DATA_W'(stats_count_q[COUNT_W-1:REG_DATA_W]);
        STAT_MIN:      stats_rdata_value = stats_min_q;
        STAT_MAX:      stats_rdata_value = stats_max_q;
        STAT_SUM_LO:   stats_rdata_value = sum_data_q[0+:REG_DATA_W];
        STAT_SUM_HI:   stats_rdata_value = sum_data_q[REG_DATA_W+:REG_DATA_W];
        STAT_SUMSQ_0:  stats_rdata_value = sumsq_data_q[0+:REG_DATA_W];
        STAT_SUMSQ_1:  stats_rdata_value = sumsq_data_q[REG_DATA_W+:REG_DATA_W];
        STAT_SUMSQ_2:  stats_rdata_value = sumsq_data_q[2*REG_DATA_W+:REG_DATA_W];
        default:       stats_rdata_value = '0;
      endcase
    end
  end

  // The carry-save sums are resolved 32 bits per cycle. The data words shift
  // right as each chunk is done, so the finished value lines up at the end.
  assign sum_active = chunk_q < CHUNK_IW'(SUM_W / CHUNK_W);
  assign sum_chunk   = {1'b0, sum_data_q[CHUNK_W-1:0]} + {1'b0, sum_carries_q[CHUNK_W-1:0]}
                     + (CHUNK_W + 1)'(sum_carry_q);
  assign sumsq_chunk = {1'b0, sumsq_data_q[CHUNK_W-1:0]} + {1'b0, sumsq_carries_q[CHUNK_W-1:0]}
                     + (CHUNK_W + 1)'(sumsq_carry_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= REG_IDLE;
      rdata_q <= '0;
      error_q <= 1'b0;
      chunk_q <= '0;
      read_live_q <= 1'b0;
    end else begin
      unique case (state_q)
        REG_IDLE: begin
          if (reg_req.valid) begin
            rdata_q <= simple_rdata;
            error_q <= simple_error;
            state_q <= REG_RESPOND;
            if (!simple_error && !reg_req.write && frozen_valid) begin
              if (bin_mapped) begin
                state_q <= REG_BIN_READ;
              end else if (is_stats) begin
                state_q <= REG_STATS_READ;
              end
            end
          end
        end
        REG_BIN_READ: begin
          read_live_q <= frozen_valid;
          state_q     <= REG_BIN_WAIT;
        end
        REG_BIN_WAIT:   state_q <= REG_BIN_DATA;
        REG_BIN_DATA: begin
          rdata_q <= '0;
          if (read_live_q && (bin_rdata.epoch == frozen_interval)) begin
            rdata_q <= bin_high_q ? REG_DATA_W'(bin_rdata.count[COUNT_W-1:REG_DATA_W])
                                  : bin_rdata.count[REG_DATA_W-1:0];
          end
          state_q <= REG_RESPOND;
        end
        REG_STATS_READ: begin
          if (stats_grant) begin
            read_live_q <= frozen_valid;
            state_q     <= REG_STATS_WAIT;
          end
        end
        REG_STATS_WAIT: state_q <= REG_STATS_DATA;
        REG_STATS_DATA: begin
          chunk_q <= '0;
          state_q <= REG_STATS_RESOLVE;
        end
        REG_STATS_RESOLVE: begin
          chunk_q <= chunk_q + 1'b1;
          if (chunk_q == CHUNK_IW'(CHUNKS)) begin
            rdata_q <= stats_rdata_value;
            state_q <= REG_RESPOND;
          end
        end
        REG_RESPOND:    state_q <= REG_GAP;
        REG_GAP:        state_q <= REG_IDLE;
        default:        state_q <= REG_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      bin_addr_q    <= {bin_hist, bin_index};
      bin_high_q    <= reg_req.addr[HIGH_HALF_BIT];
      stats_hist_q  <= stats_hist;
      stats_field_q <= stat_field_e'(stats_field);
    end

    if (state_q == REG_STATS_DATA) begin
      stats_count_q <= stats_rdata.count;
      stats_min_q <= stats_rdata.min;
      stats_max_q <= stats_rdata.max;
      stats_empty_q <= !read_live_q || (stats_rdata.epoch != frozen_interval)
                    || (stats_rdata.count == '0);
      sum_carry_q <= 1'b0;
      sumsq_carry_q <= 1'b0;
      for (int i = 0; i < SUM_SEGS; i++) begin
        sum_data_q[i*SEG_W+:SEG_W] <= stats_rdata.sum_seg[i][SEG_W-1:0];
        sum_carries_q[i*SEG_W+:SEG_W] <= '0;
        if (i > 0) sum_carries_q[i*SEG_W] <= stats_rdata.sum_seg[i-1][SEG_W];
      end
      for (int i = 0; i < SUMSQ_SEGS; i++) begin
        sumsq_data_q[i*SEG_W+:SEG_W] <= stats_rdata.sumsq_seg[i][SEG_W-1:0];
        sumsq_carries_q[i*SEG_W+:SEG_W] <= '0;
        if (i > 0) sumsq_carries_q[i*SEG_W] <= stats_rdata.sumsq_seg[i-1][SEG_W];
      end
    end else if ((state_q == REG_STATS_RESOLVE) && (chunk_q < CHUNK_IW'(CHUNKS))) begin
      if (sum_active) begin
        sum_data_q    <= {sum_chunk[CHUNK_W-1:0], sum_data_q[SUM_W-1:CHUNK_W]};
        sum_carries_q <= sum_carries_q >> CHUNK_W;
        sum_carry_q   <= sum_chunk[CHUNK_W];
      end
      sumsq_data_q    <= {sumsq_chunk[CHUNK_W-1:0], sumsq_data_q[SUMSQ_W-1:CHUNK_W]};
      sumsq_carries_q <= sumsq_carries_q >> CHUNK_W;
      sumsq_carry_q   <= sumsq_chunk[CHUNK_W];
    end
  end

  assign bin_ren     = state_q == REG_BIN_READ;
  assign bin_raddr   = bin_addr_q;
  assign stats_ren   = state_q == REG_STATS_READ;
  assign stats_raddr = stats_hist_q;

  always_comb begin
    reg_rsp       = '0;
    reg_rsp.ready = state_q == REG_RESPOND;
    reg_rsp.error = error_q;
    reg_rsp.rdata = rdata_q;
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    reg_req.valid && (state_q != REG_IDLE) && (state_q != REG_GAP)
    |-> $stable(
      reg_req.addr
  ) && $stable(
      reg_req.write
  ));

  a_answer_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> ##[1:REG_TIMEOUT] reg_rsp.ready);
`endif

endmodule
