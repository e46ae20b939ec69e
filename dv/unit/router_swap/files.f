+incdir+dv/unit/ctrl_env
rtl/pkg/gsb_pkg.sv
rtl/prim/gsb_fifo.sv
rtl/prim/gsb_rr_arbiter.sv
-f rtl/router/router.f
dv/unit/router_swap/tb_router_swap.sv
