// ============================================================================
// cover.f : cover points for the coverage builds
// ============================================================================

dv/tb/fw_tb_cover.sv
