# ============================================================================
# rlc_8.eqy : fw_rlc_play against its mutant 8
# ============================================================================

[gold]
read_slang -D SYNTHESIS --top fw_rlc_play rtl/rlc/fw_rlc_pkg.sv rtl/rlc/fw_rlc_play.sv
prep -flatten -top fw_rlc_play

[gate]
read_slang -D SYNTHESIS --top fw_rlc_play rtl/rlc/fw_rlc_pkg.sv mutant/fw_rlc_play.sv
prep -flatten -top fw_rlc_play

# The mutated register and those that mask it share one partition
[match *]
gold-nomatch s?_apply_r
gate-nomatch s?_apply_r
gold-nomatch s?_valid_r
gate-nomatch s?_valid_r
gold-nomatch out_*
gate-nomatch out_*
gold-nomatch table_sum*
gate-nomatch table_sum*
gold-nomatch corr_sum_word*
gate-nomatch corr_sum_word*

[strategy pdr]
use sby
engine abc pdr
