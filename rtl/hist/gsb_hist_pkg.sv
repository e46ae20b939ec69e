// ============================================================================
// gsb_hist_pkg.sv : histogram engine storage formats
// ============================================================================

package gsb_hist_pkg;

  import gsb_pkg::*;

  // --------------------------------------------------------------------------
  // Segmented carry-save sums
  // --------------------------------------------------------------------------

  localparam int unsigned SEG_W = 16;
  localparam int unsigned SUM_SEGS = SUM_W / SEG_W;
  localparam int unsigned SUMSQ_SEGS = SUMSQ_W / SEG_W;
  localparam int unsigned SQUARE_W = 2 * LATENCY_W;

  // Each segment keeps its own carry bit above the SEG_W data bits. The
  // carry of segment i weighs 2^(SEG_W*(i+1)) and is folded into segment i+1
  // on the next update, so no carry ever ripples across segments.
  typedef logic [SEG_W:0] seg_t;

  // --------------------------------------------------------------------------
  // Statistics word, one per histogram and bank
  // --------------------------------------------------------------------------

  typedef struct packed {
    logic [INTERVAL_W-1:0]       epoch;
    logic [COUNT_W-1:0]          count;
    logic signed [LATENCY_W-1:0] min;
    logic signed [LATENCY_W-1:0] max;
    seg_t [SUM_SEGS-1:0]         sum_seg;
    seg_t [SUMSQ_SEGS-1:0]       sumsq_seg;
  } stats_word_t;

  localparam int unsigned STATS_W = $bits(stats_word_t);

  // --------------------------------------------------------------------------
  // Bin word
  // --------------------------------------------------------------------------

  typedef struct packed {
    logic [INTERVAL_W-1:0] epoch;
    logic [COUNT_W-1:0]    count;
  } bin_word_t;

  // --------------------------------------------------------------------------
  // Map settings
  // --------------------------------------------------------------------------

  localparam int unsigned SHIFT_W = 5;

  typedef struct packed {
    gsb_map_mode_e               mode;
    logic [SHIFT_W-1:0]          shift;
    logic signed [LATENCY_W-1:0] offset;
  } map_cfg_t;

  // Reset values of the quantile fractions: 50, 90, 99 and 99.9 percent
  localparam logic [QUANTILE_W-1:0] QUANTILE_RESET[QUANTILES] = '{
      16'd32768,
      16'd58982,
      16'd64881,
      16'd65470
  };

endpackage
