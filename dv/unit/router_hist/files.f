+incdir+dv/unit/ctrl_env
rtl/pkg/gsb_pkg.sv
rtl/prim/gsb_fifo.sv
rtl/prim/gsb_rr_arbiter.sv
rtl/prim/gsb_sram_1r1w.sv
-f rtl/router/router.f
-f rtl/ctrl/ctrl.f
-f rtl/hist/hist.f
dv/unit/router_hist/tb_router_hist.sv
