// ============================================================================
// fakeregfile_128x64.sv : simulation model of the ASAP7 1R1W macro
// ============================================================================

module fakeregfile_128x64 (
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 6:0] raddr_in,
    output logic [63:0] rdata_out,
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 6:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);

  localparam int WORDS = 128;

  logic [63:0] storage_q[WORDS];

  // Write with per-bit mask
  always_ff @(posedge wclk) begin
    if (wen_in) begin
      storage_q[waddr_in] <= (storage_q[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // A read of the address written in the same edge returns the old word. A
  // cycle without read enable leaves the output inverted.
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= storage_q[raddr_in];
    end else begin
      rdata_out <= ~rdata_out;
    end
  end

endmodule
