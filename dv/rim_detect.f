// ============================================================================
// rim_detect.f : interference input and detection unit testbench file list
// ============================================================================

dv/rim_unit/detect/tb_rim_detect.sv
