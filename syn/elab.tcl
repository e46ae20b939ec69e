# ============================================================================
# elab.tcl : read the design, fail on latches, loops and bad drivers
# ============================================================================
set top   $::env(ELAB_TOP)
set files $::env(ELAB_FILES)

yosys read_slang -DSYNTHESIS -DGSB_ASAP7_MACROS -f $files -f rtl/prim/macros.f --top $top
yosys hierarchy -check -top $top
yosys proc

# Latches left by proc mean an incompletely assigned always_comb
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr

yosys flatten
yosys check -assert
yosys stat -top $top
