+incdir+dv/unit/ctrl_env
rtl/pkg/gsb_pkg.sv
rtl/prim/gsb_fifo.sv
rtl/prim/gsb_rr_arbiter.sv
-f rtl/router/router.f
-f rtl/ctrl/ctrl.f
dv/unit/router_commit/tb_router_commit.sv
