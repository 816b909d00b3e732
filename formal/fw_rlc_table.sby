# ============================================================================
# fw_rlc_table.sby : node table read data, APB wait and clear, two profiles
# ============================================================================

[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL --top fw_rlc_table -G NUM_PROFILES=2 fw_rlc_pkg.sv fw_ram_sp.sv fw_rlc_table.sv fw_rlc_table_props.sv
prep -top fw_rlc_table

[files]
../rtl/rlc/fw_rlc_pkg.sv
../rtl/lib/fw_ram_sp.sv
../rtl/rlc/fw_rlc_table.sv
fw_rlc_table_props.sv
