create_clock -name clk -period 1876 [get_ports clk]

# CLOCK
# Setup carries 30 ps of PLL period jitter and hold 10 ps of clock noise, since hold
# compares one edge with itself. The tree is built here, so its skew and slew are timed
# as built and no term stands in for them.
set_clock_uncertainty -setup 30 [get_clocks clk]
set_clock_uncertainty -hold 10 [get_clocks clk]

set design_inputs [delete_from_list [all_inputs] [get_ports clk]]

# PORT REFERENCE
# Port delays count from the clock as it reaches the unit's flops, not from the ideal edge.
# In the engine every unit hangs on one tree balanced at the top, so the flop on the far
# side of a port sees about the same insertion delay as the unit's own flops. The tree is
# balanced inside the unit as well, so any plain flop stands for them all, and the first by
# name is taken (never a RAM macro, whose clock pin the tree may reach early or late).
set reference_names {}
foreach pin [all_registers -edge_triggered -clock_pins] {
  if {[string match DFF* [get_property [get_cells -of_objects $pin] ref_name]]} {
    dict set reference_names [get_full_name $pin] $pin
  }
}
set reference_pin [dict get $reference_names [lindex [lsort [dict keys $reference_names]] 0]]

# Every unit is laid out on its own with half the period outside each port, so that a
# path through the ports of two units fits one cycle. The lane takes its operands through
# the array's source select and sends its flags through a residue check, so it is given
# a third of the period on each side, as in its synthesis.
if {[current_design] eq "cpn_pe_lane"} {
  set outside 625
} else {
  set outside 938
}
set_input_delay -clock clk -max $outside -reference_pin $reference_pin $design_inputs
set_output_delay -clock clk -max $outside -reference_pin $reference_pin [all_outputs]

# stage_clean runs from the restage flops of cpn_chk through two gates of cpn_rb on to
# cpn_seq, so cpn_chk must deliver it within a third of the period and cpn_rb takes it there.
# The two sides of that boundary still add up to one period.
if {[current_design] eq "cpn_chk"} {
  set_output_delay -clock clk -max 1251 -reference_pin $reference_pin [get_ports stage_clean*]
} elseif {[current_design] eq "cpn_rb"} {
  set_input_delay -clock clk -max 625 -reference_pin $reference_pin [get_ports stage_clean*]
}

# An input may change 20 ps after the clock, and an output must hold for as long. A flop
# that drives an output is never faster than that, because the quickest clock to output in
# the platform's fast corner is 32 ps (DFFHQNx1), which covers the 20 ps and 10 ps of noise.
set_input_delay -clock clk -min 20 -reference_pin $reference_pin $design_inputs
set_output_delay -clock clk -min -20 -reference_pin $reference_pin [all_outputs]

# PORT DRIVE AND LOAD
# Inputs are driven as by the platform's smallest usable buffer, and each output sees
# 4 fF, about four gate inputs and their wire.
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $design_inputs
set_load 4 [all_outputs]
