# ============================================================================
# rlc_5.eqy : fw_rlc_play against its mutant 5
# ============================================================================

[gold]
read_slang -D SYNTHESIS --top fw_rlc_play rtl/rlc/fw_rlc_pkg.sv rtl/rlc/fw_rlc_play.sv
prep -flatten -top fw_rlc_play

[gate]
read_slang -D SYNTHESIS --top fw_rlc_play rtl/rlc/fw_rlc_pkg.sv mutant/fw_rlc_play.sv
prep -flatten -top fw_rlc_play

# The mutated register and those that mask it share one partition
[match *]
gold-nomatch s3_learn_r
gate-nomatch s3_learn_r
gold-nomatch s3_valid_r
gate-nomatch s3_valid_r

[strategy pdr]
use sby
engine abc pdr
