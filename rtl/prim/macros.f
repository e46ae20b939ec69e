// ============================================================================
// macros.f : ASAP7 RAM macro blackboxes for synthesis
// ============================================================================
// Used with +define+GSB_ASAP7_MACROS next to prim.f. Simulation of the tiled
// build takes rtl/prim/sim/ instead.
rtl/prim/gsb_asap7_macros_bb.sv
