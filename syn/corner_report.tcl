# =============================================================================
# corner_report.tcl : setup and hold slack of each corner
# =============================================================================

# Runs after the flow's final report, on the routed design with its parasitics
set report [open $::env(REPORTS_DIR)/6_corners.rpt w]
foreach corner $::env(CORNERS) {
  set scene [sta::find_scene $corner]
  foreach {check min_max} {setup max hold min} {
    set worst [sta::time_sta_ui [sta::worst_slack_scene $scene $min_max]]
    set total [sta::time_sta_ui [sta::total_negative_slack_scene_cmd $scene $min_max]]
    puts $report [format "CORNER %s %s ws %.1f tns %.1f" $corner $check $worst $total]
  }
}
close $report

# -----------------------------------------------------------------------------
# Unit-to-unit ports on the propagated clock
# -----------------------------------------------------------------------------
# The port delays of unit.sdc refer to the ideal clock edge, so an input path
# gains the unit's clock insertion delay for setup and loses it for hold. The
# same budget is timed here against the clock at one register of the unit
# (information only, not a pass rule of pnr_check.sh).
# The final stage clears SDC_FILE from the environment, so unit.sdc is found
# beside this script
set ::pmt_reference_pin [get_full_name [lindex [all_registers -edge_triggered -clock_pins] 0]]
source [file join [file dirname [file normalize [info script]]] unit.sdc]
set_propagated_clock [all_clocks]
set report [open $::env(REPORTS_DIR)/6_boundary.rpt w]
puts $report "REFERENCE $::pmt_reference_pin"
foreach corner $::env(CORNERS) {
  set scene [sta::find_scene $corner]
  foreach {check min_max} {setup max hold min} {
    set worst [sta::time_sta_ui [sta::worst_slack_scene $scene $min_max]]
    set total [sta::time_sta_ui [sta::total_negative_slack_scene_cmd $scene $min_max]]
    puts $report [format "BOUNDARY %s %s ws %.1f tns %.1f" $corner $check $worst $total]
  }
}
close $report

