create_clock -name clk -period 1876 [get_ports clk]

set lane_inputs [delete_from_list [all_inputs] [get_ports clk]]

# Operands and their residues arrive through the array's source select, and the error flags
# leave through a combinational residue check, so a third of the period is left outside on each
# side.
set_input_delay -clock clk -max 625 $lane_inputs
set_input_delay -clock clk -min 0 $lane_inputs
set_output_delay -clock clk -max 625 [all_outputs]
set_output_delay -clock clk -min 0 [all_outputs]
