rtl/tj_pkg.sv
rtl/tj_hub_pkg.sv
rtl/tj_prog_if.sv
rtl/tj_march_if.sv
rtl/tj_bira_if.sv
rtl/tj_chain_if.sv
rtl/tj_chain_port_if.sv
rtl/tj_net_if.sv
rtl/tj_fuse_rd_if.sv
rtl/tj_launch_if.sv
rtl/tj_sched_if.sv
rtl/tj_regacc_if.sv
rtl/tj_link_pipe.sv
rtl/tj_march.sv
rtl/tj_bira_stage1.sv
rtl/tj_bira_sub.sv
rtl/tj_bira_pick.sv
rtl/tj_bira.sv
rtl/tj_rchain.sv
rtl/tj_group_seq.sv
rtl/tj_cluster_rx.sv
rtl/tj_cluster_up.sv
rtl/tj_cluster_diag.sv
rtl/tj_cluster_link.sv
rtl/tj_cluster.sv
rtl/tj_sched_cmp.sv
rtl/tj_sched_time.sv
rtl/tj_sched_scan.sv
rtl/tj_sched_form.sv
rtl/tj_sched_power.sv
rtl/tj_sched_pending.sv
rtl/tj_sched_result.sv
rtl/tj_sched.sv
rtl/tj_regs_prog.sv
rtl/tj_regs.sv
rtl/tj_hub_link_rx.sv
rtl/tj_hub_link_tx.sv
rtl/tj_hub_link_prog.sv
rtl/tj_hub_link.sv
rtl/tj_hub_chain.sv
rtl/tj_hub_chain_mux.sv
rtl/tj_top.sv
