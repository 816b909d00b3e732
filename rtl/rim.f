// ============================================================================
// rim.f : RTL file list of the interference mitigation block
// ============================================================================

rtl/lib/fw_ram_2p.sv
rtl/rim/fw_rim_pkg.sv
rtl/rim/fw_rim_weights.sv
rtl/rim/fw_rim_regs.sv
rtl/rim/fw_rim_in.sv
rtl/rim/fw_rim_detect_lane.sv
rtl/rim/fw_rim_detect.sv
rtl/rim/fw_rim_store.sv
rtl/rim/fw_rim_mask.sv
rtl/rim/fw_rim_out.sv
rtl/rim/fw_rim_top.sv
