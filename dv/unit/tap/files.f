rtl/tj_pkg.sv
rtl/tj_regacc_if.sv
rtl/tj_net_if.sv
rtl/tj_sync2.sv
rtl/tj_handshake_side.sv
rtl/tj_handshake.sv
rtl/tj_tap_regacc.sv
rtl/tj_tap_net.sv
rtl/tj_tap.sv
rtl/chk/tj_handshake_chk.sv
rtl/chk/tj_tap_chk.sv
rtl/chk/tj_tap_regacc_chk.sv
rtl/chk/tj_tap_net_chk.sv
dv/tb/tb_jtag_if.sv
dv/unit/tap/tb_tap.sv
