// ============================================================================
// prim_elab.f : primitives wrapper for elaboration
// ============================================================================
-f rtl/prim/prim.f
syn/gsb_prim_elab.sv
