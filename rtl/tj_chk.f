rtl/chk/tj_march_chk.sv
rtl/chk/tj_bira_chk.sv
rtl/chk/tj_rchain_chk.sv
rtl/chk/tj_cluster_chk.sv
rtl/chk/tj_cluster_link_chk.sv
rtl/chk/tj_cluster_diag_chk.sv
rtl/chk/tj_sched_chk.sv
rtl/chk/tj_regs_chk.sv
rtl/chk/tj_hub_link_chk.sv
rtl/chk/tj_hub_chk.sv
rtl/chk/tj_hub_chain_mux_chk.sv
