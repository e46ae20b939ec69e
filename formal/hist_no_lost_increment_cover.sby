# ============================================================================
# hist_no_lost_increment_cover.sby : reachability of the histogram check
# ============================================================================
# Reachability of the no-lost-increment check: a count of three compared
# and a forward from both in-flight stages at once, within 30 cycles.
[options]
timeout 2400
mode cover
depth 30

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS gsb_sram_1r1w.sv gsb_hist_bank_port.sv gsb_hist_bins.sv gsb_hist_ghost.sv gsb_hist_ghost_fv.sv --top gsb_hist_ghost_fv
prep -top gsb_hist_ghost_fv

[files]
rtl/prim/gsb_sram_1r1w.sv
rtl/hist/gsb_hist_bank_port.sv
rtl/hist/gsb_hist_bins.sv
formal/gsb_hist_ghost.sv
formal/gsb_hist_ghost_fv.sv
