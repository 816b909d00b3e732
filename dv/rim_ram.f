// ============================================================================
// rim_ram.f : two-port RAM wrapper testbench file list
// ============================================================================

+incdir+dv/rim_unit
dv/models/fakeregfile_128x64.sv
dv/rim_unit/fw_ram_2p/tb_ram_2p.sv
