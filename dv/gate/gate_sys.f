// ============================================================================
// gate_sys.f : system testbench around the gate-level netlist
// ============================================================================
+define+GSB_NETLIST
rtl/pkg/gsb_pkg.sv
+incdir+dv/top/env
dv/top/env/gsb_tb_if.sv
dv/top/env/gsb_tb_pkg.sv
dv/top/env/gsb_regs_pkg.sv
dv/top/env/gsb_top_env_pkg.sv
dv/top/env/gsb_tb_harness.sv
dv/top/top_sys/tb_top_sys.sv
rtl/prim/sim/fakeram7_256x256.sv
rtl/prim/sim/fakeregfile_128x64.sv
