// ============================================================================
// fakeram7_64x256.sv : simulation model of the 64-word ASAP7 macro
// ============================================================================

module fakeram7_64x256 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  5:0] addr_in,
    input  logic [255:0] wd_in,
    output logic [255:0] rd_out
);

  localparam int WORDS = 64;

  logic [255:0] storage_q[WORDS];

  // A write cycle also reads the old word, and a cycle without enable leaves
  // the output inverted, so no wrapper can rely on held read data.
  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        storage_q[addr_in] <= wd_in;
      end
      rd_out <= storage_q[addr_in];
    end else begin
      rd_out <= ~rd_out;
    end
  end

endmodule
