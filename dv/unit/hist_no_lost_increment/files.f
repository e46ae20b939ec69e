rtl/prim/gsb_sram_1r1w.sv
rtl/hist/gsb_hist_bank_port.sv
rtl/hist/gsb_hist_bins.sv
formal/gsb_hist_ghost.sv
dv/unit/hist_no_lost_increment/tb_hist_no_lost_increment.sv
