`verilator_config

// Constant functions that size parameters. They run during elaboration only, so no simulation
// can count them.
coverage_off -file "*rtl/tj_bira.sv" -lines 314-335
coverage_off -file "*rtl/tj_bira_sub.sv" -lines 197-202

// Release 5.052 of the simulator never counts a return statement in a branch of a function, even
// when the function is called. The first line of the function carries its count.
coverage_off -file "*rtl/tj_cluster_rx.sv" -lines 27-29
coverage_off -file "*rtl/tj_regs_prog.sv" -lines 132

// Default arms of state machine case statements. Every state is reset and only named states are
// ever assigned, so the arm is reached only from an encoding the state type does not use.
coverage_off -file "*rtl/tj_boot_check.sv" -lines 231
coverage_off -file "*rtl/tj_diag.sv" -lines 251
coverage_off -file "*rtl/tj_fuse_seq.sv" -lines 282
coverage_off -file "*rtl/tj_fuse_write.sv" -lines 350-351
coverage_off -file "*rtl/tj_group_seq.sv" -lines 641
coverage_off -file "*rtl/tj_hub_chain.sv" -lines 283
coverage_off -file "*rtl/tj_hub_link.sv" -lines 177
coverage_off -file "*rtl/tj_rchain.sv" -lines 202
coverage_off -file "*rtl/tj_regs.sv" -lines 534
coverage_off -file "*rtl/tj_sched_time.sv" -lines 107
coverage_off -file "*rtl/tj_tap.sv" -lines 91
coverage_off -file "*rtl/tj_tap_net.sv" -lines 301
coverage_off -file "*rtl/tj_tap_regacc.sv" -lines 258
