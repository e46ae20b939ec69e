rtl/pkg/gsb_pkg.sv
rtl/prim/gsb_fifo.sv
rtl/prim/gsb_prbs.sv
-f rtl/probe/probe_chk.f
dv/unit/probe_chk/tb_probe_chk.sv
dv/unit/probe_chk_full/tb_probe_chk_full.sv
