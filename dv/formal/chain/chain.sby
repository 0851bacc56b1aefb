[tasks]
prove
enable
plain

[options]
prove: mode prove
prove: depth 10
enable: mode bmc
enable: depth 50
plain: mode bmc
plain: depth 91

[engines]
prove: smtbmc yices
enable: abc bmc3
plain: abc bmc3

[script]
prove: read_slang --top fv_chain -D FORMAL tj_pkg.sv tj_rchain.sv tj_collar.sv fv_chain.sv
enable: read_slang --top fv_chain -D FORMAL -G LAYOUT=2 -G ENABLE_FAULTS=1 tj_pkg.sv tj_rchain.sv tj_collar.sv fv_chain.sv
plain: read_slang --top fv_chain -D FORMAL -G LAYOUT=2 -G ENABLE_FAULTS=1 -G PLAIN_ONLY=1 tj_pkg.sv tj_rchain.sv tj_collar.sv fv_chain.sv
prep -top fv_chain

[files]
../../../rtl/tj_pkg.sv
../../../rtl/tj_rchain.sv
../../../rtl/tj_collar.sv
fv_chain.sv
