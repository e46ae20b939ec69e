rtl/pkg/gsb_pkg.sv
rtl/prim/gsb_fifo.sv
rtl/prim/gsb_rr_arbiter.sv
rtl/router/gsb_router_pkg.sv
rtl/router/gsb_router_regs.sv
rtl/router/gsb_sample_router.sv
dv/unit/router_merge/tb_router_merge.sv
