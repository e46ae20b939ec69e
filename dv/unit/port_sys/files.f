rtl/pkg/gsb_pkg.sv
rtl/prim/gsb_sync.sv
rtl/prim/gsb_reset_sync.sv
rtl/prim/gsb_fifo.sv
rtl/prim/gsb_async_fifo.sv
rtl/prim/gsb_sram_1r1w.sv
rtl/prim/gsb_ram_fifo.sv
rtl/prim/gsb_crc32.sv
rtl/time/gsb_time_add.sv
rtl/time/gsb_time_counter.sv
rtl/time/gsb_time_port.sv
rtl/time/gsb_time_pps.sv
rtl/time/gsb_time_base_adjust.sv
rtl/time/gsb_time_base.sv
rtl/time/gsb_time_replica.sv
rtl/port/gsb_port_rx_align.sv
rtl/port/gsb_port_rx_gen.sv
rtl/port/gsb_port_rx.sv
rtl/port/gsb_port_rx_admit.sv
rtl/port/gsb_port_tx.sv
rtl/port/gsb_port_asm.sv
rtl/port/gsb_port_regs.sv
rtl/port/gsb_port.sv
dv/unit/port_env/port_cls_model.sv
dv/unit/port_sys/tb_port_sys.sv
