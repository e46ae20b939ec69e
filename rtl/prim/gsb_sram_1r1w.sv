// ============================================================================
// gsb_sram_1r1w.sv : one-read one-write RAM wrapper
// ============================================================================

module gsb_sram_1r1w #(
    parameter  int WORDS = 128,
    parameter  int WIDTH = 64,
    localparam int AW    = (WORDS > 1) ? $clog2(WORDS) : 1
) (
    input  logic             clk,
    input  logic             ren,
    input  logic [   AW-1:0] raddr,
    output logic [WIDTH-1:0] rdata,
    input  logic             wen,
    input  logic [   AW-1:0] waddr,
    input  logic [WIDTH-1:0] wdata
);

`ifdef GSB_ASAP7_MACROS
  // --------------------------------------------------------------------------
  // Tiling onto fakeregfile_128x64
  // --------------------------------------------------------------------------
  // Sizes are padded up to whole tiles. Unused columns are written with zero.
  localparam int TILE_WORDS = 128;
  localparam int TILE_WIDTH = 64;
  localparam int TILE_AW = 7;
  localparam int ROWS = (WORDS + TILE_WORDS - 1) / TILE_WORDS;
  localparam int COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam int RW = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int PAD_WIDTH = COLS * TILE_WIDTH;

  logic [RW+TILE_AW-1:0] raddr_wide;
  logic [RW+TILE_AW-1:0] waddr_wide;
  logic [        RW-1:0] rrow;
  logic [        RW-1:0] wrow;
  logic [ PAD_WIDTH-1:0] wdata_wide;
  logic [ PAD_WIDTH-1:0] rdata_row  [ROWS];
  logic [        RW-1:0] rrow_q;

  assign raddr_wide = (RW + TILE_AW)'(raddr);
  assign waddr_wide = (RW + TILE_AW)'(waddr);
  assign rrow       = raddr_wide[RW+TILE_AW-1:TILE_AW];
  assign wrow       = waddr_wide[RW+TILE_AW-1:TILE_AW];
  assign wdata_wide = PAD_WIDTH'(wdata);

  for (genvar r = 0; r < ROWS; r++) begin : g_row
    for (genvar c = 0; c < COLS; c++) begin : g_col
      fakeregfile_128x64 u_tile (
          .rclk     (clk),
          .ren_in   (ren && (rrow == RW'(r))),
          .raddr_in (raddr_wide[TILE_AW-1:0]),
          .rdata_out(rdata_row[r][c*TILE_WIDTH+:TILE_WIDTH]),
          .wclk     (clk),
          .wen_in   (wen && (wrow == RW'(r))),
          .waddr_in (waddr_wide[TILE_AW-1:0]),
          .wdata_in (wdata_wide[c*TILE_WIDTH+:TILE_WIDTH]),
          .wmask_in ({TILE_WIDTH{1'b1}})
      );
    end
  end

  always_ff @(posedge clk) begin
    if (ren) begin
      rrow_q <= rrow;
    end
  end

  if (ROWS > 1) begin : g_row_mux
    assign rdata = rdata_row[rrow_q][WIDTH-1:0];
  end else begin : g_single_row
    logic unused_row;
    assign unused_row = ^rrow_q;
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
  // A read and a write of one address in the same cycle return the old data.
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
    if (wen) begin
      storage_q[waddr] <= wdata;
    end
    if (ren) begin
      rdata_q <= storage_q[raddr];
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
  a_read_address_in_range :
  assert property (@(posedge clk) ren |-> int'(raddr) < WORDS);

  a_write_address_in_range :
  assert property (@(posedge clk) wen |-> int'(waddr) < WORDS);
`endif

endmodule
