// ============================================================================
// rim_regs.f : interference register unit testbench file list
// ============================================================================

+incdir+dv/rim_unit
dv/rim_unit/regs/tb_rim_regs.sv
