// Assertions on one cluster's chain port owner mux: chain commands reach the link port only on a ready link.
module tj_hub_chain_mux_chk
  import tj_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic        ready,
    input logic        accept,
    input logic        owner_req,      // the owner's command, before the link state is seen
    input link_chain_e owner_cmd,
    input logic        link_req,
    input logic        cmd_busy,
    input logic        cmd_ack,
    input logic        cmd_refused,
    input logic        cmd_marker_ok
);

  // COMMANDS ON A READY LINK
  a_command_on_ready_link :
  assert property (@(posedge clk) disable iff (!rst_n) link_req |-> ready && accept);
  a_command_passed :
  assert property (@(posedge clk) disable iff (!rst_n) owner_req && accept |-> link_req);
  a_held_back_refused :
  assert property (@(posedge clk) disable iff (!rst_n) owner_req && !accept |=> cmd_busy ##1 cmd_ack && cmd_refused &&
      !cmd_marker_ok);

  // The link went down in the cycle before an UPDATE would have left.
  cov_chain_update_link_lost :
  cover property (@(posedge clk) disable iff (!rst_n) owner_req && owner_cmd == LCH_UPDATE && !accept && $past(accept));

endmodule

bind tj_hub_chain_mux tj_hub_chain_mux_chk u_hub_chain_mux_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .ready        (link.ready),
    .accept       (link_accept_i),
    .owner_req    (owner_req),
    .owner_cmd    (link.cmd),
    .link_req     (link.cmd_req),
    .cmd_busy     (cmd_busy),
    .cmd_ack      (cmd_ack),
    .cmd_refused  (cmd_refused),
    .cmd_marker_ok(cmd_marker_ok)
);
