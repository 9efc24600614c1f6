# Setup WNS and TNS and hold WNS per corner of a routed block, from its extracted parasitics
# (the stock final report gives only the worst over the corners), and the worst paths of each.
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef
set_propagated_clock [all_clocks]
set out [open $::env(REPORTS_DIR)/6_corners.rpt w]
foreach corner $::env(CORNERS) {
  set scene [sta::find_scene $corner]
  puts $out [format "corner %s setup_wns %.1f setup_tns %.1f hold_wns %.1f hold_tns %.1f" $corner \
    [expr {[sta::worst_slack_scene $scene max] * 1e12}] \
    [expr {[sta::total_negative_slack_scene_cmd $scene max] * 1e12}] \
    [expr {[sta::worst_slack_scene $scene min] * 1e12}] \
    [expr {[sta::total_negative_slack_scene_cmd $scene min] * 1e12}]]
}
close $out
set paths $::env(REPORTS_DIR)/6_corners_paths.rpt
close [open $paths w]
foreach corner $::env(CORNERS) {
  foreach delay {min max} {
    report_checks -path_delay $delay -scenes $corner -group_path_count 5 -format full_clock_expanded \
      -fields {slew capacitance fanout} -digits 1 >> $paths
  }
}
