# Slow-corner timing of the synthesized netlist: worst slack, total negative slack, ten worst paths.
source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# Reset tree, reported apart and then excluded: before placement each voted reset is one unbuffered
# net to every flop of its copy, so its delay is that load (buffered by placement, not an RTL path).
# rst_ni itself is asynchronous into the synchronizers. Only this report carries the exception.
set rst_ports [get_ports -quiet {rst_ni rst_tmr_ni*}]
set rst_voted [get_nets -quiet {rst_tmr_n* rst_n}]
puts "== reset tree before buffering: [llength $rst_ports] ports, [llength $rst_voted] voted nets"
if {[llength $rst_voted] > 0} {
  report_checks -path_delay max -through $rst_voted -format end -digits 1
  set_false_path -through $rst_voted
}
if {[llength $rst_ports] > 0} {
  report_checks -path_delay max -from $rst_ports -format end -digits 1
  set_false_path -from $rst_ports
}

puts "== worst setup slack (ps)"
report_worst_slack -max -digits 1
puts "== total negative slack (ps)"
report_tns -digits 1
puts "== ten worst paths"
report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 -unique_paths_to_endpoint \
  -format end -digits 1
report_checks -path_delay max -group_path_count 3 -fields {fanout cap slew} -digits 1
