// ============================================================================
// port.f : port front end
// ============================================================================
rtl/port/gsb_port_rx_align.sv
rtl/port/gsb_port_rx_gen.sv
rtl/port/gsb_port_rx.sv
rtl/port/gsb_port_rx_admit.sv
rtl/port/gsb_port_tx.sv
rtl/port/gsb_port_asm.sv
rtl/port/gsb_port_regs.sv
rtl/port/gsb_port.sv
