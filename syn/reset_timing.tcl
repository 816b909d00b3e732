# ============================================================================
# reset_timing.tcl : times the reset input once it is buffered
# ============================================================================

# Placement has buffered the reset net by now, so the exception that
# constraints.sdc sets on i_rst_n is taken back and the flow writes the result
# into the SDC of every later stage.
unset_path_exceptions -from [get_ports i_rst_n]
