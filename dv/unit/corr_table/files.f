-f dv/unit/corr_table/corr_env.f
dv/unit/corr_table/tb_corr_table.sv
