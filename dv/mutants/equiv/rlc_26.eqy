# ============================================================================
# rlc_26.eqy : fw_rlc_learn_update against its mutant 26
# ============================================================================

[gold]
read_slang -D SYNTHESIS --top fw_rlc_learn_update rtl/rlc/fw_rlc_pkg.sv rtl/rlc/fw_rlc_learn_update.sv
prep -top fw_rlc_learn_update

[gate]
read_slang -D SYNTHESIS --top fw_rlc_learn_update rtl/rlc/fw_rlc_pkg.sv mutant/fw_rlc_learn_update.sv
prep -top fw_rlc_learn_update

[strategy pdr]
use sby
engine abc pdr
