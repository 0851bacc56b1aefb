// Assertions on the ENABLE writes and snapshots of the TAP segment network.
module tj_tap_net_chk
  import tj_pkg::*;
#(
    parameter int N_CLUSTERS = 2
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 tck,
    input logic                 trst_n,
    input logic                 wr_req,
    input logic [CLUSTER_W-1:0] wr_cluster,
    input logic [ MAX_MEMS-1:0] wr_mask,
    input logic                 wr_ack,
    input logic                 wr_error,
    input logic                 resp_src_valid,
    input logic                 resp_src_ready,
    input logic                 req_dst_valid,
    input logic                 outstanding_q,
    input logic                 resp_match
);

  // RESET SEEN
  // Set from TRST until the next rising edge of tck, so a property that spans
  // an asynchronous reset is not judged.
  logic reset_seen;
  logic tck_off;

  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) reset_seen <= 1'b1;
    else reset_seen <= 1'b0;
  end

  assign tck_off = !trst_n || reset_seen;

  // ENABLE WRITES
  a_wr_held :
  assert property (@(posedge clk) disable iff (!rst_n) wr_req && !wr_ack |=> wr_req && $stable(
      wr_cluster
  ) && $stable(
      wr_mask
  ))
  else $error("tj_tap_net_chk: ENABLE write dropped or changed before its ack");

  a_wr_gap :
  assert property (@(posedge clk) disable iff (!rst_n) wr_ack |=> !wr_req)
  else $error("tj_tap_net_chk: ENABLE write not dropped after its ack");

  a_wr_present :
  assert property (@(posedge clk) disable iff (!rst_n) wr_req |-> 32'(wr_cluster) < N_CLUSTERS)
  else $error("tj_tap_net_chk: ENABLE write to an absent cluster");

  a_wr_no_error :
  assert property (@(posedge clk) disable iff (!rst_n) wr_ack |-> !wr_error)
  else $error("tj_tap_net_chk: ENABLE write refused");

  a_wr_from_word :
  assert property (@(posedge clk) disable iff (!rst_n) wr_req |-> req_dst_valid)
  else $error("tj_tap_net_chk: ENABLE write without a request word");

  // SNAPSHOTS
  a_snapshot_after_writes :
  assert property (@(posedge clk) disable iff (!rst_n) resp_src_valid && resp_src_ready |-> !wr_req && !$past(wr_ack))
  else $error("tj_tap_net_chk: snapshot taken before the last write settled");

  a_snapshot_outstanding :
  assert property (@(posedge tck) disable iff (tck_off) resp_match |-> outstanding_q)
  else $error("tj_tap_net_chk: snapshot taken with no request outstanding");

endmodule

bind tj_tap_net tj_tap_net_chk #(
    .N_CLUSTERS(N_CLUSTERS)
) u_tap_net_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .tck           (tck),
    .trst_n        (trst_n),
    .wr_req        (net.wr_req),
    .wr_cluster    (net.wr_cluster),
    .wr_mask       (net.wr_mask),
    .wr_ack        (net.wr_ack),
    .wr_error      (net.wr_error),
    .resp_src_valid(resp_src_valid),
    .resp_src_ready(resp_src_ready),
    .req_dst_valid (req_dst_valid),
    .outstanding_q (outstanding_q),
    .resp_match    (resp_match)
);
