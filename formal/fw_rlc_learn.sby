# ============================================================================
# fw_rlc_learn.sby : node replay order and ramps in flight, two profiles
# ============================================================================

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL --top fw_rlc_learn -G NUM_PROFILES=2 fw_rlc_pkg.sv fw_fifo.sv fw_rlc_learn_replay.sv fw_rlc_learn_window.sv fw_rlc_learn_update.sv fw_rlc_learn.sv fw_rlc_fifo_props.sv fw_rlc_learn_props.sv
prep -top fw_rlc_learn

[files]
../rtl/rlc/fw_rlc_pkg.sv
../rtl/lib/fw_fifo.sv
../rtl/rlc/fw_rlc_learn_replay.sv
../rtl/rlc/fw_rlc_learn_window.sv
../rtl/rlc/fw_rlc_learn_update.sv
../rtl/rlc/fw_rlc_learn.sv
fw_rlc_fifo_props.sv
fw_rlc_learn_props.sv
