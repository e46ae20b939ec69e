// ============================================================================
// tb_gate_dma.sv : DMA testbench enabled on its own
// ============================================================================

module tb_gate_dma;

  tb_top_dma u_dma (.enable(1'b1));

endmodule
