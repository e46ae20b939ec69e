// ============================================================================
// gsb.f : Grassbird-XLM design file list
// ============================================================================
rtl/pkg/gsb_pkg.sv
-f rtl/prim/prim.f
-f rtl/time/time.f
-f rtl/port/port.f
-f rtl/cls/cls.f
-f rtl/corr/corr.f
-f rtl/ctrl/ctrl.f
-f rtl/router/router.f
-f rtl/hist/hist.f
-f rtl/probe/probe_gen.f
-f rtl/probe/probe_chk.f
-f rtl/dma/dma.f
rtl/top/gsb_top.sv
