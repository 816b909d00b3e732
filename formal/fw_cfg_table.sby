# ============================================================================
# fw_cfg_table.sby : table ownership, read data and engine bounds
# ============================================================================

[options]
mode prove
depth 14

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL --top fw_cfg_table -G TABLE_DEPTH=4 fw_pkg.sv fw_ram_sp.sv fw_cfg_table.sv fw_cfg_table_props.sv
prep -top fw_cfg_table

[files]
../rtl/fw_pkg.sv
../rtl/lib/fw_ram_sp.sv
../rtl/fw_cfg_table.sv
fw_cfg_table_props.sv
