// ============================================================================
// rim_regs.f : interference register unit testbench file list
// ============================================================================

dv/rim_unit/regs/tb_rim_regs.sv
