rtl/prim/gsb_sync.sv
rtl/prim/gsb_reset_sync.sv
rtl/prim/gsb_async_fifo.sv
dv/unit/prim_async_fifo/tb_prim_async_fifo.sv
