// ============================================================================
// gsb_hist_map.sv : latency to bin map, three stages
// ============================================================================

module gsb_hist_map
  import gsb_pkg::*;
  import gsb_hist_pkg::*;
#(
    parameter  int unsigned NUM_BINS = 512,
    localparam int unsigned BW       = $clog2(NUM_BINS)
) (
    input  logic                        clk,
    input  map_cfg_t                    in_cfg,
    input  logic signed [LATENCY_W-1:0] in_value,
    output logic        [       BW-1:0] out_bin
);

  localparam int unsigned X_W = LATENCY_W + 1;
  localparam int unsigned E_W = $clog2(LATENCY_W);
  localparam int unsigned SUB_BITS = 4;
  localparam int unsigned SUB_BINS = 1 << SUB_BITS;
  localparam int unsigned R_W = E_W + SUB_BITS + 1;
  localparam int unsigned REGULAR = NUM_BINS - 2;
  localparam logic [BW-1:0] OVERFLOW = BW'(NUM_BINS - 1);
  localparam logic [BW-1:0] UNDERFLOW = '0;

  // Index of the highest set bit, by halving
  function automatic logic [E_W-1:0] msb_index(logic [LATENCY_W-1:0] value);
    logic [LATENCY_W-1:0] part;
    logic [      E_W-1:0] index;
    part = value;
    for (int level = E_W - 1; level >= 0; level--) begin
      index[level] = |(part >> (1 << level));
      if (index[level]) part = part >> (1 << level);
    end
    return index;
  endfunction

  // --------------------------------------------------------------------------
  // Stage 1: offset
  // --------------------------------------------------------------------------

  logic signed   [    X_W-1:0] s1_x_q;
  gsb_map_mode_e               s1_mode_q;
  logic          [SHIFT_W-1:0] s1_shift_q;

  always_ff @(posedge clk) begin
    s1_x_q     <= X_W'(in_value) - X_W'(in_cfg.offset);
    s1_mode_q  <= in_cfg.mode;
    s1_shift_q <= in_cfg.shift;
  end

  // --------------------------------------------------------------------------
  // Stage 2: shift
  // --------------------------------------------------------------------------

  logic                          s2_under_q;
  logic          [LATENCY_W-1:0] s2_y_q;
  gsb_map_mode_e                 s2_mode_q;

  always_ff @(posedge clk) begin
    s2_under_q <= s1_x_q[X_W-1];
    s2_y_q     <= s1_x_q[LATENCY_W-1:0] >> s1_shift_q;
    s2_mode_q  <= s1_mode_q;
  end

  // --------------------------------------------------------------------------
  // Stage 3: octave and range
  // --------------------------------------------------------------------------

  logic                          s3_under_q;
  logic          [LATENCY_W-1:0] s3_y_q;
  gsb_map_mode_e                 s3_mode_q;
  logic          [      E_W-1:0] s3_octave_q;
  logic                          s3_large_q;
  logic                          s3_linear_over_q;

  always_ff @(posedge clk) begin
    s3_under_q       <= s2_under_q;
    s3_y_q           <= s2_y_q;
    s3_mode_q        <= s2_mode_q;
    s3_octave_q      <= msb_index(s2_y_q);
    s3_large_q       <= |(s2_y_q >> SUB_BITS);
    s3_linear_over_q <= s2_y_q >= LATENCY_W'(REGULAR);
  end

  // --------------------------------------------------------------------------
  // Bin
  // --------------------------------------------------------------------------

  // The bin leaves unregistered, because the bank address registers of the
  // caller take it.

  logic [     E_W-1:0] mantissa_shift;
  logic [SUB_BITS-1:0] mantissa;
  logic [     R_W-1:0] log_index;
  logic                log_over;

  always_comb begin
    mantissa_shift = s3_octave_q - E_W'(SUB_BITS);
    mantissa       = SUB_BITS'(s3_y_q >> mantissa_shift);
    if (s3_large_q) begin
      log_index = R_W'(s3_octave_q - E_W'(SUB_BITS - 1)) * R_W'(SUB_BINS) + R_W'(mantissa);
    end else begin
      log_index = R_W'(s3_y_q[SUB_BITS-1:0]);
    end
    log_over = log_index >= R_W'(REGULAR);

    if (s3_under_q) begin
      out_bin = UNDERFLOW;
    end else if (s3_mode_q == MAP_LINEAR) begin
      out_bin = s3_linear_over_q ? OVERFLOW : BW'(s3_y_q) + 1'b1;
    end else begin
      out_bin = log_over ? OVERFLOW : BW'(log_index) + 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  localparam int unsigned LATENCY = 3;

  // Bin of the map definition, with the octave found by counting
  function automatic logic [BW-1:0] reference_bin(map_cfg_t cfg, logic signed [LATENCY_W-1:0] value);
    longint x;
    longint y;
    longint r;
    longint e;
    x = longint'(value) - longint'(cfg.offset);
    if (x < 0) return UNDERFLOW;
    y = x >>> cfg.shift;
    if (cfg.mode == MAP_LINEAR || y < longint'(SUB_BINS)) begin
      r = y;
    end else begin
      e = longint'(SUB_BITS);
      while ((y >>> (e + 1)) != 0) e++;
      r = (e + 1 - longint'(SUB_BITS)) * longint'(SUB_BINS) +
          ((y >>> (e - longint'(SUB_BITS))) & (longint'(SUB_BINS) - 1));
    end
    return (r >= longint'(REGULAR)) ? OVERFLOW : BW'(r + 1);
  endfunction

  // The map has no reset, so the checks wait until the pipeline has filled.
  logic [LATENCY-1:0] filled_q;

  initial filled_q = '0;

  always @(posedge clk) begin
    filled_q <= {filled_q[LATENCY-2:0], 1'b1};
  end

  a_bin_log_linear :
  assert property (@(posedge clk)
      filled_q[LATENCY-1] && $past(in_cfg.mode, LATENCY) == MAP_LOG |->
      out_bin == reference_bin($past(in_cfg, LATENCY), $past(in_value, LATENCY)));

  a_bin_linear :
  assert property (@(posedge clk)
      filled_q[LATENCY-1] && $past(in_cfg.mode, LATENCY) == MAP_LINEAR |->
      out_bin == reference_bin($past(in_cfg, LATENCY), $past(in_value, LATENCY)));
`endif

endmodule
