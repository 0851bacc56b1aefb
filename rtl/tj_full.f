-f rtl/tj_min.f
rtl/tj_sync2.sv
rtl/tj_handshake_side.sv
rtl/tj_handshake.sv
rtl/tj_ram_1p.sv
rtl/tj_tap_regacc.sv
rtl/tj_tap_net.sv
rtl/tj_tap.sv
rtl/tj_diag.sv
rtl/tj_boot_pkg.sv
rtl/tj_boot_check.sv
rtl/tj_boot_stream.sv
rtl/tj_boot_layout.sv
rtl/tj_boot_store.sv
rtl/tj_boot_chains.sv
rtl/tj_boot.sv
rtl/tj_fuse_pkg.sv
rtl/tj_fuse_port.sv
rtl/tj_fuse_chain.sv
rtl/tj_fuse_write.sv
rtl/tj_fuse_seq.sv
rtl/tj_fuse_regs.sv
rtl/tj_fuse.sv
