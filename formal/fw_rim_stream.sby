# ============================================================================
# fw_rim_stream.sby : block stream, drain and settings copies, DEPTH 16
# ============================================================================

[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL --top fw_rim_chain -G NUM_RX=2 -G DEPTH=16 -G DELAY=7 fw_rim_pkg.sv fw_rim_weights.sv fw_ram_2p.sv fw_rim_in.sv fw_rim_detect_lane.sv fw_rim_detect.sv fw_rim_store.sv fw_rim_mask.sv fw_rim_out.sv fw_rim_chain.sv fw_rim_store_props.sv fw_rim_stream_props.sv
cutpoint w:*u_lane.o_hit w:*u_lane.o_level
prep -top fw_rim_chain

[files]
../rtl/rim/fw_rim_pkg.sv
../rtl/rim/fw_rim_weights.sv
../rtl/lib/fw_ram_2p.sv
../rtl/rim/fw_rim_in.sv
../rtl/rim/fw_rim_detect_lane.sv
../rtl/rim/fw_rim_detect.sv
../rtl/rim/fw_rim_store.sv
../rtl/rim/fw_rim_mask.sv
../rtl/rim/fw_rim_out.sv
fw_rim_chain.sv
fw_rim_store_props.sv
fw_rim_stream_props.sv
