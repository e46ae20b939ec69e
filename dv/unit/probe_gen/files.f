rtl/pkg/gsb_pkg.sv
rtl/prim/gsb_prbs.sv
-f rtl/probe/probe_gen.f
dv/unit/probe_gen/tb_probe_gen.sv
