# =============================================================================
# synth.tcl : gatesyn synthesis of one design to ASAP7 cells
# =============================================================================
# Words: TOP LANES RESETS KEEP FILE_LIST SDC OUT_DIR THREADS LIB..
lassign $argv top lanes reset_ports keep_modules file_list sdc out_dir threads
set libs [lrange $argv 8 end]

# =============================================================================
# Libraries
# =============================================================================
read_liberty $libs
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set_tie_cells -high {TIEHIx1_ASAP7_75t_R H} -low {TIELOx1_ASAP7_75t_R L} -per_port
set_thread_count $threads

# =============================================================================
# Sources
# =============================================================================
set list_dir [file dirname [file normalize $file_list]]
set sources {}
set includes {}
set handle [open $file_list r]
foreach line [split [read $handle] "\n"] {
  set line [string trim [regsub {//.*$} $line ""]]
  if {$line eq "" || [string match "#*" $line]} {
    continue
  }
  if {[regexp {^\+incdir\+(.*)$} $line -> dir]} {
    lappend includes [file join $list_dir $dir]
  } else {
    lappend sources [file join $list_dir $line]
  }
}
close $handle

set read_options [list -top $top -define PKD_RAM_MACROS=1 -ignore_assertions]
foreach dir $includes {
  lappend read_options -include $dir
}
if {$lanes ne "-"} {
  lappend read_options -parameter LANES=$lanes
}
read_rtl {*}$read_options $sources

# =============================================================================
# Design rules
# =============================================================================
# Registers keep the polarity of the source so the equivalence check can pair
# them, and synchronous resets get gates where the cells would hold an unknown
# value, so the netlist leaves reset from X in a four-state simulation.
set_design_rules -same_polarity
set_reset_gates -where_needed
set_reset_inputs [split $reset_ports ,]

# Repeated leaf modules are built once, to bound the memory of a build. The
# last letter of each name is a wildcard, because a plain name that the block
# does not hold is an error.
if {$keep_modules ne "-"} {
  set keep_patterns {}
  foreach name [split $keep_modules ,] {
    lappend keep_patterns "[string range $name 0 end-1]?"
  }
  set_keep_hierarchy -ports $keep_patterns
}

# =============================================================================
# Build
# =============================================================================
read_sdc $sdc
synthesize -stages $out_dir/stages

# =============================================================================
# Reports and netlist
# =============================================================================
report_results > $out_dir/results.txt
report_cell_usage > $out_dir/cells.txt
report_estimate -path_count 4 > $out_dir/estimate.txt
report_checks -path_count 400 -format end > $out_dir/endpoints.txt
report_checks -path_count 10000000 -slack_max 0 -format end > $out_dir/failing.txt
report_checks -path_count 5 > $out_dir/paths.txt
report_memories > $out_dir/memories.txt
write_netlist $out_dir/$top.v

# =============================================================================
# Memory
# =============================================================================
# Peak virtual and resident size of this process and its address-space cap
# (the ulimit -v of the build), in kB. "?" marks a figure not found.
lassign {? ? ?} vm_peak vm_hwm cap
set handle [open /proc/self/status r]
set status [read $handle]
close $handle
regexp -line {^VmPeak:\s+(\d+) kB$} $status -> vm_peak
regexp -line {^VmHWM:\s+(\d+) kB$} $status -> vm_hwm
set handle [open /proc/self/limits r]
set limits [read $handle]
close $handle
# The soft limit, in bytes, or "unlimited"
regexp -line {^Max address space\s+(\d+|unlimited)\s} $limits -> cap
if {[string is digit -strict $cap]} {
  set cap [expr {$cap / 1024}]
}
set handle [open $out_dir/memory.txt w]
puts $handle "peak virtual kB $vm_peak\npeak resident kB $vm_hwm\ncap kB $cap"
close $handle
