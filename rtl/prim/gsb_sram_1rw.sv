// ============================================================================
// gsb_sram_1rw.sv : single-port RAM wrapper
// ============================================================================

module gsb_sram_1rw #(
    parameter  int WORDS = 256,
    parameter  int WIDTH = 32,
    localparam int AW    = (WORDS > 1) ? $clog2(WORDS) : 1
) (
    input  logic             clk,
    input  logic             en,
    input  logic             we,
    input  logic [   AW-1:0] addr,
    input  logic [WIDTH-1:0] wdata,
    output logic [WIDTH-1:0] rdata
);

`ifdef GSB_ASAP7_MACROS
  // --------------------------------------------------------------------------
  // Tiling onto fakeram7_64x256 or fakeram7_256x256
  // --------------------------------------------------------------------------
  // Sizes are padded up to whole tiles. Unused columns are written with zero.
  // An array of at most 64 words takes the 64-word macro, which has a little
  // over half the area of the 256-word one.
  localparam bit SHORT_TILE = (WORDS <= 64);
  localparam int TILE_WORDS = SHORT_TILE ? 64 : 256;
  localparam int TILE_WIDTH = 256;
  localparam int TILE_AW = SHORT_TILE ? 6 : 8;
  localparam int ROWS = (WORDS + TILE_WORDS - 1) / TILE_WORDS;
  localparam int COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam int RW = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int PAD_WIDTH = COLS * TILE_WIDTH;

  logic [RW+TILE_AW-1:0] addr_wide;
  logic [        RW-1:0] row;
  logic [ PAD_WIDTH-1:0] wdata_wide;
  logic [ PAD_WIDTH-1:0] rdata_row  [ROWS];
  logic [        RW-1:0] row_q;

  assign addr_wide  = (RW + TILE_AW)'(addr);
  assign row        = addr_wide[RW+TILE_AW-1:TILE_AW];
  assign wdata_wide = PAD_WIDTH'(wdata);

  for (genvar r = 0; r < ROWS; r++) begin : g_row
    for (genvar c = 0; c < COLS; c++) begin : g_col
      if (SHORT_TILE) begin : g_short
        fakeram7_64x256 u_tile (
            .clk    (clk),
            .ce_in  (en && (row == RW'(r))),
            .we_in  (we),
            .addr_in(addr_wide[TILE_AW-1:0]),
            .wd_in  (wdata_wide[c*TILE_WIDTH+:TILE_WIDTH]),
            .rd_out (rdata_row[r][c*TILE_WIDTH+:TILE_WIDTH])
        );
      end else begin : g_long
        fakeram7_256x256 u_tile (
            .clk    (clk),
            .ce_in  (en && (row == RW'(r))),
            .we_in  (we),
            .addr_in(addr_wide[TILE_AW-1:0]),
            .wd_in  (wdata_wide[c*TILE_WIDTH+:TILE_WIDTH]),
            .rd_out (rdata_row[r][c*TILE_WIDTH+:TILE_WIDTH])
        );
      end
    end
  end

  always_ff @(posedge clk) begin
    if (en && !we) begin
      row_q <= row;
    end
  end

  if (ROWS > 1) begin : g_row_mux
    assign rdata = rdata_row[row_q][WIDTH-1:0];
  end else begin : g_single_row
    logic unused_row;
    assign unused_row = ^row_q;
    assign rdata      = rdata_row[0][WIDTH-1:0];
  end

  if (PAD_WIDTH > WIDTH) begin : g_unused_pad
    logic unused_pad;
    assign unused_pad = ^{rdata_row[0][PAD_WIDTH-1:WIDTH]};
  end
`else
  // --------------------------------------------------------------------------
  // Behavioral array
  // --------------------------------------------------------------------------
  logic [WIDTH-1:0] storage_q  [WORDS];
  logic [WIDTH-1:0] rdata_q;
  logic [WIDTH-1:0] idle_rdata;

`ifdef SYNTHESIS
  assign idle_rdata = rdata_q;
`else
  // Scramble the output on cycles without a read, so that a reader that relies
  // on held data fails in simulation as it would on the macro.
  always_comb begin
    for (int i = 0; i < WIDTH; i++) begin
      idle_rdata[i] = !rdata_q[(i+1)%WIDTH];
    end
  end
`endif

  always_ff @(posedge clk) begin
    if (en && we) begin
      storage_q[addr] <= wdata;
    end
    if (en && !we) begin
      rdata_q <= storage_q[addr];
    end else begin
      rdata_q <= idle_rdata;
    end
  end

  assign rdata = rdata_q;
`endif

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_address_in_range :
  assert property (@(posedge clk) en |-> int'(addr) < WORDS);
`endif

endmodule
