[options]
mode bmc
depth 56
multiclock on

[engines]
abc bmc3

[script]
read_slang --top fv_handshake -G SRC_ASYNC_RESET=0 -G FREE_CLOCKS=1 -D FORMAL tj_sync2.sv tj_handshake_side.sv tj_handshake.sv fv_handshake.sv
prep -top fv_handshake

[files]
../../../rtl/tj_sync2.sv
../../../rtl/tj_handshake_side.sv
../../../rtl/tj_handshake.sv
fv_handshake.sv
