# Slow-corner timing of a synthesized build

set top $::env(STA_TOP)
set netlist $::env(STA_NETLIST)
set platform $::env(FLOW_HOME)/platforms/asap7
set lib_dir $platform/lib/NLDM

# Read the slow-corner cells and every fake macro
read_lef $platform/lef/asap7_tech_1x_201209.lef
read_lef $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef
foreach lef [lsort [glob $platform/lef/fakeram*.lef $platform/lef/fakeregfile*.lef]] {
  read_lef $lef
}
foreach name {
  AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz
  SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz
} {
  read_liberty $lib_dir/asap7sc7p5t_$name
}
foreach lib [lsort [glob $lib_dir/fakeram*.lib $lib_dir/fakeregfile*.lib]] {
  read_liberty $lib
}
puts "sta: reading $netlist"
read_verilog $netlist
link_design $top

# Constrain the ports as the layouts do
create_clock -name clk -period 3000 [get_ports clk]
set data_inputs [all_inputs -no_clocks]
set_input_delay -max 900 -clock clk $data_inputs
set_output_delay -max 900 -clock clk [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 3.0 [all_outputs]

# Skip recovery and removal checks
# The asynchronous resets are not yet buffered, so only data pins are timed.
set sta_recovery_removal_checks_enabled 0

# Bucket the registers and macros by unit
# The netlist is linked flat, because repair_design does not buffer the nets
# inside the modules of a hierarchical link. A unit is found from the instance
# names of the top and of the engine, and the first one on the path wins.
set unit_of_instance {
  u_csr csr u_in in u_sync sync u_ring ring u_sched ctl u_pi pi u_out out
  u_seq ctl u_bm bm u_xram pi u_siso siso u_llr llr
}
set endpoints [dict create]
foreach cell [concat [all_registers -cells] [get_cells -hierarchical -filter "is_memory"]] {
  set unit top
  foreach part [split [string map {"\\" ""} [get_full_name $cell]] "/"] {
    if { [dict exists $unit_of_instance $part] } {
      set unit [dict get $unit_of_instance $part]
      break
    }
  }
  dict lappend endpoints $unit $cell
}

# Buffer high-fanout nets before placement
# Gain-based buffering is used because plain repair_design inserts no
# buffers in a design without placement, which leaves nets with a fanout
# of several thousand on the worst paths.
set_dont_use [get_lib_cells {*/*x1p*_ASAP7* */*xp*_ASAP7* */SDF* */ICG*}]
puts "sta: repair_design"
repair_design -pre_placement -buffer_gain 4.0

# Report the worst path into each unit
# The paths are written through the redirect commands, because the >> form
# evaluates its arguments again and fails on the brackets of engine names.
file delete -force $::env(STA_OUT)/paths.txt
foreach unit [lsort [dict keys $endpoints]] {
  set pins [get_pins -of_objects [dict get $endpoints $unit] -filter "direction == input"]
  set paths [find_timing_paths -path_delay max -to $pins -group_path_count 1]
  if { [llength $paths] == 0 } {
    puts "unit: $unit no constrained path"
    continue
  }
  set path [lindex $paths 0]
  set slack [get_property $path slack]
  puts [format "unit: %-6s slack_ps %8.1f registers %7d endpoint %s" $unit $slack \
    [llength [dict get $endpoints $unit]] [get_full_name [get_property $path endpoint]]]
  sta::redirect_file_append_begin $::env(STA_OUT)/paths.txt
  report_checks -path_delay max -to $pins -digits 1 -fields {fanout cap slew}
  sta::redirect_file_end
}

# Report the worst path to the output ports and of the whole build
set paths [find_timing_paths -path_delay max -to [all_outputs] -group_path_count 1]
if { [llength $paths] > 0 } {
  puts [format "unit: %-6s slack_ps %8.1f" ports [get_property [lindex $paths 0] slack]]
}
set paths [find_timing_paths -path_delay max -group_path_count 1]
if { [llength $paths] == 0 } {
  puts "Error: no constrained path"
  exit 1
}
puts [format "build: worst_slack_ps %.1f" [get_property [lindex $paths 0] slack]]
sta::redirect_file_append_begin $::env(STA_OUT)/paths.txt
report_checks -path_delay max -digits 1 -fields {fanout cap slew}
sta::redirect_file_end
