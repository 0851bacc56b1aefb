[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang --top fv_chainmux -D FORMAL tj_pkg.sv tj_chain_port_if.sv tj_hub_chain_mux.sv fv_chainmux.sv
prep -top fv_chainmux

[files]
../../../rtl/tj_pkg.sv
../../../rtl/tj_chain_port_if.sv
../../../rtl/tj_hub_chain_mux.sv
fv_chainmux.sv
