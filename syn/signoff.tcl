# ============================================================================
# signoff.tcl : figures of the routed layout for sign-off
# ============================================================================

# The flow sources this file inside a procedure, so the summary file handle is
# kept in a global variable for the procedure below.

set block   [ord::get_db_block]
set dbu     [[ord::get_db_tech] getDbUnitsPerMicron]
set ::signoff_summary [open $::env(REPORTS_DIR)/signoff.txt w]

proc figure {name value} {
  puts $::signoff_summary [format "%-24s %s" $name $value]
}

# ============================================================================
# Cells and area
# ============================================================================

set cells      0
set sequential 0
set macros     0
set cell_area  0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set type   [$master getType]
  if {$type ne "CORE" && $type ne "BLOCK"} {
    continue
  }
  incr cells
  if {$type eq "BLOCK"} {
    incr macros
  } elseif {[$master isSequential]} {
    incr sequential
  }
  set cell_area [expr {$cell_area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}

set core      [$block getCoreArea]
set die       [$block getDieArea]
set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]
set die_area  [expr {double([$die dx]) * [$die dy] / $dbu / $dbu}]

figure cells         $cells
figure sequential    $sequential
figure macros        $macros
figure cell_area_um2 [format "%.1f" $cell_area]
figure core_area_um2 [format "%.1f" $core_area]
figure die_area_um2  [format "%.1f" $die_area]
figure utilization   [format "%.3f" [expr {$cell_area / $core_area}]]

# ============================================================================
# Routing
# ============================================================================

set signal_nets 0
foreach net [$block getNets] {
  if {![$net isSpecial] && [$net getSigType] ne "POWER" && [$net getSigType] ne "GROUND"} {
    incr signal_nets
  }
}
figure signal_nets $signal_nets
figure routed      [expr {[design_is_routed -verbose] ? "yes" : "no"}]

# The router lists each violation left after its last iteration in this file.
# A missing file, or text in it that names no violation, counts as unknown so
# that the target fails.
set drc_report $::env(REPORTS_DIR)/5_route_drc.rpt
set violations unknown
if {[file exists $drc_report]} {
  set handle [open $drc_report r]
  set text   [read $handle]
  close $handle
  set count [regexp -all -line {^\s*violation type} $text]
  if {$count > 0 || [string trim $text] eq ""} {
    set violations $count
  }
}
figure drc_violations $violations

# ============================================================================
# Timing
# ============================================================================

figure clock_period_ps [format "%.1f" [get_property [get_clocks core_clock] period]]

foreach corner $::env(CORNERS) {
  figure "setup_slack_[string tolower $corner]_ps" \
    [format "%.1f" [worst_slack -max -corner $corner]]
  figure "hold_slack_[string tolower $corner]_ps" \
    [format "%.1f" [worst_slack -min -corner $corner]]
}

close $::signoff_summary
