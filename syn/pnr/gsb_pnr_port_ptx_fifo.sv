// ============================================================================
// gsb_pnr_port_ptx_fifo.sv : layout top of the port probe transmit FIFO
// ============================================================================

module gsb_pnr_port_ptx_fifo
  import gsb_pkg::*;
#(
    parameter  gsb_cfg_t    CFG   = GSB_CFG_FULL,
    localparam int unsigned DEPTH = CFG.ptx_fifo_depth,
    localparam int unsigned CW    = $clog2(DEPTH + 1)
) (
    // Core side
    input  logic          clk_core,
    input  logic          rst_core_n,
    input  logic          push,
    input  gsb_ptx_word_t wdata,
    output logic          full,

    // Port side
    input  logic                   clk_port,
    input  logic                   rst_port_n,
    input  logic                   pop,
    output logic                   valid,
    output gsb_ptx_word_t          rdata,
    output logic          [CW-1:0] rd_count
);

  /* verilator lint_off PINCONNECTEMPTY */  // unused fill level stays open, as in gsb_port
  gsb_async_fifo #(
      .T    (gsb_ptx_word_t),
      .DEPTH(DEPTH)
  ) u_ptx_fifo (
      .wclk    (clk_core),
      .wrst_n  (rst_core_n),
      .push    (push),
      .wdata   (wdata),
      .full    (full),
      .wr_free (),
      .rclk    (clk_port),
      .rrst_n  (rst_port_n),
      .pop     (pop),
      .valid   (valid),
      .rdata   (rdata),
      .rd_count(rd_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

endmodule
