// ============================================================================
// rim_int.f : sequencer and interference block testbench file list
// ============================================================================

dv/models/fakeram7_256x32.sv
dv/models/fakeregfile_128x64.sv
dv/rlc_conv/fw_tb_apb.sv
dv/rim_int/tb_rim_int.sv
