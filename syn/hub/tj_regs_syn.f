rtl/tj_pkg.sv
rtl/tj_regacc_if.sv
rtl/tj_net_if.sv
rtl/tj_sched_if.sv
rtl/tj_prog_if.sv
rtl/tj_chain_if.sv
rtl/tj_regs_prog.sv
rtl/tj_regs.sv
syn/hub/tj_regs_syn.sv
