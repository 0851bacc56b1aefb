[options]
mode cover
depth 52

[engines]
smtbmc yices

[script]
read_slang --top fv_chain -D FORMAL -G LAYOUT=2 -G ENABLE_FAULTS=1 tj_pkg.sv tj_rchain.sv tj_collar.sv fv_chain.sv
prep -top fv_chain

[files]
../../../rtl/tj_pkg.sv
../../../rtl/tj_rchain.sv
../../../rtl/tj_collar.sv
fv_chain.sv
