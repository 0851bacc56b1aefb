-f rtl/tj_chk.f
-f dv/tb/bench.f
dv/tb/tb_cover.sv
