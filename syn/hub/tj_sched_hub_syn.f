rtl/tj_pkg.sv
rtl/tj_sched_if.sv
rtl/tj_prog_if.sv
rtl/tj_launch_if.sv
rtl/tj_sched_cmp.sv
rtl/tj_sched_time.sv
rtl/tj_sched_scan.sv
rtl/tj_sched_form.sv
rtl/tj_sched_power.sv
rtl/tj_sched_pending.sv
rtl/tj_sched_result.sv
rtl/tj_sched.sv
syn/hub/tj_sched_hub_syn.sv
