// The testbench sequence compiles to one coroutine of over 300,000 lines,
// which takes gcc half an hour at -O1, so this build is compiled at -O0
-CFLAGS -O0
-f dv/unit/corr_table/corr_env.f
dv/unit/corr_table/tb_corr_table.sv
