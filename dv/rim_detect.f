// ============================================================================
// rim_detect.f : interference input and detection unit testbench file list
// ============================================================================

+incdir+dv/rim_unit
dv/rim_unit/detect/tb_rim_detect.sv
