// Assertions across the hub: power held for every group a link port has outstanding.
module tj_hub_chk
  import tj_pkg::*;
#(
    parameter int N_CLUSTERS = 2
) (
    input logic                         clk,
    input logic                         rst_n,
    input net_status_t [N_CLUSTERS-1:0] link_status,
    input logic        [N_CLUSTERS-1:0] reserved,     // the scheduler holds the group's weight
    input logic                         boot_busy,
    input logic                         fuse_busy
);

  for (genvar c = 0; c < N_CLUSTERS; c++) begin : g_cluster
    a_power_held :
    assert property (@(posedge clk) disable iff (!rst_n) link_status[c].running |-> reserved[c]);
  end

  a_one_chain_owner :
  assert property (@(posedge clk) disable iff (!rst_n) !(boot_busy && fuse_busy));

endmodule

bind tj_top tj_hub_chk #(
    .N_CLUSTERS(N_CLUSTERS)
) u_hub_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .link_status(link_status),
    .reserved   (u_sched.running_q),
    .boot_busy  (boot_busy),
    .fuse_busy  (fuse_busy)
);
