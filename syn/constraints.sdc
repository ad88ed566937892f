# =============================================================================
# constraints.sdc : clock and port timing, ASAP7 times in ps
# =============================================================================
set clock_period 3000
set setup_margin 60
set hold_margin  20
set input_max    600
set input_min    50
set output_max   600
set output_min   50
set port_load    2.0

# =============================================================================
# Clock
# =============================================================================
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty -setup $setup_margin [get_clocks clk]
set_clock_uncertainty -hold  $hold_margin  [get_clocks clk]

# =============================================================================
# Ports
# =============================================================================
set data_inputs [all_inputs -no_clocks]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load $port_load [all_outputs]

set_input_delay  -max $input_max  -clock clk $data_inputs
set_input_delay  -min $input_min  -clock clk $data_inputs
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]

# =============================================================================
# Resets
# =============================================================================
# Both resets are synchronous and reach every control register through one
# net. Synthesis leaves that net unbuffered for layout to build as a tree, so
# the reset ports are cut from timing until layout sets PKD_TIME_RESETS, which
# times them like any other input from floorplan to sign-off.
if {![info exists ::env(PKD_TIME_RESETS)]} {
  foreach reset_name {aresetn presetn} {
    set reset_port [get_ports -quiet $reset_name]
    if {[llength $reset_port] > 0} {
      set_false_path -from $reset_port
    }
  }
}
