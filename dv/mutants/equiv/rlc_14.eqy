# ============================================================================
# rlc_14.eqy : fw_rlc_regs against its mutant 14
# ============================================================================

[gold]
read_slang -D SYNTHESIS --top fw_rlc_regs rtl/rlc/fw_rlc_pkg.sv rtl/rlc/fw_rlc_regs.sv
prep -flatten -top fw_rlc_regs

[gate]
read_slang -D SYNTHESIS --top fw_rlc_regs rtl/rlc/fw_rlc_pkg.sv mutant/fw_rlc_regs.sv
prep -flatten -top fw_rlc_regs

# The mutated register and those that mask it share one partition
[match *]
gold-nomatch clear_cmd_r
gate-nomatch clear_cmd_r
gold-nomatch access_error
gate-nomatch access_error
gold-nomatch state_r
gate-nomatch state_r

[strategy pdr]
use sby
engine abc pdr
