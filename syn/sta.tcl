# slow-corner timing of a synthesized netlist before placement
# usage: sta -exit syn/sta.tcl with RDM_NETLIST, RDM_TOP, RDM_SDC, RDM_LIBS and RDM_REPORT set
foreach lib $::env(RDM_LIBS) {
  read_liberty $lib
}
read_verilog $::env(RDM_NETLIST)
link_design $::env(RDM_TOP)
read_sdc $::env(RDM_SDC)

# the reset tree is buffered only after placement, so its paths are timed there
set_false_path -from [get_ports i_rst_n]

# unit of an endpoint: the instance below rdm_top, or the top itself for a unit run
proc unit_of {pin} {
  set parts [split $pin /]
  set at [lsearch -exact $parts u_top]
  if {$at >= 0} {
    return [expr {[llength $parts] > $at + 3 ? [lindex $parts [expr {$at + 1}]] : "rdm_top"}]
  }
  return [expr {[llength $parts] > 1 ? $::env(RDM_TOP) : "ports"}]
}

# slacks come back in seconds
proc ps {time} {
  return [format %.1f [expr {$time * 1e12}]]
}

set out [open $::env(RDM_REPORT) w]
puts $out "worst_slack_ps [ps [sta::worst_slack_cmd max]]"
puts $out "tns_ps [ps [sta::total_negative_slack_cmd max]]"

# worst endpoint and failing endpoint count per unit
set worst [dict create]
set failing [dict create]
foreach path_end [find_timing_paths -path_delay max -group_path_count 1000000 -endpoint_path_count 1] {
  set pin [$path_end pin]
  set slack [$path_end slack]
  set unit [unit_of [get_full_name $pin]]
  if {![dict exists $worst $unit] || $slack < [lindex [dict get $worst $unit] 0]} {
    dict set worst $unit [list $slack $pin]
  }
  if {$slack < 0} {
    dict incr failing $unit
  }
}
dict for {unit entry} $worst {
  set count [expr {[dict exists $failing $unit] ? [dict get $failing $unit] : 0}]
  puts $out "unit $unit [ps [lindex $entry 0]] $count [get_full_name [lindex $entry 1]]"
}
close $out

# the worst path of every unit
dict for {unit entry} $worst {
  report_checks -path_delay max -to [lindex $entry 1] -fields {fanout} \
    >> $::env(RDM_REPORT)
}
