rtl/pkg/gsb_pkg.sv
rtl/prim/gsb_fifo.sv
rtl/prim/gsb_rr_arbiter.sv
rtl/prim/gsb_sram_1r1w.sv
rtl/time/gsb_time_add.sv
-f rtl/dma/dma.f
dv/unit/dma/tb_dma.sv
