rtl/tj_pkg.sv
rtl/tj_bira_if.sv
rtl/tj_bira_stage1.sv
rtl/tj_bira_sub.sv
rtl/tj_bira_pick.sv
rtl/tj_bira.sv
rtl/chk/tj_bira_chk.sv
dv/formal/bira/fv_bira.sv
dv/unit/bira_formal/tb_bira_formal.sv
