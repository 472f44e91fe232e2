create_clock -name clk -period 1876 [get_ports clk]

set engine_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]

# The AXI ports face a fabric on the same clock, which is given half the
# period on each side. rst_n is released synchronously by the integrator.
set_input_delay -clock clk -max 938 $engine_inputs
set_input_delay -clock clk -min 50 $engine_inputs
set_output_delay -clock clk -max 938 [all_outputs]
set_output_delay -clock clk -min 50 [all_outputs]
set_input_delay -clock clk -max 938 [get_ports rst_n]
set_input_delay -clock clk -min 50 [get_ports rst_n]
