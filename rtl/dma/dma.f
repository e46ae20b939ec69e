// ============================================================================
// dma.f : record DMA
// ============================================================================
rtl/dma/gsb_dma_pkg.sv
rtl/dma/gsb_dma_format.sv
rtl/dma/gsb_dma_ring.sv
rtl/dma/gsb_dma_write.sv
rtl/dma/gsb_dma_regs.sv
rtl/dma/gsb_dma.sv
