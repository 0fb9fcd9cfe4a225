set clock_period 1875
set input_max 375
set input_min 40
set output_max 375
set output_min -40

create_clock -name clk -period $clock_period [get_ports clk]

# A unit's ports face registers of other units on the same clock tree, so
# port delays are taken from the clock arrival at one of its own registers.
# Without this, every input shows a hold violation of the full tree
# insertion delay once the clock is propagated.
set reference [lindex [all_registers -edge_triggered -clock_pins] 0]

set data_inputs [all_inputs -no_clocks]
set_input_delay -max $input_max -clock clk -reference_pin $reference $data_inputs
set_input_delay -min $input_min -clock clk -reference_pin $reference $data_inputs
set_output_delay -max $output_max -clock clk -reference_pin $reference [all_outputs]
set_output_delay -min $output_min -clock clk -reference_pin $reference [all_outputs]
