# ============================================================================
# fw_rim_store.sby : launch order, data and drain bound, DEPTH 16
# ============================================================================

[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL -D FW_RIM_STORE_ALONE --top fw_rim_store -G NUM_RX=2 -G DEPTH=16 -G DELAY=7 fw_rim_pkg.sv fw_ram_2p.sv fw_rim_store.sv fw_rim_store_props.sv
prep -top fw_rim_store

[files]
../rtl/rim/fw_rim_pkg.sv
../rtl/lib/fw_ram_2p.sv
../rtl/rim/fw_rim_store.sv
fw_rim_store_props.sv
