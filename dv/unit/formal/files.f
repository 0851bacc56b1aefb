rtl/tj_pkg.sv
rtl/tj_chain_port_if.sv
rtl/tj_link_pipe.sv
rtl/tj_hub_chain_mux.sv
rtl/tj_sync2.sv
rtl/tj_handshake_side.sv
rtl/tj_handshake.sv
rtl/tj_rchain.sv
rtl/tj_collar.sv
rtl/chk/tj_rchain_chk.sv
rtl/chk/tj_handshake_chk.sv
rtl/chk/tj_collar_chk.sv
dv/formal/chain/fv_chain.sv
dv/formal/pipe/fv_pipe.sv
dv/formal/chainmux/fv_chainmux.sv
dv/formal/handshake/fv_handshake.sv
dv/unit/formal/tb_formal.sv
