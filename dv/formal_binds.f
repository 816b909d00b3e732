// ============================================================================
// formal_binds.f : property files bound into the top-level runs
// ============================================================================

formal/fw_fifo_props.sv
formal/fw_cfg_table_props.sv
formal/fw_cfg_props.sv
formal/fw_pwr_domain_props.sv
formal/fw_sched_walker_props.sv
