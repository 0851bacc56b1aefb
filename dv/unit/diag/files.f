rtl/tj_pkg.sv
rtl/tj_regacc_if.sv
rtl/tj_ram_1p.sv
rtl/tj_diag.sv
rtl/chk/tj_diag_chk.sv
dv/unit/diag/tb_diag.sv
