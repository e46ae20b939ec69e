# ============================================================================
# commit_ctrl.sby : commit atomicity in the control unit
# ============================================================================
# A commit never overwrites the settings slot of a generation with items in
# flight, and the drain floor only passes drained generations. Task prove is
# unbounded (k-induction), and task cover shows that the checked states are
# reachable.
[tasks]
prove
cover

[options]
timeout 2400
prove: mode prove
prove: depth 12
cover: mode cover
cover: depth 16

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS gsb_pkg.sv gsb_commit.sv gsb_commit_ctrl_fv.sv --top gsb_commit_ctrl_fv
prep -top gsb_commit_ctrl_fv

[files]
rtl/pkg/gsb_pkg.sv
rtl/ctrl/gsb_commit.sv
formal/gsb_commit_ctrl_fv.sv
