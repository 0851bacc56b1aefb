+incdir+dv/model
rtl/tj_pkg.sv
dv/model/tj_dv_pkg.sv
dv/tb/tb_sram_pkg.sv
dv/unit/mem/tb_mem.sv
