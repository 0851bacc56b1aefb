+incdir+dv/model
rtl/tj_pkg.sv
rtl/tj_bira_if.sv
rtl/tj_bira_stage1.sv
rtl/tj_bira_sub.sv
rtl/tj_bira_pick.sv
rtl/tj_bira.sv
rtl/chk/tj_bira_chk.sv
dv/model/tj_solver_pkg.sv
dv/model/tj_dv_pkg.sv
dv/unit/bira/tb_bira_sys_if.sv
dv/unit/bira/tb_bira.sv
