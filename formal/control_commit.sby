# ============================================================================
# control_commit.sby : commit atomicity through the register decode
# ============================================================================
# Every COMMIT write answered OKAY gives exactly one commit pulse, and one
# written while a commit is queued is answered SLVERR and dropped. No shadow
# write is on the register bus from the queueing of a commit until every
# accepted commit has its barrier, and each commit carries the map swap of the
# map writes before it, and no two commit pulses are back to back. No unit
# sees a request with address bit 0 or 1 set. The AXI4-Lite slave, the decode
# and the commit queue run from free bus inputs and free unit answers. Task
# prove is unbounded (k-induction). Task cover reaches a shadow write
# handshake in the cycle a commit is accepted, a second COMMIT write while one
# is queued and in its acceptance cycle, a held shadow write released, a map
# swap, a COMMIT write issued in the cycle of a commit pulse, and an unaligned
# shadow write answered SLVERR after a hold.
[tasks]
prove
cover

[options]
timeout 900
prove: mode prove
prove: depth 16
cover: mode cover
cover: depth 16

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS gsb_pkg.sv gsb_axil_slave.sv gsb_commit.sv gsb_irq.sv gsb_control.sv gsb_control_commit_fv.sv --top gsb_control_commit_fv
prep -top gsb_control_commit_fv

[files]
rtl/pkg/gsb_pkg.sv
rtl/ctrl/gsb_axil_slave.sv
rtl/ctrl/gsb_commit.sv
rtl/ctrl/gsb_irq.sv
rtl/ctrl/gsb_control.sv
formal/gsb_control_commit_fv.sv
