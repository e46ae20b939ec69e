-f dv/unit/corr_table/corr_env.f
dv/unit/corr_mut_merge_wait/tb_corr_mut_merge_wait.sv
