set build $env(ENGINE_BUILD)
set out $build/engine
set units {cpn_reg cpn_seq cpn_agen cpn_rd cpn_wr cpn_cbuf cpn_tbuf cpn_pe cpn_chk cpn_ls cpn_rb}

# LIBRARIES
set libdir $env(FLOW_HOME)/platforms/asap7/lib/NLDM
foreach lib [glob $libdir/asap7sc7p5t_*_RVT_SS_nldm_*.lib*] {
  if {![string match *FAKE* $lib]} {
    read_liberty $lib
  }
}
foreach macro {fakeram7_256x256 fakeram7_256x32} {
  read_liberty $libdir/$macro.lib
}

# LANE MODEL
# Sixteen flat copies of the lane do not fit the machine, so the lane netlist is timed once
# under its own constraints, in a run of its own, and stands in the engine as a timing model
# of its ports.
if {$env(ENGINE_STEP) eq "lane"} {
  read_verilog $build/cpn_pe_lane/cpn_pe_lane.v
  link_design cpn_pe_lane
  read_sdc syn/cpn_pe_lane.sdc
  write_timing_model -library_name cpn_pe_lane_model -cell_name cpn_pe_lane $out/cpn_pe_lane.lib
  exit
}
read_liberty $out/cpn_pe_lane.lib

# ENGINE
foreach unit [concat $units cpn_ntt] {
  read_verilog $out/$unit.v
}
link_design cpn_ntt
read_sdc syn/cpn_ntt.sdc

# PATHS BETWEEN UNITS
# A filter through every unit pin ran out of 11 GB, so the worst endpoints are reported whole
# and the script that reads them keeps the paths whose start and end lie in different units.
foreach delay {max min} {
  report_checks -path_delay $delay -group_path_count 5000 -endpoint_path_count 1 \
    > $out/paths_$delay.rpt
}
