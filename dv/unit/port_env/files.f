+incdir+dv/unit/port_env
rtl/pkg/gsb_pkg.sv
rtl/prim/gsb_sync.sv
rtl/prim/gsb_reset_sync.sv
rtl/prim/gsb_fifo.sv
rtl/prim/gsb_async_fifo.sv
rtl/prim/gsb_sram_1r1w.sv
rtl/prim/gsb_ram_fifo.sv
rtl/prim/gsb_crc32.sv
dv/unit/port_env/gsb_time_replica.sv
rtl/port/gsb_port_rx_align.sv
rtl/port/gsb_port_rx_gen.sv
rtl/port/gsb_port_rx.sv
rtl/port/gsb_port_rx_admit.sv
rtl/port/gsb_port_tx.sv
rtl/port/gsb_port_asm.sv
rtl/port/gsb_port_regs.sv
rtl/port/gsb_port.sv
dv/unit/port_env/port_cls_model.sv
dv/unit/port_env/port_bench.sv
dv/unit/port_env/tb_port_env.sv
