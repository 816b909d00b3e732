// ============================================================================
// csync.f : cascade synchronizer testbench file list
// ============================================================================

dv/models/fakeram7_256x32.sv
dv/chain/fw_chain_pkg.sv
dv/csync/tb_csync.sv
