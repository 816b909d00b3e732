# ============================================================================
# fw_sched_walker.sby : descriptor handshake, chirp count and chirp times
# ============================================================================

[options]
mode prove
depth 14

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL --top fw_sched_walker -G NUM_TX=2 -G NUM_PROFILES=2 fw_pkg.sv fw_sched_walker.sv fw_sched_walker_props.sv
prep -top fw_sched_walker

[files]
../rtl/fw_pkg.sv
../rtl/fw_sched_walker.sv
fw_sched_walker_props.sv
