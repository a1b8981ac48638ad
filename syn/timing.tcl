# =============================================================================
# timing.tcl : buffering and setup check of a mapped top
# =============================================================================
# Environment: PMT_LEF, PMT_LIBERTY, PMT_NETLISTS (lists of files), PMT_TOP,
# PMT_SDC, PMT_DONT_USE, PMT_OUT, PMT_NETLIST

foreach file $::env(PMT_LEF) {
  read_lef $file
}
foreach file $::env(PMT_LIBERTY) {
  read_liberty $file
}
foreach file $::env(PMT_NETLISTS) {
  read_verilog $file
}
link_design $::env(PMT_TOP)
read_sdc $::env(PMT_SDC)

# -----------------------------------------------------------------------------
# Analysis before placement
# -----------------------------------------------------------------------------
# The reset inputs reach every flop of their clock domain. That tree spans the
# die and is only meaningful once placed, so paths from them are left to the
# layout flow.
set reset_ports [get_ports -quiet {reset_n mac_reset_n reset mac_reset}]
if {[llength $reset_ports] == 0} {
  error "no reset port"
}
set_false_path -from $reset_ports

# -----------------------------------------------------------------------------
# Buffering
# -----------------------------------------------------------------------------
# Yosys leaves flop outputs with thousands of loads unbuffered (FIFO read
# pointers, bank selects), which would cost 1.5 to 4 ns of clock-to-output.
# The nets are buffered here for fanout and slew as the layout flow does after
# placement, before any path is measured. ABC's own buffers form serial chains
# on wide nets, so they are removed first and the nets rebuilt as trees.
set_dont_use $::env(PMT_DONT_USE)
set_max_fanout 20 [current_design]
remove_buffers
repair_design -pre_placement
puts "BUFFERED"

# Buffered netlist for the gate-level runs of dv/netlist
write_verilog $::env(PMT_NETLIST)

# RAM wrappers are timed as the registered macros they stand for, from the
# Liberty written by synth_split.py
set ram_count [llength [get_cells -hierarchical -filter "ref_name =~ pmt_ram_*"]]
puts "RAMS $ram_count"

# -----------------------------------------------------------------------------
# Cells after buffering
# -----------------------------------------------------------------------------
# Counted by the first level of hierarchy, RAM wrappers left out
proc unit_of {name} {
  set parts [split $name /]
  if {[llength $parts] > 1} {
    return [lindex $parts 0]
  }
  return "(top level)"
}

array set cell_count {}
array set flop_count {}
foreach cell [get_cells -hierarchical *] {
  set ref [get_property $cell ref_name]
  if {[string match pmt_ram_* $ref]} {
    continue
  }
  set unit [unit_of [get_full_name $cell]]
  if {![info exists cell_count($unit)]} {
    set cell_count($unit) 0
    set flop_count($unit) 0
  }
  incr cell_count($unit)
  if {[string match *DFF* $ref]} {
    incr flop_count($unit)
  }
}
foreach unit [lsort [array names cell_count]] {
  puts [format "CELLS %s %d %d" [string map {" " _} $unit] $cell_count($unit) $flop_count($unit)]
}

# -----------------------------------------------------------------------------
# Worst paths by unit
# -----------------------------------------------------------------------------
# Every endpoint's worst path is sorted by slack. A path belongs to the unit of
# its endpoint, and the top level holds the chip's output ports.

set paths_per_unit 3
set ends [find_timing_paths -path_delay max -group_path_count 100000000 -endpoint_path_count 1 \
  -unique_paths_to_endpoint -sort_by_slack]
puts "ENDPOINTS [llength $ends]"
array set kept {}
foreach path_end $ends {
  set end_name [get_full_name [get_property $path_end endpoint]]
  set unit [unit_of [join [lrange [split $end_name /] 0 end-1] /]]
  if {![info exists kept($unit)]} {
    set kept($unit) 0
  }
  if {$kept($unit) >= $paths_per_unit} {
    continue
  }
  incr kept($unit)

  set points [get_property $path_end points]
  set levels 0
  foreach point [lrange $points 1 end-1] {
    if {[get_property [get_property $point pin] direction] == "output"} {
      incr levels
    }
  }
  set period [get_property [get_property $path_end endpoint_clock] period]
  set start_name [get_full_name [get_property $path_end startpoint]]
  puts [format "PATH %s %.1f %.1f %d %s %s" [string map {" " _} $unit] \
    [get_property $path_end slack] $period $levels $start_name $end_name]
  if {$kept($unit) == 1} {
    set worst($unit) [get_property $path_end endpoint]
  }
}

