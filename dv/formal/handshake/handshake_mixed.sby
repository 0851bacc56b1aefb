[tasks]
sync
async
dst_async

[options]
mode bmc
depth 56
multiclock on

[engines]
sync: abc bmc3
async: abc bmc3
# bmc3 slows by about a third per step past step 40 on this task, bitwuzla does not
dst_async: smtbmc bitwuzla

[script]
read_verilog -sv -formal fv_free.sv
sync: read_slang --top fv_handshake -G SRC_ASYNC_RESET=0 -G FREE_CLOCKS=1 -G MIXED_SAMPLES=1 -D FORMAL fv_sync2_skew.sv tj_handshake_side.sv tj_handshake.sv fv_handshake.sv
async: read_slang --top fv_handshake -G SRC_ASYNC_RESET=1 -G FREE_CLOCKS=1 -G MIXED_SAMPLES=1 -D FORMAL fv_sync2_skew.sv tj_handshake_side.sv tj_handshake.sv fv_handshake.sv
dst_async: read_slang --top fv_handshake -G DST_ASYNC_RESET=1 -G FREE_CLOCKS=1 -G MIXED_SAMPLES=1 -D FORMAL fv_sync2_skew.sv tj_handshake_side.sv tj_handshake.sv fv_handshake.sv
prep -top fv_handshake

[files]
fv_free.sv
fv_sync2_skew.sv
../../../rtl/tj_handshake_side.sv
../../../rtl/tj_handshake.sv
fv_handshake.sv
