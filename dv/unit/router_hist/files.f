rtl/pkg/gsb_pkg.sv
rtl/prim/gsb_fifo.sv
rtl/prim/gsb_rr_arbiter.sv
rtl/prim/gsb_sram_1r1w.sv
rtl/router/gsb_router_pkg.sv
rtl/router/gsb_router_regs.sv
rtl/router/gsb_sample_router.sv
rtl/ctrl/gsb_axil_slave.sv
rtl/ctrl/gsb_commit.sv
rtl/ctrl/gsb_irq.sv
rtl/ctrl/gsb_control.sv
rtl/hist/gsb_hist_pkg.sv
rtl/hist/gsb_hist_map.sv
rtl/hist/gsb_hist_square.sv
rtl/hist/gsb_hist_bank_port.sv
rtl/hist/gsb_hist_bins.sv
rtl/hist/gsb_hist_stats.sv
rtl/hist/gsb_hist_scan.sv
rtl/hist/gsb_hist_regs.sv
rtl/hist/gsb_hist.sv
dv/unit/router_hist/tb_router_hist.sv
