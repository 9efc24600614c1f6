# Post-synthesis setup timing of a whole top at WC with the reset nets set aside: before placement
# they are unbuffered (one voter drives thousands of flops), and make pnr buffers them.
source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc
set reset_nets [get_nets {rst_n rst_tmr_n[0] rst_tmr_n[1] rst_tmr_n[2]}]
if {[llength $reset_nets] != 4} {
  error "synth_datapath: expected the four voted reset nets, found [llength $reset_nets]"
}
# Report-only exception (not in the SDC): the placed blocks time these nets with the rest.
set_false_path -through $reset_nets
set scene [sta::find_scene WC]
set out [open $::env(REPORTS_DIR)/1_datapath.rpt w]
puts $out [format "datapath WC setup_wns %.1f setup_tns %.1f" \
  [expr {[sta::worst_slack_scene $scene max] * 1e12}] \
  [expr {[sta::total_negative_slack_scene_cmd $scene max] * 1e12}]]
close $out
report_checks -path_delay max -scenes WC -group_path_count 10 -endpoint_path_count 1 \
  -fields {slew fanout} -digits 1 > $::env(REPORTS_DIR)/1_datapath_paths.rpt
