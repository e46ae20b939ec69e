+define+GSB_ASAP7_MACROS
rtl/prim/sim/fakeram7_64x256.sv
rtl/prim/sim/fakeram7_256x256.sv
rtl/prim/sim/fakeregfile_128x64.sv
rtl/prim/gsb_sram_1rw.sv
rtl/prim/gsb_sram_1r1w.sv
dv/unit/prim_sram/tb_prim_sram.sv
dv/unit/prim_sram_tiled/tb_prim_sram_tiled.sv
