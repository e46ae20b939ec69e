// ============================================================================
// tb_top_small.sv : reduced-size top level for every harness
// ============================================================================

module tb_top_small;

  import gsb_pkg::*;

  // Each harness holds its clocks and its test until it is enabled, so the
  // idle ones cost no simulation time and one build serves all three.
  string bench;
  bit    sys_enable;
  bit    probe_enable;
  bit    dma_enable;

  initial begin
    if (!$value$plusargs("bench=%s", bench)) bench = "top_sys";
    case (bench)
      "top_sys":   sys_enable = 1'b1;
      "top_probe": probe_enable = 1'b1;
      "top_dma":   dma_enable = 1'b1;
      default:     $fatal(1, "unknown bench %s", bench);
    endcase
  end

  gsb_tb_harness #(.CFG(GSB_CFG_SMALL)) u_harness (.enable(sys_enable));
  tb_top_probe u_probe (.enable(probe_enable));
  tb_top_dma u_dma (.enable(dma_enable));

endmodule
