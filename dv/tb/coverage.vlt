`verilator_config

// Each exclusion ends with the text of its line, or of the first and last lines of its range
// joined by " ... ". make coverage compares it with the RTL, whitespace runs counted as one space,
// and fails when the line has moved or changed.

// Constant functions that size parameters. They run during elaboration only, so no simulation
// can count them.
coverage_off -file "*rtl/tj_bira.sv" -lines 337-358  // function automatic int string_count(); ... endfunction
coverage_off -file "*rtl/tj_bira_sub.sv" -lines 196-201  // function automatic logic [2**POS_W-1:0] decisions_of(logic [LENGTH-1:0] order); ... endfunction

// Release 5.052 of the simulator never counts a return statement in a branch of a function, even
// when the function is called. The first line of the function carries its count.
coverage_off -file "*rtl/tj_cluster_rx.sv" -lines 26-28  // DN_SYNC, DN_SECTIONS, DN_ABORT, DN_CLEAR, DN_MARK, DN_RESULT, DN_CHAIN, DN_RELEASE: return 1; ... default: return 0;
coverage_off -file "*rtl/tj_regs_prog.sv" -lines 124  // return pause_cycles_of(elem) != '0;

// Default arms of state machine case statements. Every state is reset and only named states are
// ever assigned, so the arm is reached only from an encoding the state type does not use.
coverage_off -file "*rtl/tj_boot_check.sv" -lines 230  // default: state_q <= CK_IDLE;
coverage_off -file "*rtl/tj_diag.sv" -lines 250  // default: reg_state_q <= REG_IDLE;
coverage_off -file "*rtl/tj_fuse_seq.sv" -lines 304  // default: state_q <= Q_IDLE;
coverage_off -file "*rtl/tj_fuse_write.sv" -lines 349-350  // default: begin ... end
coverage_off -file "*rtl/tj_group_seq.sv" -lines 653  // default: state_q <= ST_IDLE;
coverage_off -file "*rtl/tj_hub_chain.sv" -lines 296  // default: state_q <= CE_IDLE;
coverage_off -file "*rtl/tj_hub_link.sv" -lines 178  // default: state_q <= LS_DRAIN;
coverage_off -file "*rtl/tj_rchain.sv" -lines 283  // default: state_q <= RC_IDLE;
coverage_off -file "*rtl/tj_regs.sv" -lines 510  // default: state_q <= ACC_IDLE;
coverage_off -file "*rtl/tj_sched_time.sv" -lines 153  // default: state_q <= TIME_IDLE;
coverage_off -file "*rtl/tj_tap.sv" -lines 91  // default: state_d = TEST_LOGIC_RESET;
coverage_off -file "*rtl/tj_tap_net.sv" -lines 324  // default: net_state_q <= NET_IDLE;
coverage_off -file "*rtl/tj_tap_regacc.sv" -lines 299  // default: acc_state_q <= ACC_IDLE;
