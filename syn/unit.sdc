# =============================================================================
# unit.sdc : clocks and boundary budget of one unit (times in ps)
# =============================================================================

# -----------------------------------------------------------------------------
# Clocks
# -----------------------------------------------------------------------------
# The layout flow takes the synthesis period from the first clk_period
set clk_period  2500.0
set mac_period  2560.0

create_clock -name core_clk -period $clk_period [get_ports clk]

# Only pmt_ing has the MAC clock
set has_mac_clock [expr {[llength [get_ports -quiet mac_clk]] > 0}]
if {$has_mac_clock} {
  create_clock -name mac_clk -period $mac_period [get_ports mac_clk]
  set_max_delay $clk_period -from [get_clocks mac_clk] -to [get_clocks core_clk]
  set_max_delay $clk_period -from [get_clocks core_clk] -to [get_clocks mac_clk]
  set_false_path -hold -from [get_clocks mac_clk] -to [get_clocks core_clk]
  set_false_path -hold -from [get_clocks core_clk] -to [get_clocks mac_clk]
}

# -----------------------------------------------------------------------------
# Budget shares of the period
# -----------------------------------------------------------------------------
# Unit to unit: the driving unit has its output settled within 40 % of the
# period and the receiving unit captures within the remaining 60 %. Chip
# ports keep the 30 % of constraints.sdc for the logic outside. Every
# signal holds for 5 % of the period after the clock edge.
set driver_share   0.40
set receiver_share 0.60
set chip_share     0.30
set hold_share     0.05

# -----------------------------------------------------------------------------
# Port groups
# -----------------------------------------------------------------------------
set clock_ports [get_ports -quiet {clk mac_clk}]
set chip_pattern {m_axi_* s_axil_* s_axis_mac_* m_axis_trigger_* irq}
set mac_pattern  {mac_reset s_axis_mac_*}

proc pmt_matches {name patterns} {
  foreach pattern $patterns {
    if {[string match $pattern $name]} {
      return 1
    }
  }
  return 0
}

# -----------------------------------------------------------------------------
# Reference register
# -----------------------------------------------------------------------------
# Unit-to-unit port delays refer to the clock at one register of the unit,
# because a neighbouring unit on a balanced chip clock tree launches and
# captures with about the same insertion delay. Against the ideal edge an
# input path would gain the unit's insertion delay for setup and lose it for
# hold, which filled every registered input with hold buffers. Before the
# clock tree is built the reference is the ideal edge.
set core_registers {}
foreach pin [all_registers -clock core_clk -edge_triggered -clock_pins] {
  lappend core_registers [get_full_name $pin]
}
set reference_pin [lindex [lsort $core_registers] 0]

# -----------------------------------------------------------------------------
# Port delays
# -----------------------------------------------------------------------------
foreach port [get_ports *] {
  set name [get_full_name $port]
  if {[pmt_matches $name {clk mac_clk}]} {
    continue
  }
  if {$has_mac_clock && [pmt_matches $name $mac_pattern]} {
    set clock  mac_clk
    set period $mac_period
  } else {
    set clock  core_clk
    set period $clk_period
  }
  set reference {}
  if {[pmt_matches $name $chip_pattern]} {
    set input_share  $chip_share
    set output_share $chip_share
  } else {
    set input_share  $driver_share
    set output_share $receiver_share
    if {$clock eq "core_clk"} {
      set reference [list -reference_pin $reference_pin]
    }
  }
  if {[get_property $port direction] == "input"} {
    set_input_delay -max [expr {$period * $input_share}] -clock $clock {*}$reference $port
    set_input_delay -min [expr {$period * $hold_share}] -clock $clock {*}$reference $port
  } else {
    set_output_delay -max [expr {$period * $output_share}] -clock $clock {*}$reference $port
    set_output_delay -min [expr {-$period * $hold_share}] -clock $clock {*}$reference $port
  }
}
