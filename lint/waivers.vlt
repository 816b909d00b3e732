// ============================================================================
// waivers.vlt : Verilator lint waivers
// ============================================================================

`verilator_config

// ============================================================================
// Shared package
// ============================================================================

// The package holds the whole register map and the constants of both builds,
// and each build and unit reads only its own part of them.
lint_off -rule UNUSEDPARAM -file "*rtl/fw_pkg.sv"

// Phase codes wrap modulo 64, so phase_code keeps only the low six bits of
// its 6 x 6 product.
lint_off -rule UNUSEDSIGNAL -file "*rtl/fw_pkg.sv" -match "*'product'*"

// ============================================================================
// Wrappers
// ============================================================================

// The address range assertion of fw_ram_sp is constant where DEPTH fills the
// whole address range. It is kept because other depths need it.
lint_off -rule UNSIGNED -file "*rtl/lib/fw_ram_sp.sv" -match "*Comparison is constant*"

// ============================================================================
// Calibration engine package
// ============================================================================

// The package holds the limits and queue sizes of every unit of the engine,
// and each unit reads only its own part of them.
lint_off -rule UNUSEDPARAM -file "*rtl/rlc/fw_rlc_pkg.sv"

// ============================================================================
// Interference mitigation block package
// ============================================================================

// The package holds the limits, stage budget and register map of every unit
// of the block, and each unit reads only its own part of them.
lint_off -rule UNUSEDPARAM -file "*rtl/rim/fw_rim_pkg.sv"
