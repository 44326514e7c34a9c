# Unit constraints at 333 MHz

set clock_period 3000
create_clock -name clk -period $clock_period [get_ports clk]

# Port delays
# The maximum delays leave 70 percent of the cycle to the unit on each side.
# The minimum input delay is the clock-to-output time of a neighbouring flop,
# and the negative minimum output delay is the hold time of the flop it drives.
set data_inputs [all_inputs -no_clocks]
set_input_delay -max 900 -clock clk $data_inputs
set_input_delay -min 50 -clock clk $data_inputs
set_output_delay -max 900 -clock clk [all_outputs]
set_output_delay -min -50 -clock clk [all_outputs]

# Port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 3.0 [all_outputs]
