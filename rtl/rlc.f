// ============================================================================
// rlc.f : RTL file list of the calibration engine
// ============================================================================

rtl/lib/fw_fifo.sv
rtl/lib/fw_ram_sp.sv
rtl/rlc/fw_rlc_pkg.sv
rtl/rlc/fw_rlc_table.sv
rtl/rlc/fw_rlc_regs.sv
rtl/rlc/fw_rlc_play.sv
rtl/rlc/fw_rlc_learn_replay.sv
rtl/rlc/fw_rlc_learn_window.sv
rtl/rlc/fw_rlc_learn_update.sv
rtl/rlc/fw_rlc_learn.sv
rtl/rlc/fw_rlc_top.sv
