+incdir+dv/unit/ctrl_env
rtl/pkg/gsb_pkg.sv
-f rtl/ctrl/ctrl.f
dv/unit/ctrl_mut_latency_saturate/tb_ctrl_mut_latency_saturate.sv
