set report [open $::env(REPORTS_DIR)/5_route_summary.rpt w]
puts $report "section route"
puts $report "violations [detailed_route_num_drvs]"
puts $report "routed [expr {[design_is_routed] ? 1 : 0}]"
puts $report "section end"
close $report
