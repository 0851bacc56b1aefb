[options]
mode prove
depth 16

[engines]
smtbmc bitwuzla

[script]
read_slang --top fv_sched -D FORMAL tj_pkg.sv tj_prog_if.sv tj_chain_if.sv tj_net_if.sv tj_launch_if.sv tj_sched_if.sv tj_regacc_if.sv tj_sched_cmp.sv tj_sched_time.sv tj_sched_scan.sv tj_sched_form.sv tj_sched_power.sv tj_sched_pending.sv tj_sched_result.sv tj_sched.sv tj_regs_prog.sv tj_regs.sv fv_sched.sv
prep -top fv_sched
flatten
cutpoint w:u_sched.u_time.gtime_o w:u_sched.u_time.gwork_o
cutpoint w:u_sched.u_form.g_form_cmp[*].u_cmp.le_o w:u_sched.u_scan.u_crit_cmp.le_o
opt_clean

[files]
../../../rtl/tj_pkg.sv
../../../rtl/tj_prog_if.sv
../../../rtl/tj_chain_if.sv
../../../rtl/tj_net_if.sv
../../../rtl/tj_launch_if.sv
../../../rtl/tj_sched_if.sv
../../../rtl/tj_regacc_if.sv
../../../rtl/tj_sched_cmp.sv
../../../rtl/tj_sched_time.sv
../../../rtl/tj_sched_scan.sv
../../../rtl/tj_sched_form.sv
../../../rtl/tj_sched_power.sv
../../../rtl/tj_sched_pending.sv
../../../rtl/tj_sched_result.sv
../../../rtl/tj_sched.sv
../../../rtl/tj_regs_prog.sv
../../../rtl/tj_regs.sv
fv_sched.sv
