// ============================================================================
// time.f : time base and port time replica
// ============================================================================
rtl/time/gsb_time_add.sv
rtl/time/gsb_time_counter.sv
rtl/time/gsb_time_port.sv
rtl/time/gsb_time_pps.sv
rtl/time/gsb_time_base_adjust.sv
rtl/time/gsb_time_base.sv
rtl/time/gsb_time_replica.sv
