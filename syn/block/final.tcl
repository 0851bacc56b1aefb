# ROUTING AND TIMING PER CORNER
set report [open $::env(REPORTS_DIR)/6_signoff.rpt w]
puts $report "routed [design_is_routed]"
foreach corner $::env(CORNERS) {
  foreach {check min_max} {setup -max hold -min} {
    set wns [sta::worst_slack -corner $corner $min_max]
    set tns [sta::total_negative_slack -corner $corner $min_max]
    puts $report [format "%s %s wns %.1f tns %.1f" $corner $check $wns $tns]
  }
}
close $report

# WORST PATHS PER CORNER
set paths $::env(REPORTS_DIR)/6_signoff_paths.rpt
file delete $paths
foreach corner $::env(CORNERS) {
  report_checks -path_delay max -scenes $corner -group_path_count 3 -fields {fanout} >> $paths
  report_checks -path_delay min -scenes $corner -group_path_count 3 >> $paths
}
