create_clock -name clk -period 1876 [get_ports clk]

set unit_inputs [delete_from_list [all_inputs] [get_ports clk]]

# A unit is synthesized on its own with half the period outside each port, so that a
# combinational path through the ports of two units still fits one cycle.
set_input_delay -clock clk -max 938 $unit_inputs
set_input_delay -clock clk -min 50 $unit_inputs
set_output_delay -clock clk -max 938 [all_outputs]
set_output_delay -clock clk -min 50 [all_outputs]
