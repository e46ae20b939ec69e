-CFLAGS -I../../../../sw
+incdir+dv/unit/reg_names
dv/top/env/gsb_regs_pkg.sv
dv/unit/reg_names/tb_reg_names.sv
dv/unit/reg_names/reg_names.c
