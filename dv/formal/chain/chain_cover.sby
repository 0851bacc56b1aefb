[options]
mode cover
depth 40

[engines]
smtbmc bitwuzla

[script]
# The collar with a spare row and no spare column selects past its segment in a loop that never runs,
# which slang rejects as an out-of-range constant select.
read_slang -Wno-range-width-oob --top fv_chain -D FORMAL tj_pkg.sv tj_rchain.sv tj_collar.sv fv_chain.sv
prep -top fv_chain

[files]
../../../rtl/tj_pkg.sv
../../../rtl/tj_rchain.sv
../../../rtl/tj_collar.sv
fv_chain.sv
