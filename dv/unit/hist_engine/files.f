rtl/pkg/gsb_pkg.sv
rtl/prim/gsb_sram_1r1w.sv
rtl/hist/gsb_hist_pkg.sv
rtl/hist/gsb_hist_map.sv
rtl/hist/gsb_hist_square.sv
rtl/hist/gsb_hist_bank_port.sv
rtl/hist/gsb_hist_bins.sv
rtl/hist/gsb_hist_stats.sv
rtl/hist/gsb_hist_scan.sv
rtl/hist/gsb_hist_regs.sv
rtl/hist/gsb_hist.sv
dv/unit/hist_engine/tb_hist_engine.sv
