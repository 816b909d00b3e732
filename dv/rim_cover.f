// ============================================================================
// rim_cover.f : interference block cover points for the coverage builds
// ============================================================================

dv/rim/fw_rim_cover.sv
