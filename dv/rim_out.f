// ============================================================================
// rim_out.f : interference output unit testbench file list
// ============================================================================

+incdir+dv/rim_unit
dv/rim_unit/fw_rim_out/tb_rim_out.sv
