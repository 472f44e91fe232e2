create_clock -name clk -period 1876 [get_ports clk]

# CLOCK
# Setup carries 30 ps of PLL period jitter and hold 10 ps of clock noise, since hold
# compares one edge with itself. Both add 50 ps for the skew of the tree still to be
# built. The ideal edge takes 50 ps, as a BUFx4 gives at SS into about 16 clock pins.
set_clock_uncertainty -setup 80 [get_clocks clk]
set_clock_uncertainty -hold 60 [get_clocks clk]
set_clock_transition 50 [get_clocks clk]

set engine_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]

# The AXI ports face a fabric on the same clock, which is given half the
# period on each side. rst_n is released synchronously by the integrator.
set_input_delay -clock clk -max 938 $engine_inputs
set_input_delay -clock clk -min 50 $engine_inputs
set_output_delay -clock clk -max 938 [all_outputs]
set_output_delay -clock clk -min 50 [all_outputs]
set_input_delay -clock clk -max 938 [get_ports rst_n]
set_input_delay -clock clk -min 50 [get_ports rst_n]

# PORT DRIVE AND LOAD
# Inputs are driven as by the platform's smallest usable buffer, and each output sees
# 4 fF, about four gate inputs and their wire.
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [delete_from_list [all_inputs] [get_ports clk]]
set_load 4 [all_outputs]
