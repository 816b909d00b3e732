// ============================================================================
// rlc_formal_binds.f : property files bound into the engine's runs
// ============================================================================

formal/fw_fifo_props.sv
formal/fw_rlc_fifo_props.sv
formal/fw_rlc_table_props.sv
formal/fw_rlc_play_props.sv
formal/fw_rlc_learn_props.sv
