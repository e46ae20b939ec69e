rtl/pkg/gsb_pkg.sv
rtl/prim/gsb_fifo.sv
rtl/prim/gsb_rr_arbiter.sv
rtl/router/gsb_router_pkg.sv
rtl/router/gsb_router_regs.sv
rtl/router/gsb_sample_router.sv
rtl/ctrl/gsb_axil_slave.sv
rtl/ctrl/gsb_commit.sv
rtl/ctrl/gsb_irq.sv
rtl/ctrl/gsb_control.sv
dv/unit/router_commit/tb_router_commit.sv
