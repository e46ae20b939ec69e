rtl/pkg/gsb_pkg.sv
rtl/prim/gsb_sram_1r1w.sv
-f rtl/hist/hist.f
dv/unit/hist_engine/tb_hist_engine.sv
dv/unit/hist_engine_full/tb_hist_engine_full.sv
