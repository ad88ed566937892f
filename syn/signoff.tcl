# =============================================================================
# signoff.tcl : slack per corner, routing state, area and macros
# =============================================================================
set summary_file $::env(REPORTS_DIR)/6_signoff.txt
set paths_file   $::env(REPORTS_DIR)/6_signoff_paths.txt

# Worst slack per corner
set summary [open $summary_file w]
foreach corner $::env(CORNERS) {
  puts $summary [format "setup %s %.1f" $corner [sta::worst_slack -max -corner $corner]]
  puts $summary [format "hold %s %.1f" $corner [sta::worst_slack -min -corner $corner]]
}
puts $summary "routed [expr {[design_is_routed] ? 1 : 0}]"

# Cell area, utilization and macros. Fill, decap and tap cells are left out,
# because the core is full of them after the fill step.
set block      [ord::get_db_block]
set dbu        [$block getDbUnitsPerMicron]
set cell_area  0.0
set macro_area 0.0
set macros     0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set type   [$master getType]
  if {$type eq "CORE_SPACER" || $type eq "CORE_WELLTAP" || [string match "ENDCAP*" $type]} {
    continue
  }
  set area [expr {double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  if {[$master isBlock]} {
    incr macros
    set macro_area [expr {$macro_area + $area}]
  } else {
    set cell_area [expr {$cell_area + $area}]
  }
}
set core      [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]
puts $summary [format "cell_area %.1f" $cell_area]
puts $summary [format "macro_area %.1f" $macro_area]
puts $summary [format "core_area %.1f" $core_area]
puts $summary [format "utilization %.1f" [expr {100.0 * ($cell_area + $macro_area) / $core_area}]]
puts $summary "macros $macros"
close $summary

# Worst endpoints per corner
file delete $paths_file
foreach corner $::env(CORNERS) {
  report_checks -path_delay max -scenes $corner -group_path_count 20 \
    -format end >> $paths_file
  report_checks -path_delay min -scenes $corner -group_path_count 20 \
    -format end >> $paths_file
}
