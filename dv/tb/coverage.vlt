`verilator_config

// Constant functions that size parameters. They run during elaboration only, so no simulation
// can count them.
coverage_off -file "*rtl/tj_bira.sv" -lines 313-334
coverage_off -file "*rtl/tj_bira_sub.sv" -lines 196-201

// Release 5.052 of the simulator never counts a return statement in a branch of a function, even
// when the function is called. The first line of the function carries its count.
coverage_off -file "*rtl/tj_cluster_rx.sv" -lines 26-28
coverage_off -file "*rtl/tj_regs_prog.sv" -lines 131

// Default arms of state machine case statements. Every state is reset and only named states are
// ever assigned, so the arm is reached only from an encoding the state type does not use.
coverage_off -file "*rtl/tj_boot_check.sv" -lines 230
coverage_off -file "*rtl/tj_diag.sv" -lines 250
coverage_off -file "*rtl/tj_fuse_seq.sv" -lines 281
coverage_off -file "*rtl/tj_fuse_write.sv" -lines 349-350
coverage_off -file "*rtl/tj_group_seq.sv" -lines 640
coverage_off -file "*rtl/tj_hub_chain.sv" -lines 286
coverage_off -file "*rtl/tj_hub_link.sv" -lines 176
coverage_off -file "*rtl/tj_rchain.sv" -lines 268
coverage_off -file "*rtl/tj_regs.sv" -lines 524
coverage_off -file "*rtl/tj_sched_time.sv" -lines 151
coverage_off -file "*rtl/tj_tap.sv" -lines 91
coverage_off -file "*rtl/tj_tap_net.sv" -lines 324
coverage_off -file "*rtl/tj_tap_regacc.sv" -lines 298
