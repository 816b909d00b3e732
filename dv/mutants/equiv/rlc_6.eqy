# ============================================================================
# rlc_6.eqy : fw_rlc_top against its mutant 6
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
gold-nomatch *win_r
gate-nomatch *win_r
gold-nomatch *win_nxt
gate-nomatch *win_nxt
gold-nomatch *mark*
gate-nomatch *mark*
gold-nomatch *span*
gate-nomatch *span*
gold-nomatch *start_now
gate-nomatch *start_now
gold-nomatch *cont_now
gate-nomatch *cont_now
gold-nomatch *word_due*
gate-nomatch *word_due*
gold-nomatch *due_word*
gate-nomatch *due_word*
gold-nomatch u_learn.u_replay.u_words.*
gate-nomatch u_learn.u_replay.u_words.*
gold-nomatch u_learn.u_replay.word_*
gate-nomatch u_learn.u_replay.word_*
gold-nomatch *next_is_new
gate-nomatch *next_is_new
gold-nomatch *learned_r
gate-nomatch *learned_r
gold-nomatch *learn_start
gate-nomatch *learn_start
gold-nomatch *learn_upd
gate-nomatch *learn_upd
gold-nomatch u_play.s?_learn_r
gate-nomatch u_play.s?_learn_r
gold-nomatch u_play.s?_first_r
gate-nomatch u_play.s?_first_r
gold-nomatch u_play.s?_valid_r
gate-nomatch u_play.s?_valid_r
gold-nomatch u_play.word*
gate-nomatch u_play.word*
gold-nomatch *to_learn*
gate-nomatch *to_learn*
gold-nomatch *from_play*
gate-nomatch *from_play*

[strategy pdr]
use sby
engine abc pdr
