rtl/tj_pkg.sv
rtl/tj_bira_if.sv
rtl/tj_bira_stage1.sv
rtl/tj_bira_sub.sv
rtl/tj_bira_pick.sv
rtl/tj_bira.sv
syn/bira/tj_bira_syn.sv
