-f rtl/gsb.f
+incdir+dv/top/env
dv/top/env/gsb_tb_if.sv
dv/top/env/gsb_tb_pkg.sv
dv/top/env/gsb_regs_pkg.sv
dv/top/env/gsb_top_env_pkg.sv
dv/top/env/gsb_regmap.c
dv/top/env/gsb_tb_harness.sv
dv/top/top_full/tb_top_full.sv
