// ============================================================================
// rlc_int.f : sequencer and calibration engine testbench file list
// ============================================================================

+incdir+dv/rlc_conv
dv/models/fakeram7_256x32.sv
rtl/rlc/fw_rlc_pkg.sv
rtl/rlc/fw_rlc_table.sv
rtl/rlc/fw_rlc_regs.sv
rtl/rlc/fw_rlc_play.sv
rtl/rlc/fw_rlc_learn_replay.sv
rtl/rlc/fw_rlc_learn_window.sv
rtl/rlc/fw_rlc_learn_update.sv
rtl/rlc/fw_rlc_learn.sv
rtl/rlc/fw_rlc_top.sv
dv/rlc_conv/fw_tb_rlc_pkg.sv
dv/rlc_conv/fw_tb_pll.sv
dv/rlc_conv/fw_tb_rlc_meter.sv
dv/rlc_conv/fw_tb_apb.sv
dv/rlc_int/tb_rlc_int.sv
