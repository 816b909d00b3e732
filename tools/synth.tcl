# ============================================================================
# synth.tcl : gatesyn synthesis of fw_rcs_top on ASAP7
# ============================================================================

# ============================================================================
# Settings from tools/flow.mk
# ============================================================================

proc setting {name} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    puts stderr "synth.tcl: $name is not set"
    exit 2
  }
  return $::env($name)
}

proc optional_setting {name} {
  if {![info exists ::env($name)]} {
    return ""
  }
  return $::env($name)
}

set top       [setting SYNTH_TOP]
set file_list [setting SYNTH_FILE_LIST]
set sdc_file  [setting SYNTH_SDC]
set libs      [setting SYNTH_LIBS]
set dont_use  [setting SYNTH_DONT_USE]
set defines   [setting SYNTH_DEFINES]
set out_dir   [setting SYNTH_OUT]
set threads   [setting SYNTH_THREADS]
set macro     [setting SYNTH_MACRO]
set params    [optional_setting SYNTH_PARAMS]
set stages    [optional_setting SYNTH_STAGES]

# ============================================================================
# Libraries
# ============================================================================

# The standard cells come first because the first library sets the units
foreach lib $libs {
  read_liberty $lib
}
set_dont_use $dont_use

# ============================================================================
# Design
# ============================================================================

set sources {}
set handle [open $file_list r]
foreach line [split [read $handle] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "#*" $line] || [string match "//*" $line]} {
    continue
  }
  lappend sources $line
}
close $handle

set define_args {}
foreach define $defines {
  lappend define_args -define $define
}

set param_args {}
foreach param $params {
  lappend param_args -parameter $param
}

read_rtl -top $top {*}$define_args {*}$param_args {*}$sources

set_design_rules -same_polarity
set_reset_inputs i_rst_n
set_thread_count $threads

read_sdc $sdc_file

# ============================================================================
# Build and reports
# ============================================================================

# The stages guide the equivalence check and leave the netlist unchanged
if {$stages ne ""} {
  synthesize -stages $stages
} else {
  synthesize
}

file mkdir $out_dir
write_netlist $out_dir/$top.v

report_results                           > $out_dir/results.rpt
report_cell_usage                        > $out_dir/cells.rpt
report_memories                          > $out_dir/memories.rpt
report_checks -path_count 20 -format end > $out_dir/endpoints.rpt
report_checks -path_count 5              > $out_dir/paths.rpt

# ============================================================================
# Summary
# ============================================================================

set macros    [llength [get_cells -filter "ref_name =~ $macro" *]]
set cells     [llength [get_cells *]]
set registers [expr {[llength [all_registers -edge_triggered]] - $macros}]
set slack     [worst_slack -max]
set total     [total_negative_slack -max]

set handle [open $out_dir/summary.txt w]
puts $handle [format "worst setup slack     %.1f ps" $slack]
puts $handle [format "total negative slack  %.1f ps" $total]
puts $handle [format "cells                 %d" $cells]
puts $handle [format "flops                 %d" $registers]
puts $handle [format "macros                %d" $macros]
close $handle
