rtl/tj_pkg.sv
rtl/tj_march_if.sv
rtl/tj_march.sv
rtl/tj_group_seq.sv
syn/cluster/tj_seq_march_syn.sv
