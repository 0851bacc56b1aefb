rtl/tj_pkg.sv
rtl/tj_regacc_if.sv
rtl/tj_ram_1p.sv
rtl/tj_diag.sv
syn/hub/tj_diag_syn.sv
