rtl/tj_pkg.sv
rtl/tj_collar.sv
