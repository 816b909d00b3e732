# ============================================================================
# fw_rlc_play.sby : node reads and the stream to learning, two profiles
# ============================================================================

[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL --top fw_rlc_play -G NUM_PROFILES=2 fw_rlc_pkg.sv fw_rlc_play.sv fw_rlc_play_props.sv
prep -top fw_rlc_play

[files]
../rtl/rlc/fw_rlc_pkg.sv
../rtl/rlc/fw_rlc_play.sv
fw_rlc_play_props.sv
