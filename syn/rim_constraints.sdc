# ============================================================================
# rim_constraints.sdc : timing constraints for fw_rim_top, ASAP7
# ============================================================================

current_design fw_rim_top

# ============================================================================
# Clock
# ============================================================================

set clk_period     1666.7
set in_delay_max   [expr {0.30 * $clk_period}]
set in_delay_min   40.0
set out_delay_max  [expr {0.30 * $clk_period}]
set out_delay_min  0.0

create_clock -name core_clock -period $clk_period [get_ports i_clk]

# Jitter of the PLL output that feeds i_clk
set_clock_uncertainty -setup 40.0 [get_clocks core_clock]
set_clock_uncertainty -hold  10.0 [get_clocks core_clock]

# ============================================================================
# Port environment
# ============================================================================

set data_inputs [delete_from_list [all_inputs] [get_ports i_clk]]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4.0 [all_outputs]

# ============================================================================
# Input and output delays
# ============================================================================

set_input_delay  -max $in_delay_max  -clock core_clock $data_inputs
set_input_delay  -min $in_delay_min  -clock core_clock $data_inputs
set_output_delay -max $out_delay_max -clock core_clock [all_outputs]
set_output_delay -min $out_delay_min -clock core_clock [all_outputs]

# ============================================================================
# Exceptions
# ============================================================================

# The synchronous reset fans out to every control flop, and that net has no
# buffers until placement repairs it. Reset is therefore left untimed here, and
# the layout flow's reset_timing.tcl takes this exception back before clock
# tree synthesis, from where on i_rst_n is timed like any data input.
set_false_path -from [get_ports i_rst_n]
