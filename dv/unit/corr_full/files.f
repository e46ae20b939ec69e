-f dv/unit/corr_table/corr_env.f
dv/unit/corr_full/tb_corr_full.sv
