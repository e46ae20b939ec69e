-f rtl/gsb.f
+incdir+dv/top/env
dv/top/env/gsb_tb_if.sv
dv/top/env/gsb_io_if.sv
dv/top/env/gsb_tb_pkg.sv
dv/top/env/gsb_tb_io_pkg.sv
dv/top/top_probe/tb_top_probe.sv
