// ============================================================================
// gsb_tb_io_pkg.sv : probe and record DMA testbench classes
// ============================================================================

package gsb_tb_io_pkg;

  import gsb_pkg::*;
  import gsb_tb_pkg::*;

  `include "gsb_axi_mem.sv"
  `include "gsb_xconnect.sv"
  `include "gsb_io_model.sv"
  `include "gsb_dma_model.sv"
  `include "gsb_io_coverage.sv"

endpackage
