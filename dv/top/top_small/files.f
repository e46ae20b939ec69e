+define+GSB_SHARED_DUT
-f rtl/gsb.f
+incdir+dv/top/env
dv/top/env/gsb_tb_if.sv
dv/top/env/gsb_io_if.sv
dv/top/env/gsb_tb_pkg.sv
dv/top/env/gsb_tb_io_pkg.sv
dv/top/env/gsb_regs_pkg.sv
dv/top/env/gsb_top_env_pkg.sv
dv/top/env/gsb_regmap.c
dv/top/env/gsb_tb_harness.sv
dv/top/top_sys/tb_top_sys.sv
dv/top/top_probe/tb_top_probe.sv
dv/top/top_dma/tb_top_dma.sv
dv/top/top_small/tb_top_small.sv
