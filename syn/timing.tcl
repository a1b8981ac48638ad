# =============================================================================
# timing.tcl : buffering and setup check of the mapped pmt_top
# =============================================================================
# Environment: PMT_LEF, PMT_LIBERTY, PMT_NETLISTS (lists of files), PMT_SDC,
# PMT_DONT_USE, PMT_OUT

foreach file $::env(PMT_LEF) {
  read_lef $file
}
foreach file $::env(PMT_LIBERTY) {
  read_liberty $file
}
foreach file $::env(PMT_NETLISTS) {
  read_verilog $file
}
link_design pmt_top
read_sdc $::env(PMT_SDC)

# -----------------------------------------------------------------------------
# Analysis before placement
# -----------------------------------------------------------------------------
# The reset inputs reach every flop of their clock domain. That tree spans the
# die and is only meaningful once placed, so paths from them are left to the
# layout flow.
set_false_path -from [get_ports {reset_n mac_reset_n}]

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

# RAM wrappers are timed as the registered macros they stand for, from the
# Liberty written by synth_split.py
set ram_count [llength [get_cells -hierarchical -filter "ref_name =~ pmt_ram_*"]]
puts "RAMS $ram_count"

# -----------------------------------------------------------------------------
# Worst paths by unit
# -----------------------------------------------------------------------------
# Every endpoint's worst path is sorted by slack. A path belongs to the unit of
# its endpoint, and the top level holds the chip's output ports.
proc unit_of {name} {
  set parts [split $name /]
  if {[llength $parts] > 1} {
    return [lindex $parts 0]
  }
  return "(top level)"
}

set paths_per_unit 3
set ends [find_timing_paths -path_delay max -group_path_count 100000000 -endpoint_path_count 1 \
  -unique_paths_to_endpoint -sort_by_slack]
puts "ENDPOINTS [llength $ends]"
array set kept {}
foreach path_end $ends {
  set end_name [get_full_name [get_property $path_end endpoint]]
  set unit [unit_of $end_name]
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

# Full reports of the worst paths of the design, for reading
report_checks -path_delay max -group_path_count 20 -format full -fields {fanout} \
  -digits 1 > $::env(PMT_OUT)
puts "DONE"
