rtl/tj_pkg.sv
rtl/tj_hub_pkg.sv
rtl/tj_march_if.sv
rtl/tj_bira_if.sv
rtl/tj_chain_if.sv
rtl/tj_march.sv
rtl/tj_rchain.sv
rtl/tj_group_seq.sv
rtl/tj_cluster_rx.sv
rtl/tj_cluster_up.sv
rtl/tj_cluster_link.sv
rtl/tj_cluster.sv
syn/cluster/tj_fold.sv
syn/cluster/tj_bira_fold.sv
syn/cluster/tj_cluster_diag_fold.sv
