// Cluster status and memory enable masks for the TAP's segment network (clk side).
interface tj_net_if #(
    parameter int N_CLUSTERS = 2
);
  import tj_pkg::*;

  logic [N_CLUSTERS-1:0][NET_STATUS_W-1:0] status;  // see net_status_t
  logic [N_CLUSTERS-1:0][MAX_MEMS-1:0]     enable;  // ENABLE[c] as the registers hold it

  // ENABLE WRITE
  logic                                    wr_req;  // held until wr_ack, low for at least the cycle after
  logic [CLUSTER_W-1:0]                    wr_cluster;
  logic [MAX_MEMS-1:0]                     wr_mask;
  logic                                    wr_ack;  // one cycle
  logic                                    wr_error;  // with wr_ack: absent cluster

  modport regs(output status, output enable, input wr_req, input wr_cluster, input wr_mask, output wr_ack, output wr_error);
  modport tap(input status, input enable, output wr_req, output wr_cluster, output wr_mask, input wr_ack, input wr_error);
endinterface
