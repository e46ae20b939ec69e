-f dv/unit/corr_table/corr_env.f
dv/layout/corr_layout/tb_corr_layout.sv
