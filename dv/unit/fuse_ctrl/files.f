+incdir+dv/model
rtl/tj_pkg.sv
dv/model/tj_dv_pkg.sv
rtl/tj_fuse_pkg.sv
rtl/tj_regacc_if.sv
rtl/tj_fuse_rd_if.sv
rtl/tj_chain_port_if.sv
rtl/tj_fuse_port.sv
rtl/tj_fuse_chain.sv
rtl/tj_fuse_write.sv
rtl/tj_fuse_seq.sv
rtl/tj_fuse_regs.sv
rtl/tj_fuse.sv
rtl/chk/tj_fuse_chk.sv
rtl/chk/tj_fuse_chain_chk.sv
rtl/chk/tj_fuse_write_chk.sv
dv/unit/fuse_ctrl/tb_fuse_ctrl.sv
