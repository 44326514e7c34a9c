# Setup timing at the slow corner

set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
foreach name {
  AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz
  SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz
} {
  read_liberty $lib_dir/asap7sc7p5t_$name
}
foreach lib [lsort [glob $lib_dir/fakeram*.lib $lib_dir/fakeregfile*.lib]] {
  read_liberty $lib
}
read_verilog $::env(STA_NETLIST)
link_design $::env(STA_TOP)

# Clock on clk, or a virtual clock for a purely combinational module
set clock_port [get_ports -quiet clk]
if {[llength $clock_port] != 0} {
  create_clock -name clk -period $::env(STA_PERIOD) $clock_port
} else {
  create_clock -name clk -period $::env(STA_PERIOD)
}

# Time data ports only
# Reset is left unconstrained, because it is unbuffered before placement.
set data_inputs [all_inputs]
foreach name {clk rst_n} {
  set data_inputs [delete_from_list $data_inputs [get_ports -quiet $name]]
}
set_input_delay 0 -clock clk $data_inputs
set_output_delay 0 -clock clk [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R $data_inputs
set_load 3.898 [all_outputs]

report_checks -path_delay max -format full_clock_expanded -digits 1
report_worst_slack -max -digits 1
