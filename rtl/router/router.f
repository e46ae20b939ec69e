// ============================================================================
// router.f : sample router
// ============================================================================
rtl/router/gsb_router_pkg.sv
rtl/router/gsb_router_regs.sv
rtl/router/gsb_sample_router.sv
