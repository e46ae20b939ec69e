rtl/pkg/gsb_pkg.sv
rtl/prim/gsb_sync.sv
rtl/time/gsb_time_add.sv
rtl/time/gsb_time_counter.sv
rtl/time/gsb_time_port.sv
rtl/time/gsb_time_pps.sv
rtl/time/gsb_time_base_adjust.sv
rtl/time/gsb_time_base.sv
rtl/time/gsb_time_replica.sv
dv/unit/time_base/tb_time_base.sv
