rtl/chk/tj_handshake_chk.sv
rtl/chk/tj_tap_chk.sv
rtl/chk/tj_tap_regacc_chk.sv
rtl/chk/tj_tap_net_chk.sv
rtl/chk/tj_diag_chk.sv
rtl/chk/tj_boot_chk.sv
rtl/chk/tj_boot_stream_chk.sv
rtl/chk/tj_boot_store_chk.sv
rtl/chk/tj_boot_chains_chk.sv
rtl/chk/tj_fuse_chk.sv
rtl/chk/tj_fuse_chain_chk.sv
rtl/chk/tj_fuse_write_chk.sv