# The worst path of each unit in full, for the fanout along it
foreach unit [lsort [array names worst]] {
  puts "REPORT [string map {" " _} $unit]"
  report_checks -to $worst($unit) -path_delay max -format full -fields {fanout} -digits 0
  puts "END_REPORT"
}

# -----------------------------------------------------------------------------
# Registered boundary of a unit
# -----------------------------------------------------------------------------
# Each port bit of a unit synthesized on its own is classed by the cells next
# to it, looking through buffers and inverters. An output is registered when a
# flop or RAM wrapper drives it. An input is registered when it reaches only
# flop or RAM wrapper inputs, through at most one gate, because the library
# has no enable flop and a load enable or synchronous reset becomes a gate in
# front of D.
proc cell_kind {cell} {
  set ref [get_property $cell ref_name]
  if {[regexp {^(DFF|ASYNC_DFF|DHL|DLL|pmt_ram_)} $ref]} {
    return storage
  }
  if {[regexp {^(BUF|HB|INV)} $ref]} {
    return buffer
  }
  if {[regexp {^TIE} $ref]} {
    return constant
  }
  return gate
}

proc pins_of {net direction} {
  return [get_pins -quiet -of_objects $net -filter "direction == $direction"]
}

proc output_class {net} {
  set drivers [pins_of $net output]
  if {[llength $drivers] == 0} {
    if {[llength [get_ports -quiet -of_objects $net -filter "direction == input"]] > 0} {
      return feedthrough
    }
    return constant
  }
  set cell [get_cells -of_objects [lindex $drivers 0]]
  switch [cell_kind $cell] {
    storage {
      return registered
    }
    constant {
      return constant
    }
    buffer {
      set input [get_pins -of_objects $cell -filter "direction == input"]
      return [output_class [get_nets -of_objects $input]]
    }
  }
  return combinational
}

proc input_class {net gates} {
  if {[llength [get_ports -quiet -of_objects $net -filter "direction == output"]] > 0} {
    return combinational
  }
  foreach load [pins_of $net input] {
    set cell [get_cells -of_objects $load]
    set kind [cell_kind $cell]
    if {$kind == "storage"} {
      continue
    }
    if {$kind == "gate"} {
      if {$gates == 0} {
        return combinational
      }
      incr gates -1
    }
    foreach output [get_pins -of_objects $cell -filter "direction == output"] {
      if {[input_class [get_nets -of_objects $output] $gates] == "combinational"} {
        return combinational
      }
    }
    if {$kind == "gate"} {
      incr gates
    }
  }
  return registered
}

# A combinational output is decoded when only flops feed its logic, and a
# combinational input goes on to an output port when it reaches one
proc reaches_port {objects} {
  foreach object $objects {
    if {[string first / [get_full_name $object]] < 0} {
      return 1
    }
  }
  return 0
}

# A port that the netlist assigns from another net (a slice of a wider bus)
# is found by that net's name only, so it is reached through its pins
proc port_net {port name} {
  set net [get_nets -quiet $name]
  if {[llength $net] > 0} {
    return $net
  }
  if {[get_property $port direction] == "input"} {
    set pins [get_fanout -from $port -flat -pin_levels 1]
  } else {
    set pins [get_fanin -to $port -flat -pin_levels 1]
  }
  foreach pin $pins {
    if {![get_property $pin is_port]} {
      return [get_nets -of_objects $pin]
    }
  }
  return {}
}

if {$::env(PMT_TOP) != "pmt_top"} {
  foreach port [get_ports *] {
    set name [get_full_name $port]
    if {[lsearch -exact {clk mac_clk reset mac_reset} $name] >= 0} {
      continue
    }
    set net [port_net $port $name]
    if {[llength $net] == 0} {
      puts "PORT $name [get_property $port direction] unconnected"
    } elseif {[get_property $port direction] == "input"} {
      set class [input_class $net 1]
      if {$class == "combinational" && [reaches_port [get_fanout -from $port -flat -endpoints_only]]} {
        set class to_output
      }
      puts "PORT $name input $class"
    } else {
      set class [output_class $net]
      if {$class == "combinational"} {
        set class decoded
        if {[reaches_port [get_fanin -to $port -flat -startpoints_only]]} {
          set class from_input
        }
      }
      puts "PORT $name output $class"
    }
  }
}

# Full reports of the worst paths of the design, for reading
report_checks -path_delay max -group_path_count 20 -format full -fields {fanout} \
  -digits 1 > $::env(PMT_OUT)
puts "DONE"
