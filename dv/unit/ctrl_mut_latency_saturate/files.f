rtl/pkg/gsb_pkg.sv
rtl/ctrl/gsb_axil_slave.sv
rtl/ctrl/gsb_commit.sv
rtl/ctrl/gsb_irq.sv
rtl/ctrl/gsb_control.sv
dv/unit/ctrl_mut_latency_saturate/tb_ctrl_mut_latency_saturate.sv
