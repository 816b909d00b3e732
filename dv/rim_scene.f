// ============================================================================
// rim_scene.f : interference block scene testbench file list
// ============================================================================

dv/models/fakeregfile_128x64.sv
dv/rlc_conv/fw_tb_apb.sv
dv/rim_scene/tb_rim_scene.sv
