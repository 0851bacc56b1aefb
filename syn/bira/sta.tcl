foreach lib [glob $::env(FLOW_HOME)/platforms/asap7/lib/NLDM/asap7sc7p5t_*_RVT_SS_nldm_2*.lib*] {
  read_liberty $lib
}
read_verilog $::env(NETLIST)
link_design tj_bira_syn
read_sdc $::env(SDC)

report_checks -path_delay max -group_path_count 3 -format full_clock_expanded -fields {fanout}
report_tns
report_wns
report_worst_slack -max
report_worst_slack -min

# register to register, without the lane inputs
report_checks -path_delay max -from [all_registers -clock_pins] -to [all_registers -data_pins] -fields {fanout}
