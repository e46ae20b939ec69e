rtl/pkg/gsb_pkg.sv
dv/top/env/gsb_tb_if.sv
dv/top/env/gsb_tb_pkg.sv
dv/top/top_env/tb_top_env.sv
