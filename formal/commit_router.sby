# ============================================================================
# commit_router.sby : commit atomicity in the sample router
# ============================================================================
# A sample of the watched generation is binned and sent to a ring only with
# the map and thresholds committed for that generation. Bounded at 16
# cycles, which holds reset, a map write, two commits and a sample through
# the four-stage pipeline. The cover task reports both checked outputs at
# step 11.
[tasks]
bmc
cover

[options]
timeout 2400
bmc: mode bmc
bmc: depth 16
cover: mode cover
cover: depth 16

[engines]
bmc: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS gsb_pkg.sv gsb_fifo.sv gsb_rr_arbiter.sv gsb_router_pkg.sv gsb_router_regs.sv gsb_sample_router.sv gsb_commit_router_fv.sv --top gsb_commit_router_fv
prep -top gsb_commit_router_fv

[files]
rtl/pkg/gsb_pkg.sv
rtl/prim/gsb_fifo.sv
rtl/prim/gsb_rr_arbiter.sv
rtl/router/gsb_router_pkg.sv
rtl/router/gsb_router_regs.sv
rtl/router/gsb_sample_router.sv
formal/gsb_commit_router_fv.sv
