// ============================================================================
// chain.f : chain testbench file list
// ============================================================================

dv/models/fakeram7_256x32.sv
dv/chain/fw_chain_pkg.sv
dv/chain/fw_chain_link.sv
dv/chain/tb_chain.sv
