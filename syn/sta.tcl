# slow-corner timing of a synthesized netlist before placement
# usage: sta -exit syn/sta.tcl with RDM_NETLIST, RDM_TOP, RDM_LIBS and RDM_REPORT set
foreach lib $::env(RDM_LIBS) {
  read_liberty $lib
}
read_verilog $::env(RDM_NETLIST)
link_design $::env(RDM_TOP)
read_sdc $::env(RDM_SDC)

# the reset tree is buffered only after placement, so its paths are timed there
set_false_path -from [get_ports i_rst_n]

set out [open $::env(RDM_REPORT) w]
puts $out "worst_slack_ps [format %.1f [sta::worst_slack_cmd max]]"
puts $out "tns_ps [format %.1f [sta::total_negative_slack_cmd max]]"
close $out
report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 -fields {fanout} \
  -format end >> $::env(RDM_REPORT)
report_checks -path_delay max -group_path_count 5 -fields {fanout} >> $::env(RDM_REPORT)
