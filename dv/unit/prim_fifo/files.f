rtl/prim/gsb_fifo.sv
dv/unit/prim_fifo/tb_prim_fifo.sv
