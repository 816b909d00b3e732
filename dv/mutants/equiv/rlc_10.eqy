# ============================================================================
# rlc_10.eqy : fw_rlc_top against its mutant 10
# ============================================================================

# The RAM macro is left a black box, so the proof holds for any table contents
[gold]
read_slang -D SYNTHESIS --top fw_rlc_top dv/mutants/equiv/fakeram7_256x32_box.sv rtl/lib/fw_fifo.sv rtl/lib/fw_ram_sp.sv rtl/rlc/fw_rlc_pkg.sv rtl/rlc/fw_rlc_table.sv rtl/rlc/fw_rlc_regs.sv rtl/rlc/fw_rlc_play.sv rtl/rlc/fw_rlc_learn_replay.sv rtl/rlc/fw_rlc_learn_window.sv rtl/rlc/fw_rlc_learn_update.sv rtl/rlc/fw_rlc_learn.sv rtl/rlc/fw_rlc_top.sv
prep -flatten -top fw_rlc_top
memory_map

[gate]
read_slang -D SYNTHESIS --top fw_rlc_top dv/mutants/equiv/fakeram7_256x32_box.sv rtl/lib/fw_fifo.sv rtl/lib/fw_ram_sp.sv rtl/rlc/fw_rlc_pkg.sv rtl/rlc/fw_rlc_table.sv rtl/rlc/fw_rlc_regs.sv rtl/rlc/fw_rlc_play.sv mutant/fw_rlc_learn_replay.sv rtl/rlc/fw_rlc_learn_window.sv rtl/rlc/fw_rlc_learn_update.sv rtl/rlc/fw_rlc_learn.sv rtl/rlc/fw_rlc_top.sv
prep -flatten -top fw_rlc_top
memory_map

# The mutated register and those that mask it share one partition
[match *]
gold-nomatch *no_wait_r
gate-nomatch *no_wait_r
gold-nomatch u_play.word_r
gate-nomatch u_play.word_r
gold-nomatch *to_learn*
gate-nomatch *to_learn*
gold-nomatch *from_play*
gate-nomatch *from_play*
gold-nomatch *i_word
gate-nomatch *i_word
gold-nomatch u_learn.u_replay.u_words.i_push
gate-nomatch u_learn.u_replay.u_words.i_push

[strategy pdr]
use sby
engine abc pdr
