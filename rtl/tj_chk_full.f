rtl/chk/tj_handshake_chk.sv
rtl/chk/tj_tap_chk.sv
rtl/chk/tj_tap_regacc_chk.sv
rtl/chk/tj_tap_net_chk.sv
rtl/chk/tj_diag_chk.sv
