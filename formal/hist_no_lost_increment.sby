# ============================================================================
# hist_no_lost_increment.sby : no lost histogram increment
# ============================================================================
# No lost histogram increment through forwarding and a bank swap.
# Unbounded proof (PDR) at 2 banks x 2 words, 2-bit counts, 2-bit intervals.
[options]
timeout 2400
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -D SYNTHESIS gsb_sram_1r1w.sv gsb_hist_bank_port.sv gsb_hist_bins.sv gsb_hist_ghost.sv gsb_hist_ghost_fv.sv --top gsb_hist_ghost_fv
prep -top gsb_hist_ghost_fv

[files]
rtl/prim/gsb_sram_1r1w.sv
rtl/hist/gsb_hist_bank_port.sv
rtl/hist/gsb_hist_bins.sv
formal/gsb_hist_ghost.sv
formal/gsb_hist_ghost_fv.sv
