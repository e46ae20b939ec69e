// ============================================================================
// ctrl.f : control unit, register decode and commit
// ============================================================================
rtl/ctrl/gsb_axil_slave.sv
rtl/ctrl/gsb_commit.sv
rtl/ctrl/gsb_irq.sv
rtl/ctrl/gsb_control.sv
