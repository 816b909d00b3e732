# ============================================================================
# fw_rim_stream.sby : block stream, drain and settings copies, DEPTH 16
# ============================================================================

# The gap16 task is a bounded run by hand, expected to fail f_take_clear
[tasks]
prove : default
gap16

[options]
prove: mode prove
prove: depth 6
gap16: mode bmc
gap16: depth 40

[engines]
prove: smtbmc yices
gap16: abc bmc3

[script]
prove: read_slang -D SYNTHESIS -D FORMAL --top fw_rim_top -G NUM_RX=2 -G DEPTH=16 -G DELAY=7 -G APPLY_GAP=32 fw_rim_pkg.sv fw_rim_weights.sv fw_ram_2p.sv fw_rim_regs.sv fw_rim_in.sv fw_rim_detect_lane.sv fw_rim_detect.sv fw_rim_store.sv fw_rim_mask.sv fw_rim_out.sv fw_rim_top.sv fw_rim_store_props.sv fw_rim_stream_props.sv
gap16: read_slang -D SYNTHESIS -D FORMAL --top fw_rim_top -G NUM_RX=2 -G DEPTH=16 -G DELAY=7 -G APPLY_GAP=16 fw_rim_pkg.sv fw_rim_weights.sv fw_ram_2p.sv fw_rim_regs.sv fw_rim_in.sv fw_rim_detect_lane.sv fw_rim_detect.sv fw_rim_store.sv fw_rim_mask.sv fw_rim_out.sv fw_rim_top.sv fw_rim_store_props.sv fw_rim_stream_props.sv
cutpoint w:*u_lane.o_hit w:*u_lane.o_level
prep -top fw_rim_top

[files]
../rtl/rim/fw_rim_pkg.sv
../rtl/rim/fw_rim_weights.sv
../rtl/lib/fw_ram_2p.sv
../rtl/rim/fw_rim_regs.sv
../rtl/rim/fw_rim_in.sv
../rtl/rim/fw_rim_detect_lane.sv
../rtl/rim/fw_rim_detect.sv
../rtl/rim/fw_rim_store.sv
../rtl/rim/fw_rim_mask.sv
../rtl/rim/fw_rim_out.sv
../rtl/rim/fw_rim_top.sv
fw_rim_store_props.sv
fw_rim_stream_props.sv
