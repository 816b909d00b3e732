// ============================================================================
// rim_store.f : interference store and mask unit testbench file list
// ============================================================================

+incdir+dv/rim_unit
dv/models/fakeregfile_128x64.sv
dv/rim_unit/store/tb_rim_store.sv
