// Flat-port shell that lays out the TAP with both of its clock crossings.
module tj_tap_syn
  import tj_pkg::*;
#(
    parameter int N_CLUSTERS = 2
) (
    input logic clk,
    input logic rst_n,

    // JTAG
    input  logic tck,
    input  logic trst_n,
    input  logic tms,
    input  logic tdi,
    output logic tdo,
    output logic tdo_en,

    // REGISTER ACCESS
    output logic                  reg_req_o,
    output logic                  reg_write_o,
    output logic [APB_ADDR_W-1:0] reg_addr_o,
    output logic [APB_DATA_W-1:0] reg_wdata_o,
    input  logic                  reg_ack_i,
    input  logic [APB_DATA_W-1:0] reg_rdata_i,
    input  logic                  reg_error_i,

    // SEGMENT NETWORK
    input  logic [N_CLUSTERS-1:0][NET_STATUS_W-1:0] net_status_i,
    input  logic [N_CLUSTERS-1:0][    MAX_MEMS-1:0] net_enable_i,
    output logic                                    net_wr_req_o,
    output logic [ CLUSTER_W-1:0]                   net_wr_cluster_o,
    output logic [  MAX_MEMS-1:0]                   net_wr_mask_o,
    input  logic                                    net_wr_ack_i,
    input  logic                                    net_wr_error_i
);

  tj_regacc_if regacc ();
  tj_net_if #(.N_CLUSTERS(N_CLUSTERS)) net ();

  assign reg_req_o = regacc.req;
  assign reg_write_o = regacc.write;
  assign reg_addr_o = regacc.addr;
  assign reg_wdata_o = regacc.wdata;
  assign regacc.ack = reg_ack_i;
  assign regacc.rdata = reg_rdata_i;
  assign regacc.error = reg_error_i;

  assign net.status = net_status_i;
  assign net.enable = net_enable_i;
  assign net_wr_req_o = net.wr_req;
  assign net_wr_cluster_o = net.wr_cluster;
  assign net_wr_mask_o = net.wr_mask;
  assign net.wr_ack = net_wr_ack_i;
  assign net.wr_error = net_wr_error_i;

  tj_tap #(
      .N_CLUSTERS(N_CLUSTERS)
  ) u_tap (
      .clk   (clk),
      .rst_n (rst_n),
      .tck   (tck),
      .trst_n(trst_n),
      .tms   (tms),
      .tdi   (tdi),
      .tdo   (tdo),
      .tdo_en(tdo_en),
      .regacc(regacc.requester),
      .net   (net.tap)
  );

endmodule
