// ============================================================================
// rlc_conv.f : calibration engine convergence testbench file list
// ============================================================================

+incdir+dv/rlc_conv
dv/models/fakeram7_256x32.sv
dv/rlc_conv/fw_tb_rlc_pkg.sv
dv/rlc_conv/fw_tb_pll.sv
dv/rlc_conv/fw_tb_rlc_meter.sv
dv/rlc_conv/fw_tb_apb.sv
dv/rlc_conv/tb_rlc_conv.sv
