// ============================================================================
// gsb_hist_stats.sv : per histogram statistics, two banks
// ============================================================================

module gsb_hist_stats
  import gsb_pkg::*;
  import gsb_hist_pkg::*;
#(
    parameter  int unsigned NUM_HISTS = 32,
    localparam int unsigned HW        = (NUM_HISTS > 1) ? $clog2(NUM_HISTS) : 1
) (
    input logic clk,
    input logic rst_n,

    // Sample updates, one cycle ahead of the bank read. The value and its
    // square follow one cycle later.
    input logic                         in_valid,
    input logic                         in_bank,
    input logic        [        HW-1:0] in_hist,
    input logic        [INTERVAL_W-1:0] in_interval,
    input logic signed [ LATENCY_W-1:0] in_value,
    input logic        [  SQUARE_W-1:0] in_square,

    // Scanner, host and clear access to a bank the pipeline does not use.
    // Read data returns two cycles after ext_ren.
    input  logic                 ext_ren  [2],
    input  logic        [HW-1:0] ext_raddr[2],
    output stats_word_t          ext_rdata[2],
    input  logic                 ext_wen  [2],
    input  logic        [HW-1:0] ext_waddr[2],
    input  stats_word_t          ext_wdata[2],

    output logic busy
);

  typedef struct packed {
    logic          bank;
    logic [HW-1:0] hist;
  } key_t;

  typedef enum logic [1:0] {
    SOURCE_BANK,
    SOURCE_WRITE,
    SOURCE_HOLD1,
    SOURCE_HOLD2
  } source_e;

  localparam int unsigned AHEAD = 3;

  // --------------------------------------------------------------------------
  // Pipeline registers
  // --------------------------------------------------------------------------

  // Same stages as the bin pipeline: EN drives the bank read, RD registers
  // the read data, UP updates, WR writes, and H1 and H2 hold the two words
  // written last.
  logic                         en_valid_q;
  key_t                         en_key_q;
  logic        [INTERVAL_W-1:0] en_interval_q;
  logic                         rd_valid_q;
  key_t                         rd_key_q;
  logic        [INTERVAL_W-1:0] rd_interval_q;
  logic signed [ LATENCY_W-1:0] rd_value_q;
  logic        [  SQUARE_W-1:0] rd_square_q;
  logic        [     AHEAD-1:0] rd_match_q;
  logic        [     AHEAD-1:0] rd_same_q;
  logic                         up_valid_q;
  key_t                         up_key_q;
  logic        [INTERVAL_W-1:0] up_interval_q;
  logic signed [ LATENCY_W-1:0] up_value_q;
  logic        [  SQUARE_W-1:0] up_square_q;
  source_e                      up_source_q;
  logic                         up_fresh_q;
  stats_word_t                  up_bank_word_q;
  logic                         wr_valid_q;
  key_t                         wr_key_q;
  stats_word_t                  wr_word_q;
  logic                         h1_valid_q;
  key_t                         h1_key_q;
  stats_word_t                  h1_word_q;
  logic                         h2_valid_q;
  key_t                         h2_key_q;
  stats_word_t                  h2_word_q;

  key_t                         in_key;
  stats_word_t                  bank_rdata     [2];
  stats_word_t                  up_new_word;

  assign in_key = '{bank: in_bank, hist: in_hist};

  // --------------------------------------------------------------------------
  // Banks
  // --------------------------------------------------------------------------

  // Bank pins come from registers, with the owner chosen a cycle ahead as in
  // the bin banks.
  for (genvar b = 0; b < 2; b++) begin : g_bank
    gsb_hist_bank_port #(
        .WORDS (NUM_HISTS),
        .WIDTH (STATS_W),
        .word_t(stats_word_t)
    ) u_port (
        .clk      (clk),
        .rst_n    (rst_n),
        .own_read (in_valid && (in_bank == 1'(b))),
        .own_raddr(in_hist),
        .own_write(up_valid_q && (up_key_q.bank == 1'(b))),
        .own_waddr(up_key_q.hist),
        .own_wdata(up_new_word),
        .ext_ren  (ext_ren[b]),
        .ext_raddr(ext_raddr[b]),
        .ext_wen  (ext_wen[b]),
        .ext_waddr(ext_waddr[b]),
        .ext_wdata(ext_wdata[b]),
        .rdata    (bank_rdata[b])
    );

    assign ext_rdata[b] = bank_rdata[b];
  end

  // --------------------------------------------------------------------------
  // Source of the old word
  // --------------------------------------------------------------------------

  stats_word_t rd_bank_word;
  source_e     rd_source;
  logic        rd_fresh;

  assign rd_bank_word = bank_rdata[rd_key_q.bank];

  always_comb begin
    rd_source = SOURCE_BANK;
    rd_fresh  = rd_bank_word.epoch != rd_interval_q;
    for (int k = AHEAD - 1; k >= 0; k--) begin
      if (rd_match_q[k]) begin
        rd_source = source_e'(k + 1);
        rd_fresh  = !rd_same_q[k];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Update
  // --------------------------------------------------------------------------

  // A word of another interval starts from the empty statistics. The clear
  // after reset writes the same identity (count zero, min at the largest and
  // max at the smallest value), so a cleared word needs no special case.
  stats_word_t               up_old_word;
  logic        [  SUM_W-1:0] sum_delta;
  logic        [SUMSQ_W-1:0] sumsq_delta;

  logic                      unused_old_epoch;

  // The interval rule was settled in RD, so the old epoch is not needed here
  assign unused_old_epoch = ^up_old_word.epoch;
  assign sum_delta = SUM_W'(up_value_q);
  assign sumsq_delta = SUMSQ_W'(up_square_q);

  always_comb begin
    unique case (up_source_q)
      SOURCE_WRITE: up_old_word = wr_word_q;
      SOURCE_HOLD1: up_old_word = h1_word_q;
      SOURCE_HOLD2: up_old_word = h2_word_q;
      default:      up_old_word = up_bank_word_q;
    endcase

    up_new_word.epoch = up_interval_q;
    up_new_word.count = (up_fresh_q ? '0 : up_old_word.count) + 1'b1;
    up_new_word.min = (up_fresh_q || (up_value_q < up_old_word.min)) ? up_value_q : up_old_word.min;
    up_new_word.max = (up_fresh_q || (up_value_q > up_old_word.max)) ? up_value_q : up_old_word.max;

    for (int i = 0; i < SUM_SEGS; i++) begin
      up_new_word.sum_seg[i] = seg_t'(sum_delta[i*SEG_W+:SEG_W]);
      if (!up_fresh_q) begin
        up_new_word.sum_seg[i] += seg_t'(up_old_word.sum_seg[i][SEG_W-1:0]);
        if (i > 0) up_new_word.sum_seg[i] += seg_t'(up_old_word.sum_seg[i-1][SEG_W]);
      end
    end

    for (int i = 0; i < SUMSQ_SEGS; i++) begin
      up_new_word.sumsq_seg[i] = seg_t'(sumsq_delta[i*SEG_W+:SEG_W]);
      if (!up_fresh_q) begin
        up_new_word.sumsq_seg[i] += seg_t'(up_old_word.sumsq_seg[i][SEG_W-1:0]);
        if (i > 0) up_new_word.sumsq_seg[i] += seg_t'(up_old_word.sumsq_seg[i-1][SEG_W]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      en_valid_q <= 1'b0;
      rd_valid_q <= 1'b0;
      up_valid_q <= 1'b0;
      wr_valid_q <= 1'b0;
      h1_valid_q <= 1'b0;
      h2_valid_q <= 1'b0;
    end else begin
      en_valid_q <= in_valid;
      rd_valid_q <= en_valid_q;
      up_valid_q <= rd_valid_q;
      wr_valid_q <= up_valid_q;
      h1_valid_q <= wr_valid_q;
      h2_valid_q <= h1_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    en_key_q       <= in_key;
    en_interval_q  <= in_interval;

    rd_key_q       <= en_key_q;
    rd_interval_q  <= en_interval_q;
    rd_value_q     <= in_value;
    rd_square_q    <= in_square;
    rd_match_q[0]  <= rd_valid_q && (rd_key_q == en_key_q);
    rd_match_q[1]  <= up_valid_q && (up_key_q == en_key_q);
    rd_match_q[2]  <= wr_valid_q && (wr_key_q == en_key_q);
    rd_same_q[0]   <= rd_interval_q == en_interval_q;
    rd_same_q[1]   <= up_interval_q == en_interval_q;
    rd_same_q[2]   <= wr_word_q.epoch == en_interval_q;

    up_key_q       <= rd_key_q;
    up_interval_q  <= rd_interval_q;
    up_value_q     <= rd_value_q;
    up_square_q    <= rd_square_q;
    up_source_q    <= rd_source;
    up_fresh_q     <= rd_fresh;
    up_bank_word_q <= rd_bank_word;

    wr_key_q       <= up_key_q;
    wr_word_q      <= up_new_word;
    h1_key_q       <= wr_key_q;
    h1_word_q      <= wr_word_q;
    h2_key_q       <= h1_key_q;
    h2_word_q      <= h1_word_q;
  end

  assign busy = en_valid_q || rd_valid_q || up_valid_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_forward_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    up_valid_q && (up_source_q == SOURCE_WRITE) |-> wr_valid_q && (wr_key_q == up_key_q));

  a_forward_hold1 :
  assert property (@(posedge clk) disable iff (!rst_n)
    up_valid_q && (up_source_q == SOURCE_HOLD1)
    |-> h1_valid_q && (h1_key_q == up_key_q) && !(wr_valid_q && (wr_key_q == up_key_q)));

  a_forward_hold2 :
  assert property (@(posedge clk) disable iff (!rst_n)
    up_valid_q && (up_source_q == SOURCE_HOLD2)
    |-> h2_valid_q && (h2_key_q == up_key_q) && !(h1_valid_q && (h1_key_q == up_key_q))
        && !(wr_valid_q && (wr_key_q == up_key_q)));

  a_bank_word_current :
  assert property (@(posedge clk) disable iff (!rst_n)
    up_valid_q && (up_source_q == SOURCE_BANK)
    |-> !(wr_valid_q && (wr_key_q == up_key_q)) && !(h1_valid_q && (h1_key_q == up_key_q))
        && !(h2_valid_q && (h2_key_q == up_key_q)));
`endif

endmodule
