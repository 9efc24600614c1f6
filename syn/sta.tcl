# Slow-corner timing of the synthesized netlist: worst slack, total negative slack, ten worst paths.
source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc
puts "== worst setup slack (ps)"
report_worst_slack -max -digits 1
puts "== total negative slack (ps)"
report_tns -digits 1
puts "== ten worst paths"
report_checks -path_delay max -group_path_count 10 -format end -digits 1
report_checks -path_delay max -digits 1
