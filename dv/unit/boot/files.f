rtl/tj_pkg.sv
rtl/tj_chain_port_if.sv
rtl/tj_fuse_rd_if.sv
rtl/tj_boot_pkg.sv
rtl/tj_boot_check.sv
rtl/tj_boot_stream.sv
rtl/tj_boot_layout.sv
rtl/tj_boot_store.sv
rtl/tj_boot_chains.sv
rtl/tj_boot.sv
rtl/chk/tj_boot_chk.sv
rtl/chk/tj_boot_stream_chk.sv
rtl/chk/tj_boot_store_chk.sv
rtl/chk/tj_boot_chains_chk.sv
dv/unit/boot/tb_boot_pkg.sv
dv/unit/boot/tb_boot_bench.sv
dv/unit/boot/tb_boot.sv
