rtl/tj_pkg.sv
rtl/tj_chain_if.sv
rtl/tj_chain_port_if.sv
rtl/tj_hub_chain.sv
rtl/tj_hub_chain_mux.sv
syn/hub/tj_hub_chain_syn.sv
