// Flat-port shell that lays out one cluster's chain engine with the port owner mux behind it.
module tj_hub_chain_syn
  import tj_pkg::*;
#(
    parameter int N_MEMS = 4,
    // cluster 0 of tj_top's own default
    parameter logic [MAX_MEMS*TYPE_W-1:0] TYPE_MAP = 128'h2200
) (
    input logic clk,
    input logic rst_n,

    // REGISTER ACCESS
    input  logic                          access_req_i,
    input  chain_cmd_e                    access_cmd_i,
    input  logic        [ APB_DATA_W-1:0] access_wdata_i,
    output logic                          access_busy_o,
    output logic                          access_ack_o,
    output logic                          access_link_error_o,
    output logic        [ APB_DATA_W-1:0] access_rdata_o,
    output logic                          access_open_o,
    output logic                          access_error_o,
    output logic        [CHAIN_LEN_W-1:0] access_length_o,
    input  type_entry_t [      TYPES-1:0] type_table_i,
    input  logic                          taken_i,

    // LOADER PORT
    input  logic                          boot_sel_i,
    input  logic                          boot_cmd_req_i,
    input  link_chain_e                   boot_cmd_i,
    input  logic        [CHAIN_LEN_W-1:0] boot_cmd_length_i,
    output logic                          boot_cmd_busy_o,
    output logic                          boot_cmd_ack_o,
    output logic                          boot_cmd_refused_o,
    output logic                          boot_cmd_marker_ok_o,
    input  logic                          boot_release_req_i,
    output logic                          boot_release_sent_o,
    input  logic                          boot_shift_i,
    input  logic                          boot_shift_data_i,
    output logic                          boot_out_valid_o,
    output logic                          boot_out_data_o,
    output logic                          boot_ready_o,

    // FUSE CONTROLLER PORT
    input  logic                          fuse_sel_i,
    input  logic                          fuse_cmd_req_i,
    input  link_chain_e                   fuse_cmd_i,
    input  logic        [CHAIN_LEN_W-1:0] fuse_cmd_length_i,
    output logic                          fuse_cmd_busy_o,
    output logic                          fuse_cmd_ack_o,
    output logic                          fuse_cmd_refused_o,
    output logic                          fuse_cmd_marker_ok_o,
    input  logic                          fuse_release_req_i,
    output logic                          fuse_release_sent_o,
    input  logic                          fuse_shift_i,
    input  logic                          fuse_shift_data_i,
    output logic                          fuse_out_valid_o,
    output logic                          fuse_out_data_o,
    output logic                          fuse_ready_o,

    // LINK PORT
    output logic                          link_cmd_req_o,
    output link_chain_e                   link_cmd_o,
    output logic        [CHAIN_LEN_W-1:0] link_cmd_length_o,
    input  logic                          link_cmd_busy_i,
    input  logic                          link_cmd_ack_i,
    input  logic                          link_cmd_refused_i,
    input  logic                          link_cmd_marker_ok_i,
    output logic                          link_release_req_o,
    input  logic                          link_release_sent_i,
    output logic                          link_shift_o,
    output logic                          link_shift_data_o,
    input  logic                          link_out_valid_i,
    input  logic                          link_out_data_i,
    input  logic                          link_ready_i,
    input  logic                          link_accept_i
);

  tj_chain_if access ();
  tj_chain_port_if engine ();
  tj_chain_port_if boot ();
  tj_chain_port_if fuse ();
  tj_chain_port_if link ();

  // REGISTER ACCESS
  assign access.req = access_req_i;
  assign access.cmd = access_cmd_i;
  assign access.wdata = access_wdata_i;
  assign access_busy_o = access.busy;
  assign access_ack_o = access.ack;
  assign access_link_error_o = access.link_error;
  assign access_rdata_o = access.rdata;
  assign access_open_o = access.open;
  assign access_error_o = access.error;
  assign access_length_o = access.length;

  // LOADER PORT
  assign boot.cmd_req = boot_cmd_req_i;
  assign boot.cmd = boot_cmd_i;
  assign boot.cmd_length = boot_cmd_length_i;
  assign boot_cmd_busy_o = boot.cmd_busy;
  assign boot_cmd_ack_o = boot.cmd_ack;
  assign boot_cmd_refused_o = boot.cmd_refused;
  assign boot_cmd_marker_ok_o = boot.cmd_marker_ok;
  assign boot.release_req = boot_release_req_i;
  assign boot_release_sent_o = boot.release_sent;
  assign boot.shift = boot_shift_i;
  assign boot.shift_data = boot_shift_data_i;
  assign boot_out_valid_o = boot.out_valid;
  assign boot_out_data_o = boot.out_data;
  assign boot_ready_o = boot.ready;

  // FUSE CONTROLLER PORT
  assign fuse.cmd_req = fuse_cmd_req_i;
  assign fuse.cmd = fuse_cmd_i;
  assign fuse.cmd_length = fuse_cmd_length_i;
  assign fuse_cmd_busy_o = fuse.cmd_busy;
  assign fuse_cmd_ack_o = fuse.cmd_ack;
  assign fuse_cmd_refused_o = fuse.cmd_refused;
  assign fuse_cmd_marker_ok_o = fuse.cmd_marker_ok;
  assign fuse.release_req = fuse_release_req_i;
  assign fuse_release_sent_o = fuse.release_sent;
  assign fuse.shift = fuse_shift_i;
  assign fuse.shift_data = fuse_shift_data_i;
  assign fuse_out_valid_o = fuse.out_valid;
  assign fuse_out_data_o = fuse.out_data;
  assign fuse_ready_o = fuse.ready;

  // LINK PORT
  assign link_cmd_req_o = link.cmd_req;
  assign link_cmd_o = link.cmd;
  assign link_cmd_length_o = link.cmd_length;
  assign link.cmd_busy = link_cmd_busy_i;
  assign link.cmd_ack = link_cmd_ack_i;
  assign link.cmd_refused = link_cmd_refused_i;
  assign link.cmd_marker_ok = link_cmd_marker_ok_i;
  assign link_release_req_o = link.release_req;
  assign link.release_sent = link_release_sent_i;
  assign link_shift_o = link.shift;
  assign link_shift_data_o = link.shift_data;
  assign link.out_valid = link_out_valid_i;
  assign link.out_data = link_out_data_i;
  assign link.ready = link_ready_i;

  tj_hub_chain #(
      .N_MEMS  (N_MEMS),
      .TYPE_MAP(TYPE_MAP)
  ) u_chain (
      .clk         (clk),
      .rst_n       (rst_n),
      .access      (access),
      .port        (engine),
      .type_table_i(type_table_i),
      .taken_i     (taken_i)
  );

  tj_hub_chain_mux u_chain_mux (
      .clk          (clk),
      .rst_n        (rst_n),
      .boot_sel_i   (boot_sel_i),
      .fuse_sel_i   (fuse_sel_i),
      .boot         (boot),
      .fuse         (fuse),
      .engine       (engine),
      .link         (link),
      .link_accept_i(link_accept_i)
  );

endmodule
