+incdir+dv/unit/port_env
rtl/pkg/gsb_pkg.sv
-f rtl/prim/prim.f
dv/unit/port_env/gsb_time_replica.sv
-f rtl/port/port.f
-f rtl/probe/probe_gen.f
dv/unit/probe_gen_tx/tb_probe_gen_tx.sv
dv/unit/probe_gen_port/tb_probe_gen_port.sv
