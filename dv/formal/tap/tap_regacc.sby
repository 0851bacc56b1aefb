[tasks]
prove
cover

[options]
prove: mode bmc
prove: depth 56
cover: mode cover
cover: depth 40
multiclock on

[engines]
smtbmc bitwuzla

[script]
read_verilog -sv -formal fv_free.sv
read_slang --top fv_tap_regacc -D FORMAL tj_pkg.sv tj_regacc_if.sv fv_sync2_skew.sv tj_handshake_side.sv tj_handshake.sv tj_tap_regacc.sv fv_tap_regacc.sv
prep -top fv_tap_regacc
flatten
cutpoint w:u_regacc.shift_q
prep -top fv_tap_regacc

[files]
../handshake/fv_free.sv
../handshake/fv_sync2_skew.sv
../../../rtl/tj_pkg.sv
../../../rtl/tj_regacc_if.sv
../../../rtl/tj_handshake_side.sv
../../../rtl/tj_handshake.sv
../../../rtl/tj_tap_regacc.sv
fv_tap_regacc.sv
