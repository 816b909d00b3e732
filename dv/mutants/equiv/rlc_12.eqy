# ============================================================================
# rlc_12.eqy : fw_rlc_learn against its mutant 12
# ============================================================================

[gold]
read_slang -D SYNTHESIS --top fw_rlc_learn rtl/lib/fw_fifo.sv rtl/rlc/fw_rlc_pkg.sv rtl/rlc/fw_rlc_learn_replay.sv rtl/rlc/fw_rlc_learn_window.sv rtl/rlc/fw_rlc_learn_update.sv rtl/rlc/fw_rlc_learn.sv
prep -flatten -top fw_rlc_learn
memory_map

[gate]
read_slang -D SYNTHESIS --top fw_rlc_learn rtl/lib/fw_fifo.sv rtl/rlc/fw_rlc_pkg.sv rtl/rlc/fw_rlc_learn_replay.sv rtl/rlc/fw_rlc_learn_window.sv mutant/fw_rlc_learn_update.sv rtl/rlc/fw_rlc_learn.sv
prep -flatten -top fw_rlc_learn
memory_map

# The mutated register and those that mask it share one partition
[match *]
gold-nomatch *acc_has_r
gate-nomatch *acc_has_r
gold-nomatch *in_win_r
gate-nomatch *in_win_r
gold-nomatch *in_window
gate-nomatch *in_window
gold-nomatch *restart
gate-nomatch *restart
gold-nomatch *used
gate-nomatch *used
gold-nomatch *close_r
gate-nomatch *close_r
gold-nomatch close
gate-nomatch close
gold-nomatch *i_close
gate-nomatch *i_close
gold-nomatch *o_close
gate-nomatch *o_close
gold-nomatch *end_r
gate-nomatch *end_r
gold-nomatch ramp_end
gate-nomatch ramp_end
gold-nomatch *i_end
gate-nomatch *i_end
gold-nomatch *o_end
gate-nomatch *o_end

[strategy pdr]
use sby
engine abc pdr
