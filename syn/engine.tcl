set build $env(ENGINE_BUILD)
set out $build/engine
set units {cpn_reg cpn_seq cpn_agen cpn_rd cpn_wr cpn_cbuf cpn_tbuf cpn_pe cpn_chk cpn_ls cpn_rb}

# LIBRARIES
# One corner a run, to save memory. The platform has one Liberty file of each RAM macro,
# which serves both corners.
set corner [expr {$env(ENGINE_STEP) eq "cut" ? "slow" : $env(ENGINE_CORNER)}]
set kind [dict get {slow SS fast FF} $corner]
set libdir $env(FLOW_HOME)/platforms/asap7/lib/NLDM
define_corners $corner
foreach lib [glob $libdir/asap7sc7p5t_*_RVT_${kind}_nldm_*.lib*] {
  if {![string match *FAKE* $lib]} {
    read_liberty $lib
  }
}
foreach macro {fakeram7_256x256 fakeram7_256x32} {
  read_liberty $libdir/$macro.lib
}

# Resets are unbuffered before placement, so the set and clear arcs of the flops and their
# recovery and removal checks are left to the layout.
set sta_recovery_removal_checks_enabled 0
set_disable_timing -from SETN [get_lib_cells */DFFASRHQN*]
set_disable_timing -from RESETN [get_lib_cells */DFFASRHQN*]

# UNIT BOUNDARY
# Each unit keeps the cells between its ports (and the lane pins of cpn_pe) and the first or
# last flops, and as plain loads the cells that those drive. Everything else is deleted, so
# the paths that stay inside a unit reach only those loads.
if {$env(ENGINE_STEP) eq "cut"} {
  set unit $env(ENGINE_UNIT)
  read_verilog $out/$unit.v
  link_design $unit
  set from [delete_from_list [all_inputs] [get_ports clk]]
  set to [all_outputs]
  set lanes [get_cells -quiet -filter "ref_name == cpn_pe_lane" *]
  if {[llength $lanes] > 0} {
    set from [concat $from [get_pins -of_objects $lanes -filter "direction == output"]]
    set to [concat $to [get_pins -of_objects $lanes -filter "direction == input"]]
  }
  set cone [concat $lanes [get_fanout -from $from -flat -only_cells -trace_arcs enabled] \
    [get_fanin -to $to -flat -only_cells -trace_arcs enabled]]
  set kept [dict create]
  foreach cell $cone {
    dict set kept [get_full_name $cell] 1
  }

  set nets [get_nets -quiet -of_objects [get_pins -of_objects $cone -filter "direction == output"]]
  set handle [open $out/cut/$unit.loads w]
  foreach cell [get_cells -of_objects [get_pins -of_objects $nets -filter "direction == input"]] {
    set name [get_full_name $cell]
    if {![dict exists $kept $name]} {
      dict set kept $name 1
      puts $handle $name
    }
  }
  close $handle

  set deleted 0
  foreach cell [get_cells *] {
    if {![dict exists $kept [get_full_name $cell]]} {
      delete_instance $cell
      incr deleted
    }
  }
  puts "$unit: [dict size $kept] cells kept, $deleted deleted"
  write_verilog $out/cut/$unit.v
  exit
}

# ENGINE
foreach unit [concat $units cpn_pe_lane] {
  read_verilog $out/cut/$unit.v
}
read_verilog $out/cpn_ntt.v
link_design cpn_ntt
read_sdc syn/cpn_ntt.sdc

# Every failing endpoint is written with the start of its worst path, and again with the
# start of its worst path through the pins of the units and lanes, so that a failing path
# between units shows however many worse paths inside units end at the same flop. The worst
# endpoints of both kinds are also written when none fails, to show the margin. Setup is
# timed at the slow corner only.
set unit_pins [get_pins -quiet [concat [lmap unit $units {string cat u_[string range $unit 4 end] /*}] \
  u_pe/g_lane*/*]]
if {[llength $unit_pins] == 0} {
  puts "engine timing: no pins of units found"
  exit 1
}
foreach delay [expr {$corner eq "slow" ? "max min" : "min"}] {
  report_checks -path_delay $delay -slack_max 0 -group_path_count 1000000 \
    -endpoint_path_count 1 -format summary > $out/failing_${corner}_$delay.rpt
  report_checks -path_delay $delay -group_path_count 5000 \
    -endpoint_path_count 1 -format summary > $out/worst_${corner}_$delay.rpt
  report_checks -path_delay $delay -through $unit_pins -slack_max 0 -group_path_count 1000000 \
    -endpoint_path_count 1 -format summary > $out/crossing_${corner}_$delay.rpt
  report_checks -path_delay $delay -through $unit_pins -group_path_count 5000 \
    -endpoint_path_count 1 -format summary > $out/between_${corner}_$delay.rpt
}
