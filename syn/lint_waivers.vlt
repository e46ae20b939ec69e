// ============================================================================
// lint_waivers.vlt : Verilator lint waivers with reasons
// ============================================================================
`verilator_config

// The disable iff of concurrent assertions samples the reset, which Verilator counts as a synchronous use of a reset net
lint_off -rule SYNCASYNCNET -file "*" -match "*rst*_n'"
// Same for resets that come out of a reset synchronizer, reported under its release flop
lint_off -rule SYNCASYNCNET -file "*gsb_reset_sync.sv" -match "*release_q'"
// Package constants are shared by every unit and not all are used by each build
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/gsb_pkg.sv"
