// ============================================================================
// rlc_cover.f : engine cover points for the coverage builds
// ============================================================================

dv/rlc/fw_rlc_cover.sv
