# Register-to-register timing at 333 MHz, slow corner
# High-fanout nets are buffered with repair_design first, as the flow does
# before placement, so the enable of the unit does not hide the loop.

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

repair_design

# Find the state metric registers from the nets they drive
set metric_pins {}
foreach pin [get_pins -of_objects [get_nets metrics*] -filter "direction == output"] {
  lappend metric_pins [get_pins -of_objects [get_cells -of_objects $pin] -filter "direction == input && name == D"]
}
puts "State metric registers: [llength $metric_pins]"
if {[llength $metric_pins] == 0} {
  puts "Error: no state metric registers found"
  exit 1
}

puts "Worst path into the state metrics"
report_checks -from [all_registers -clock_pins] -to $metric_pins -path_delay max -fields {fanout cap slew} -digits 1
puts "Worst path of the unit"
report_checks -path_delay max -digits 1
