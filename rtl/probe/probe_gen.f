// ============================================================================
// probe_gen.f : probe generator
// ============================================================================
rtl/probe/gsb_probe_gen_pkg.sv
rtl/probe/gsb_probe_gen_lane.sv
rtl/probe/gsb_probe_gen_regs.sv
rtl/probe/gsb_probe_gen.sv
