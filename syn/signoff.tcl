# =============================================================================
# signoff.tcl : slack per corner and routing state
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
close $summary

# Worst endpoints per corner
file delete $paths_file
foreach corner $::env(CORNERS) {
  report_checks -path_delay max -scenes $corner -group_path_count 20 \
    -format end >> $paths_file
  report_checks -path_delay min -scenes $corner -group_path_count 20 \
    -format end >> $paths_file
}
