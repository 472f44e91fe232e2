set netlist $env(CONTROL_NETLIST)
set top $env(CONTROL_TOP)
set registers $env(CONTROL_REGISTERS)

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
read_verilog $netlist
link_design $top

# SOURCE OF A NET
# Walks back from a net through buffers and inverters to the port, register or tie that
# drives it. Any other cell on the way ends the walk at that cell.
set buffers {^(BUF|INV|HB|CKINV|CKBUF)[0-9A-Zx]}
set found [dict create]

proc source_of {net} {
  global buffers found
  set name [get_full_name $net]
  if {[dict exists $found $name]} {
    return [dict get $found $name]
  }
  set ports [get_ports -quiet -of_objects $net -filter "direction == input"]
  set drivers [get_pins -quiet -of_objects $net -filter "direction == output"]
  if {[llength $ports] + [llength $drivers] != 1} {
    set result [list net $name 0 "[expr {[llength $ports] + [llength $drivers]}] drivers"]
  } elseif {[llength $ports] == 1} {
    set result [list port [get_full_name $ports] 0 ""]
  } else {
    set cell [get_cells -of_objects $drivers]
    set type [get_property $cell ref_name]
    set inputs [get_pins -quiet -of_objects $cell -filter "direction == input"]
    if {[regexp $buffers $type] && [llength $inputs] == 1} {
      lassign [source_of [get_nets -of_objects $inputs]] kind source inversions problem
      set result [list $kind $source [expr {$inversions + [string match *INV* $type]}] $problem]
    } elseif {[string match TIEHI* $type] || [string match TIELO* $type]} {
      set result [list tie [expr {[string match TIEHI* $type] ? "high" : "low"}] 0 ""]
    } elseif {[string match DFF* $type]} {
      set result [list register [get_full_name $cell] 0 ""]
    } else {
      set result [list cell [get_full_name $cell] 0 "passes $type"]
    }
  }
  dict set found $name $result
  return $result
}

proc named_register {name} {
  global registers
  foreach register $registers {
    if {[string first "$register\$" $name] == 0} {
      return 1
    }
  }
  return 0
}

# CONTROL PINS
# Clocks must come from the clock port and clears and presets from the reset port, from
# the named reset registers or from a tie, each through buffers and inverters alone.
set counts [dict create]
set failures 0
foreach pin [get_pins -quiet {*/CLK */clk */RESETN */SETN}] {
  set pin_name [string toupper [get_property $pin lib_pin_name]]
  lassign [source_of [get_nets -of_objects $pin]] kind name inversions problem
  if {$pin_name eq "CLK"} {
    set allowed [expr {$kind eq "port" && $name eq "clk"}]
  } else {
    set held_off [expr {($name eq "high") == ($inversions % 2 == 0)}]
    set allowed [expr {($kind eq "port" && $name eq "rst_n") || ($kind eq "tie" && $held_off)
      || ($kind eq "register" && [named_register $name])}]
  }
  if {$problem ne "" || !$allowed} {
    incr failures
    if {$failures <= 20} {
      puts "control pin [get_full_name $pin]: $kind $name $problem"
    }
  } else {
    set polarity [expr {$inversions % 2 ? "inverted" : "as is"}]
    dict incr counts "$pin_name from $kind $name, $polarity"
  }
}

# RESULT
dict for {line count} $counts {
  puts "$count pins: $line"
}
if {$failures > 0} {
  puts "control nets of $top: $failures pins fail"
  exit 1
}
puts "control nets of $top: every clock, clear and preset pin is driven through buffers and inverters alone"
exit 0
