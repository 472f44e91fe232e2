create_clock -name clk -period 1876 [get_ports clk]

# CLOCK
# Setup carries 30 ps of PLL period jitter and hold 10 ps of clock noise, since hold
# compares one edge with itself. The tree is built here, so its skew and slew are timed
# as built and no term stands in for them.
set_clock_uncertainty -setup 30 [get_clocks clk]
set_clock_uncertainty -hold 10 [get_clocks clk]

set design_inputs [delete_from_list [all_inputs] [get_ports clk]]

# Every unit is laid out on its own with half the period outside each port, so that a
# path through the ports of two units fits one cycle. The lane takes its operands through
# the array's source select and sends its flags through a residue check, so it is given
# a third of the period on each side, as in its synthesis.
if {[current_design] eq "cpn_pe_lane"} {
  set outside 625
} else {
  set outside 938
}

set_input_delay -clock clk -max $outside $design_inputs
set_input_delay -clock clk -min 50 $design_inputs
set_output_delay -clock clk -max $outside [all_outputs]
set_output_delay -clock clk -min 50 [all_outputs]

# PORT DRIVE AND LOAD
# Inputs are driven as by the platform's smallest usable buffer, and each output sees
# 4 fF, about four gate inputs and their wire.
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $design_inputs
set_load 4 [all_outputs]
