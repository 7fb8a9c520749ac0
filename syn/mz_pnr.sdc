# Musanze-EC layout constraints

# Clock at 96 MHz
create_clock -name clk_i -period 10.417 [get_ports clk_i]
set_clock_uncertainty -setup 0.30 [get_clocks clk_i]
set_clock_uncertainty -hold 0.10 [get_clocks clk_i]
set_clock_transition 0.15 [get_clocks clk_i]

# Group the ports. The reset stays among the inputs, so its recovery and
# removal checks are timed once the flow has buffered its tree.
set data_inputs [all_inputs -no_clocks]
set data_outputs [all_outputs]

# Budget the inputs: 3.0 ns of logic outside at most, 0.3 ns at least
set_input_delay -clock clk_i -max 3.0 $data_inputs
set_input_delay -clock clk_i -min 0.3 $data_inputs

# Budget the outputs: 3.0 ns setup and 0.3 ns hold of the receiving register
set_output_delay -clock clk_i -max 3.0 $data_outputs
set_output_delay -clock clk_i -min -0.3 $data_outputs

# Drive and load the ports
set_driving_cell -lib_cell sg13g2_buf_4 -pin X $data_inputs
set_load 0.02 $data_outputs
