-f rtl/tj_collar.f
rtl/chk/tj_collar_chk.sv
+incdir+dv/model
+incdir+dv/tb
dv/model/tj_dv_pkg.sv
dv/model/tj_solver_pkg.sv
dv/tb/tb_cfg_pkg.sv
dv/tb/tb_sram_pkg.sv
dv/tb/tb_fuse_pkg.sv
dv/tb/tb_fuse_model.sv
dv/tb/tb_link_pkg.sv
dv/tb/tb_power_pkg.sv
dv/tb/tb_apb_if.sv
dv/tb/tb_sys_if.sv
dv/tb/tb_reset_if.sv
dv/tb/tb_link_if.sv
dv/tb/tb_jtag_if.sv
dv/tb/tb_func_if.sv
dv/tb/tj_mem_model.sv
dv/tb/tb_power_check.sv
dv/tb/tb_env_pkg.sv
dv/tb/tb_tests_pkg.sv
dv/tb/tb_top.sv
dv/tb/tb_jtag_bitbang.c
