// ============================================================================
// probe_chk.f : probe checker
// ============================================================================
rtl/probe/gsb_probe_chk_pkg.sv
rtl/probe/gsb_probe_chk_counter.sv
rtl/probe/gsb_probe_chk_lane.sv
rtl/probe/gsb_probe_chk_seq.sv
rtl/probe/gsb_probe_chk_regs.sv
rtl/probe/gsb_probe_chk.sv
