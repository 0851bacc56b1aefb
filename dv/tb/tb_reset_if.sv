interface tb_reset_if (
    input logic clk
);
  import tj_pkg::*;

  // BLOCK RESET LINES
  // Each block sees the system reset of tb_sys_if ANDed with its own line.
  logic hub_rst_n;
  logic cluster_rst_n[MAX_CLUSTERS];  // shared with the cluster's collars
  logic down_pipe_rst_n[MAX_CLUSTERS];
  logic up_pipe_rst_n[MAX_CLUSTERS];

  initial begin
    hub_rst_n = 1'b1;
    foreach (cluster_rst_n[c]) begin
      cluster_rst_n[c] = 1'b1;
      down_pipe_rst_n[c] = 1'b1;
      up_pipe_rst_n[c] = 1'b1;
    end
  end
endinterface
