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
