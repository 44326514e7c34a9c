# Unit constraints at 333 MHz

set clock_period 3000
create_clock -name clk -period $clock_period [get_ports clk]

# Clock uncertainty
# The units are laid out alone, and each port path assumes that the flop on
# the other side of the port sits at the same insertion delay. The subsystem's
# tree balances the units only to within some tens of picoseconds, so setup
# keeps 50 ps for that skew and for jitter, and hold keeps 20 ps for the skew.
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

# Port timing reference
# The port delays are taken from the clock pin of one flop of the unit, not
# from the clock port. In the subsystem the neighbouring units sit on the same
# clock tree, so the flops that drive and capture these ports see the same
# insertion delay as the unit's own flops, and the reference pin carries that
# latency at each corner once the tree is built.
set unit_flops [get_cells -hierarchical -filter "ref_name =~ DFF*"]
set reference_clock_pin [get_pins -of_objects [lindex $unit_flops 0] -filter "is_register_clock"]

# Port delays
# The maximum delays leave 70 percent of the cycle to the unit on each side.
# The minimum input delay is the clock-to-output time of a neighbouring flop,
# and the negative minimum output delay is the hold time of the flop it drives.
set data_inputs [all_inputs -no_clocks]
set_input_delay -max 900 -clock clk -reference_pin $reference_clock_pin $data_inputs
set_input_delay -min 50 -clock clk -reference_pin $reference_clock_pin $data_inputs
set_output_delay -max 900 -clock clk -reference_pin $reference_clock_pin [all_outputs]
set_output_delay -min -50 -clock clk -reference_pin $reference_clock_pin [all_outputs]

# Port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 3.0 [all_outputs]
