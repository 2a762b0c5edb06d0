# setup at the slow corner and hold at the fast one, read by syn/pnr_summary.py
set stage [expr {[file exists $::env(RESULTS_DIR)/6_final.odb] ? "route" : "place"}]
set out [open $::env(REPORTS_DIR)/corners.txt w]
puts $out "stage $stage"
puts $out "setup_wns_wc [worst_slack -corner WC -max]"
puts $out "setup_tns_wc [total_negative_slack -corner WC -max]"
puts $out "hold_wns_bc [worst_slack -corner BC -min]"
puts $out "hold_tns_bc [total_negative_slack -corner BC -min]"
puts $out "setup_wns_bc [worst_slack -corner BC -max]"
puts $out "hold_wns_wc [worst_slack -corner WC -min]"
close $out

report_checks -corner WC -path_delay max -fields {fanout} >$::env(REPORTS_DIR)/corners_setup_wc.rpt
report_checks -corner BC -path_delay min -fields {fanout} >$::env(REPORTS_DIR)/corners_hold_bc.rpt

# insertion delay of the clock at each corner, which the port delays follow
report_clock_latency -scenes WC >$::env(REPORTS_DIR)/corners_latency.rpt
report_clock_latency -scenes BC >>$::env(REPORTS_DIR)/corners_latency.rpt
