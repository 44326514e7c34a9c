# Register-to-register timing at 333 MHz, slow corner
# High-fanout nets are buffered with repair_design first, as the flow does
# before placement, so the enable of the unit does not hide the loop.
# Without -pre_placement the repair only resizes gates here, since no cell
# has a location yet.

set top $::env(ACS_TOP)
set out_dir $::env(ACS_OUT)
set lib_dir $::env(ACS_LIB_DIR)
set platform $::env(FLOW_HOME)/platforms/asap7

read_lef $platform/lef/asap7_tech_1x_201209.lef
read_lef $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef
foreach lib [lsort [glob $lib_dir/*.lib]] {
  read_liberty $lib
}
read_verilog $out_dir/netlist.v
link_design $top

create_clock -name clk -period 3000 [get_ports clk]
set data_inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay 0 -clock clk $data_inputs
set_output_delay 0 -clock clk [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R $data_inputs
set_load 3.898 [all_outputs]

repair_design -pre_placement

# Find the state metric registers from the nets they drive
set metric_pins {}
foreach pin [get_pins -of_objects [get_nets metrics*] -filter "direction == output"] {
  lappend metric_pins [get_pins -of_objects [get_cells -of_objects $pin] -filter "direction == input && name == D"]
}
set metric_pins [concat {*}$metric_pins]
puts "State metric registers: [llength $metric_pins]"
if {[llength $metric_pins] != $::env(ACS_METRIC_BITS)} {
  puts "Error: expected $::env(ACS_METRIC_BITS) state metric registers"
  exit 1
}
set metric_cells [get_cells -of_objects $metric_pins]

# Print the slack of the worst path between two sets, or fail without one
proc worst_slack {label args} {
  set paths [find_timing_paths -path_delay max {*}$args]
  if {[llength $paths] == 0} {
    puts "Error: no constrained path for $label"
    exit 1
  }
  puts [format "acs: %s %.1f" $label [get_property [lindex $paths 0] slack]]
}

puts "ACS loop, state metric register to state metric register"
report_checks -from $metric_cells -to $metric_pins -path_delay max -fields {fanout cap slew} -digits 1
puts "Worst path into the state metrics"
report_checks -to $metric_pins -path_delay max -digits 1
puts "Worst path of the unit"
report_checks -path_delay max -digits 1

worst_slack loop_slack_ps -from $metric_cells -to $metric_pins
worst_slack metric_slack_ps -to $metric_pins
worst_slack unit_slack_ps
