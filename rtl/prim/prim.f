// ============================================================================
// prim.f : primitives with behavioral RAMs
// ============================================================================
rtl/prim/gsb_sync.sv
rtl/prim/gsb_reset_sync.sv
rtl/prim/gsb_fifo.sv
rtl/prim/gsb_async_fifo.sv
rtl/prim/gsb_rr_arbiter.sv
rtl/prim/gsb_sram_1rw.sv
rtl/prim/gsb_sram_1r1w.sv
rtl/prim/gsb_ram_fifo.sv
rtl/prim/gsb_crc32.sv
rtl/prim/gsb_prbs.sv
