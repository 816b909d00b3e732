// ============================================================================
// rlc.f : calibration engine testbench file list
// ============================================================================

+incdir+dv/rlc
dv/models/fakeram7_256x32.sv
dv/rlc/fw_rlc_tb_pkg.sv
dv/rlc/tb_rlc.sv
