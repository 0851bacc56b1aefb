rtl/tj_pkg.sv
rtl/tj_regacc_if.sv
rtl/tj_net_if.sv
rtl/tj_sync2.sv
rtl/tj_handshake_side.sv
rtl/tj_handshake.sv
rtl/tj_tap_regacc.sv
rtl/tj_tap_net.sv
rtl/tj_tap.sv
syn/hub/tj_tap_syn.sv
