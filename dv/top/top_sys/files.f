-f rtl/gsb.f
dv/top/env/gsb_tb_if.sv
dv/top/env/gsb_tb_pkg.sv
dv/top/top_sys/tb_top_sys.sv
