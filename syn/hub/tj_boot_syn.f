rtl/tj_pkg.sv
rtl/tj_boot_pkg.sv
rtl/tj_fuse_rd_if.sv
rtl/tj_chain_port_if.sv
rtl/tj_boot_check.sv
rtl/tj_boot_stream.sv
rtl/tj_boot_layout.sv
rtl/tj_boot_store.sv
rtl/tj_boot_chains.sv
rtl/tj_boot.sv
syn/hub/tj_boot_syn.sv
