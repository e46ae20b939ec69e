rtl/prim/gsb_crc32.sv
dv/unit/prim_crc32/tb_prim_crc32.sv
