rtl/tj_pkg.sv
rtl/tj_hub_pkg.sv
rtl/tj_prog_if.sv
rtl/tj_launch_if.sv
rtl/tj_chain_port_if.sv
rtl/tj_hub_link_rx.sv
rtl/tj_hub_link_tx.sv
rtl/tj_hub_link_prog.sv
rtl/tj_hub_link.sv
syn/hub/tj_hub_link_syn.sv
