+incdir+dv/unit/ctrl_env
rtl/pkg/gsb_pkg.sv
-f rtl/ctrl/ctrl.f
dv/unit/ctrl_regs/tb_ctrl_regs.sv
