foreach lib [glob $::env(FLOW_HOME)/platforms/asap7/lib/NLDM/asap7sc7p5t_*_RVT_SS_nldm_2*.lib*] {
  read_liberty $lib
}
read_verilog $::env(NETLIST)
link_design tj_sched_syn
read_sdc $::env(SDC)

report_checks -path_delay max -group_path_count 5 -format full_clock_expanded -fields {fanout cap}
report_checks -path_delay min -group_path_count 2
report_tns
report_wns
report_worst_slack -max
report_worst_slack -min

# failing endpoints, worst first
report_check_types -max_delay -violators -format end
