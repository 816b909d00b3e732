// ============================================================================
// rim_formal_binds.f : property files bound into the interference benches
// ============================================================================

formal/fw_rim_store_props.sv
formal/fw_rim_stream_props.sv
