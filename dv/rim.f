// ============================================================================
// rim.f : interference block testbench file list
// ============================================================================

+incdir+dv/rim
dv/models/fakeregfile_128x64.sv
dv/rim/fw_rim_tb_pkg.sv
dv/rim/tb_rim.sv
