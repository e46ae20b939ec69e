rtl/prim/gsb_sram_1rw.sv
rtl/prim/gsb_sram_1r1w.sv
dv/unit/prim_sram/tb_prim_sram.sv
