// ============================================================================
// gsb_pnr_port_rec_fifo.sv : layout top of the port record crossing FIFO
// ============================================================================

module gsb_pnr_port_rec_fifo
  import gsb_pkg::*;
#(
    parameter  gsb_cfg_t    CFG   = GSB_CFG_FULL,
    localparam int unsigned DEPTH = CFG.rec_cdc_depth,
    localparam int unsigned CW    = $clog2(DEPTH + 1)
) (
    // Port side
    input  logic               clk_port,
    input  logic               rst_port_n,
    input  logic               push,
    input  gsb_frec_t          wdata,
    output logic               full,
    output logic      [CW-1:0] wr_free,

    // Core side
    input  logic      clk_core,
    input  logic      rst_core_n,
    input  logic      pop,
    output logic      valid,
    output gsb_frec_t rdata
);

  /* verilator lint_off PINCONNECTEMPTY */  // unused fill level stays open, as in gsb_port
  gsb_async_fifo #(
      .T    (gsb_frec_t),
      .DEPTH(DEPTH)
  ) u_rec_fifo (
      .wclk    (clk_port),
      .wrst_n  (rst_port_n),
      .push    (push),
      .wdata   (wdata),
      .full    (full),
      .wr_free (wr_free),
      .rclk    (clk_core),
      .rrst_n  (rst_core_n),
      .pop     (pop),
      .valid   (valid),
      .rdata   (rdata),
      .rd_count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

endmodule
