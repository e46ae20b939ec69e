rtl/prim/gsb_sram_1r1w.sv
rtl/prim/gsb_ram_fifo.sv
dv/unit/prim_ram_fifo/tb_prim_ram_fifo.sv
