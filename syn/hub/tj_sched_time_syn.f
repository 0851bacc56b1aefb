rtl/tj_pkg.sv
rtl/tj_prog_if.sv
rtl/tj_sched_time.sv
syn/hub/tj_sched_time_syn.sv
