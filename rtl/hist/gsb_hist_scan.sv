// ============================================================================
// gsb_hist_scan.sv : frozen bank scanner and quantile search
// ============================================================================

module gsb_hist_scan
  import gsb_pkg::*;
  import gsb_hist_pkg::*;
#(
    parameter  int unsigned NUM_HISTS = 32,
    parameter  int unsigned NUM_BINS  = 512,
    localparam int unsigned HW        = (NUM_HISTS > 1) ? $clog2(NUM_HISTS) : 1,
    localparam int unsigned BW        = $clog2(NUM_BINS),
    localparam int unsigned AW        = HW + BW
) (
    input logic clk,
    input logic rst_n,

    input logic                  start,
    input logic [INTERVAL_W-1:0] start_interval,
    input logic [QUANTILE_W-1:0] fraction      [QUANTILES],

    // Statistics of the frozen bank, read port priority over the host
    output logic                  stats_ren,
    output logic [        HW-1:0] stats_raddr,
    input  logic [INTERVAL_W-1:0] stats_epoch,
    input  logic [   COUNT_W-1:0] stats_count,
    output logic                  stats_rewrite,

    // Bins of the frozen bank, the host takes the read port first
    output logic               bin_ren,
    input  logic               bin_grant,
    output logic      [AW-1:0] bin_raddr,
    input  bin_word_t          bin_rdata,
    output logic               bin_wen,
    output logic      [AW-1:0] bin_waddr,
    output bin_word_t          bin_wdata,

    output logic          busy,
    output logic          done,
    output logic [BW-1:0] result_bin  [NUM_HISTS][QUANTILES],
    output logic          result_valid[NUM_HISTS][QUANTILES]
);

  localparam int unsigned HALF_W = COUNT_W / 2;
  localparam int unsigned PART_W = QUANTILE_W;
  localparam int unsigned PARTS = COUNT_W / PART_W;
  localparam int unsigned PRODUCT_W = 2 * PART_W;
  localparam int unsigned TARGET_LAT = 5;
  localparam int unsigned STEP_W = $clog2(QUANTILES + TARGET_LAT + 1);
  localparam int unsigned QW = $clog2(QUANTILES);
  localparam logic [PRODUCT_W-1:0] ROUND_UP = PRODUCT_W'({PART_W{1'b1}});

  typedef enum logic [2:0] {
    SCAN_IDLE,
    SCAN_READ,
    SCAN_WAIT,
    SCAN_COUNT,
    SCAN_TARGET,
    SCAN_WALK,
    SCAN_DRAIN
  } scan_state_e;

  scan_state_e                  state_q;
  logic        [        HW-1:0] hist_q;
  logic        [        BW-1:0] bin_q;
  logic        [    STEP_W-1:0] step_q;
  logic        [INTERVAL_W-1:0] interval_q;
  logic        [QUANTILE_W-1:0] fraction_q [QUANTILES];
  logic        [   COUNT_W-1:0] count_q;
  logic        [   COUNT_W-1:0] target_q   [QUANTILES];
  logic                         pipe_busy;
  logic                         last_hist;
  logic                         last_bin;

  assign last_hist = hist_q == HW'(NUM_HISTS - 1);
  assign last_bin  = bin_q == BW'(NUM_BINS - 1);

  // --------------------------------------------------------------------------
  // Sequencer
  // --------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q    <= SCAN_IDLE;
      hist_q     <= '0;
      bin_q      <= '0;
      step_q     <= '0;
      interval_q <= '0;
      count_q    <= '0;
      for (int k = 0; k < QUANTILES; k++) fraction_q[k] <= '0;
    end else begin
      unique case (state_q)
        SCAN_IDLE: begin
          if (start) begin
            state_q    <= SCAN_READ;
            hist_q     <= '0;
            interval_q <= start_interval;
            fraction_q <= fraction;
          end
        end
        SCAN_READ: state_q <= SCAN_WAIT;
        SCAN_WAIT: state_q <= SCAN_COUNT;
        SCAN_COUNT: begin
          count_q <= (stats_epoch == interval_q) ? stats_count : '0;
          step_q  <= '0;
          state_q <= SCAN_TARGET;
        end
        SCAN_TARGET: begin
          step_q <= step_q + 1'b1;
          if (step_q == STEP_W'(QUANTILES + TARGET_LAT)) begin
            bin_q   <= '0;
            state_q <= SCAN_WALK;
          end
        end
        SCAN_WALK: begin
          if (bin_grant) begin
            bin_q <= bin_q + 1'b1;
            if (last_bin) state_q <= SCAN_DRAIN;
          end
        end
        SCAN_DRAIN: begin
          if (!pipe_busy) begin
            if (last_hist) begin
              state_q <= SCAN_IDLE;
            end else begin
              hist_q  <= hist_q + 1'b1;
              state_q <= SCAN_READ;
            end
          end
        end
        default:   state_q <= SCAN_IDLE;
      endcase
    end
  end

  // A statistics word of an older interval is rewritten empty with the frozen
  // interval, for the same reason as the stale bins below.
  assign stats_ren     = state_q == SCAN_READ;
  assign stats_raddr   = hist_q;
  assign stats_rewrite = (state_q == SCAN_COUNT) && (stats_epoch != interval_q);
  assign bin_ren       = state_q == SCAN_WALK;
  assign bin_raddr     = {hist_q, bin_q};
  assign busy          = state_q != SCAN_IDLE;
  assign done          = (state_q == SCAN_DRAIN) && !pipe_busy && last_hist;

  // --------------------------------------------------------------------------
  // Quantile targets: max(1, ceil(count * Q / 65536))
  // --------------------------------------------------------------------------

  // One quantile enters per cycle. The count is cut into 16-bit parts so that
  // every product is 16x16, and the rounding constant is added to the lowest
  // product before its lower half is dropped.
  logic                               t0_valid_q;
  logic [                     QW-1:0] t0_index_q;
  logic [             QUANTILE_W-1:0] t0_fraction_q;
  logic                               t1_valid_q;
  logic [                     QW-1:0] t1_index_q;
  logic [              PRODUCT_W-1:0] t1_product_q  [PARTS];
  logic                               t2_valid_q;
  logic [                     QW-1:0] t2_index_q;
  logic [                   PART_W:0] t2_rounded_q;
  logic [              PRODUCT_W-1:0] t2_middle_q;
  logic [              PRODUCT_W-1:0] t2_upper_q;
  logic                               t3_valid_q;
  logic [                     QW-1:0] t3_index_q;
  logic [                 HALF_W+1:0] t3_low_q;
  logic [       PRODUCT_W-HALF_W-1:0] t3_middle_q;
  logic [PRODUCT_W+PART_W-HALF_W-1:0] t3_upper_q;
  logic [                 HALF_W-1:0] t3_high;
  logic [                COUNT_W-1:0] t3_target;
  logic                               feed;

  assign feed = (state_q == SCAN_TARGET) && (step_q < STEP_W'(QUANTILES));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      t0_valid_q <= 1'b0;
      t1_valid_q <= 1'b0;
      t2_valid_q <= 1'b0;
      t3_valid_q <= 1'b0;
    end else begin
      t0_valid_q <= feed;
      t1_valid_q <= t0_valid_q;
      t2_valid_q <= t1_valid_q;
      t3_valid_q <= t2_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    t0_index_q    <= QW'(step_q);
    t0_fraction_q <= fraction_q[QW'(step_q)];

    t1_index_q <= t0_index_q;
    for (int j = 0; j < PARTS; j++) begin
      t1_product_q[j] <= PRODUCT_W'(count_q[j*PART_W+:PART_W]) * PRODUCT_W'(t0_fraction_q);
    end

    t2_index_q <= t1_index_q;
    t2_rounded_q <= (PART_W + 1)'(({1'b0, t1_product_q[0]} + {1'b0, ROUND_UP}) >> PART_W);
    t2_middle_q <= t1_product_q[1];
    t2_upper_q <= t1_product_q[2];

    t3_index_q <= t2_index_q;
    t3_low_q    <= (HALF_W + 2)'(t2_rounded_q)
                 + (HALF_W + 2)'(t2_middle_q[HALF_W-1:0])
                 + (HALF_W + 2)'({t2_upper_q[HALF_W-PART_W-1:0], {PART_W{1'b0}}});
    t3_middle_q <= t2_middle_q[PRODUCT_W-1:HALF_W];
    t3_upper_q <= t2_upper_q[PRODUCT_W-1:HALF_W-PART_W];
  end

  assign t3_high = HALF_W'(t3_middle_q) + HALF_W'(t3_upper_q) + HALF_W'(t3_low_q[HALF_W+1:HALF_W]);
  assign t3_target = {t3_high, t3_low_q[HALF_W-1:0]};

  always_ff @(posedge clk) begin
    if (t3_valid_q) begin
      target_q[t3_index_q] <= (t3_target == '0) ? COUNT_W'(1) : t3_target;
    end
  end

  // --------------------------------------------------------------------------
  // Walk pipeline
  // --------------------------------------------------------------------------

  // A read reaches the bank pins in stage P and its data arrives in A
  logic                 p_valid_q;
  logic [       BW-1:0] p_bin_q;
  logic                 a_valid_q;
  logic [       BW-1:0] a_bin_q;
  logic                 b_valid_q;
  logic                 b_stale_q;
  logic [       BW-1:0] b_bin_q;
  logic [  COUNT_W-1:0] b_count_q;
  logic                 c_valid_q;
  logic [       BW-1:0] c_bin_q;
  logic [   HALF_W-1:0] c_low_q;
  logic                 c_carry_q;
  logic [   HALF_W-1:0] c_high_add_q;
  logic                 d_valid_q;
  logic [       BW-1:0] d_bin_q;
  logic [   HALF_W-1:0] d_high_q;
  logic [QUANTILES-1:0] d_low_reached_q;
  logic [   HALF_W-1:0] sum_low_q;
  logic [   HALF_W-1:0] sum_high_q;
  logic [QUANTILES-1:0] found_q;
  logic                 stale;
  logic [     HALF_W:0] low_sum;
  logic [   HALF_W-1:0] high_sum;
  logic [QUANTILES-1:0] reached;

  assign stale     = bin_rdata.epoch != interval_q;
  assign low_sum   = {1'b0, sum_low_q} + {1'b0, b_count_q[HALF_W-1:0]};
  assign high_sum  = sum_high_q + c_high_add_q + HALF_W'(c_carry_q);
  assign pipe_busy = p_valid_q || a_valid_q || b_valid_q || c_valid_q || d_valid_q;

  // Stale words are rewritten as empty words of the frozen interval, so that
  // an interval number reused many swaps later never revives an old count.
  assign bin_wen   = b_valid_q && b_stale_q;
  assign bin_waddr = {hist_q, b_bin_q};
  assign bin_wdata = '{epoch: interval_q, count: '0};

  always_comb begin
    for (int k = 0; k < QUANTILES; k++) begin
      reached[k] = (d_high_q > target_q[k][COUNT_W-1:HALF_W])
                || ((d_high_q == target_q[k][COUNT_W-1:HALF_W]) && d_low_reached_q[k]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p_valid_q <= 1'b0;
      a_valid_q <= 1'b0;
      b_valid_q <= 1'b0;
      c_valid_q <= 1'b0;
      d_valid_q <= 1'b0;
    end else begin
      p_valid_q <= (state_q == SCAN_WALK) && bin_grant;
      a_valid_q <= p_valid_q;
      b_valid_q <= a_valid_q;
      c_valid_q <= b_valid_q;
      d_valid_q <= c_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    p_bin_q      <= bin_q;
    a_bin_q      <= p_bin_q;
    b_bin_q      <= a_bin_q;
    b_count_q    <= stale ? '0 : bin_rdata.count;
    b_stale_q    <= stale;
    c_bin_q      <= b_bin_q;
    c_low_q      <= low_sum[HALF_W-1:0];
    c_carry_q    <= low_sum[HALF_W];
    c_high_add_q <= b_count_q[COUNT_W-1:HALF_W];
    d_bin_q      <= c_bin_q;
    d_high_q     <= high_sum;
    for (int k = 0; k < QUANTILES; k++) begin
      d_low_reached_q[k] <= c_low_q >= target_q[k][HALF_W-1:0];
    end
  end

  // Running sum of the histogram, lower half one stage ahead of the upper
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_low_q  <= '0;
      sum_high_q <= '0;
      found_q    <= '0;
    end else if (state_q == SCAN_TARGET) begin
      sum_low_q  <= '0;
      sum_high_q <= '0;
      found_q    <= '0;
    end else begin
      if (b_valid_q) sum_low_q <= low_sum[HALF_W-1:0];
      if (c_valid_q) sum_high_q <= high_sum;
      if (d_valid_q) found_q <= found_q | reached;
    end
  end

  // --------------------------------------------------------------------------
  // Results
  // --------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int h = 0; h < NUM_HISTS; h++) begin
        for (int k = 0; k < QUANTILES; k++) begin
          result_valid[h][k] <= 1'b0;
          result_bin[h][k]   <= '0;
        end
      end
    end else if (start && (state_q == SCAN_IDLE)) begin
      for (int h = 0; h < NUM_HISTS; h++) begin
        for (int k = 0; k < QUANTILES; k++) begin
          result_valid[h][k] <= 1'b0;
        end
      end
    end else if (d_valid_q) begin
      for (int k = 0; k < QUANTILES; k++) begin
        if (reached[k] && !found_q[k]) begin
          result_valid[hist_q][k] <= 1'b1;
          result_bin[hist_q][k]   <= d_bin_q;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> state_q == SCAN_IDLE);

  a_drained_between_histograms :
  assert property (@(posedge clk) disable iff (!rst_n) state_q == SCAN_READ |-> !pipe_busy);

  a_count_split :
  assert property (@(posedge clk) disable iff (!rst_n) PARTS * PART_W == COUNT_W);
`endif

endmodule
