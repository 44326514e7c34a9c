# Sign-off report of one laid-out unit

source $::env(SCRIPTS_DIR)/load.tcl

# Time against the unit constraints of the source tree
# The copy is read instead of the SDC written by the flow, so that a layout
# made before a constraint change is signed off against the present one.
file copy -force $::env(SDC_FILE) $::env(RESULTS_DIR)/signoff.sdc
load_design 6_final.odb signoff.sdc

# Use the extracted parasitics at both corners
set spef $::env(RESULTS_DIR)/6_final.spef
if { ![file exists $spef] } {
  puts "Error: $spef is missing"
  exit 1
}
foreach corner $::env(CORNERS) {
  read_spef -corner $corner $spef
}
set_propagated_clock [all_clocks]

set block [ord::get_db_block]
set out [open $::env(REPORTS_DIR)/signoff.rpt w]

# Count signal nets without wires
set open_nets 0
set signal_nets 0
foreach net [$block getNets] {
  if { [$net getSigType] ne "SIGNAL" } {
    continue
  }
  set pins [expr { [llength [$net getITerms]] + [llength [$net getBTerms]] }]
  if { $pins < 2 } {
    continue
  }
  incr signal_nets
  if { [$net getWire] eq "NULL" } {
    incr open_nets
  }
}
puts $out "routing: signal_nets $signal_nets open_nets $open_nets"

# Report the worst slack at each corner
# The paths are sorted by slack because the list holds the worst path of each
# path group (clk and asynchronous), in group order otherwise.
foreach corner $::env(CORNERS) {
  set setup [get_property [lindex [find_timing_paths -path_delay max -corner $corner -sort_by_slack] 0] slack]
  set hold [get_property [lindex [find_timing_paths -path_delay min -corner $corner -sort_by_slack] 0] slack]
  # Print three decimals, so that a slack rounded to zero keeps its sign
  puts $out [format "timing: corner %s setup_ps %.3f hold_ps %.3f" $corner $setup $hold]
}

# Report the die, the cells and the macros
set die [$block getDieArea]
set die_area [expr { [$die dx] * [$die dy] / double([$block getDbUnitsPerMicron]) ** 2 }]
set cells 0
set cell_area 0.0
set macros {}
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { [$master isFiller] || [$master getType] eq "CORE_WELLTAP" } {
    continue
  }
  incr cells
  set cell_area [expr { $cell_area + [$master getWidth] * [$master getHeight] \
    / double([$block getDbUnitsPerMicron]) ** 2 }]
  if { [$master isBlock] } {
    dict incr macros [$master getName]
  }
}
puts $out [format "area: die_um2 %.1f cell_um2 %.1f cells %d" $die_area $cell_area $cells]
set macro_count 0
set macro_list {}
dict for {name count} $macros {
  incr macro_count $count
  lappend macro_list "${count}x$name"
}
puts $out "macros: count $macro_count types [join $macro_list ,]"

# Keep the worst paths for the reader
close $out
foreach corner $::env(CORNERS) {
  report_checks -path_delay max -corner $corner -digits 1 >> $::env(REPORTS_DIR)/signoff_paths.rpt
  report_checks -path_delay min -corner $corner -digits 1 >> $::env(REPORTS_DIR)/signoff_paths.rpt
}
puts "signoff: [exec cat $::env(REPORTS_DIR)/signoff.rpt]"
