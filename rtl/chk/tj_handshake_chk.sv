// Bound assertions of the request and acknowledge crossing.
module tj_handshake_chk #(
    parameter int DATA_W = 32
) (
    input logic              src_clk,
    input logic              src_rst_n,
    input logic              src_valid_i,
    input logic              src_ready_o,
    input logic              src_done_o,
    input logic              src_drop_o,
    input logic              src_req_q,
    input logic              src_ack,
    input logic              src_peer_flag,
    input logic [DATA_W-1:0] src_data_q,
    input logic              dst_clk,
    input logic              dst_rst_n,
    input logic              dst_valid_o,
    input logic              dst_ready_i,
    input logic [DATA_W-1:0] dst_data_o,
    input logic              dst_ack_q,
    input logic              dst_req,
    input logic              dst_flag,
    input logic              dst_capture
);

  // SOURCE SIDE
  src_accept_starts_request :
  assert property (@(posedge src_clk) disable iff (!src_rst_n) src_valid_i && src_ready_o |=> src_req_q)
  else $error("tj_handshake_chk: accepted word without a request");

  src_ready_only_when_idle :
  assert property (@(posedge src_clk) disable iff (!src_rst_n) src_ready_o |-> !src_req_q && !src_peer_flag)
  else $error("tj_handshake_chk: source ready with a request pending or the destination in reset");

  src_request_held :
  assert property (@(posedge src_clk) disable iff (!src_rst_n) src_req_q && !src_ack && !src_peer_flag |=> src_req_q)
  else $error("tj_handshake_chk: request withdrawn without acknowledge or destination reset");

  src_data_stable :
  assert property (@(posedge src_clk) disable iff (!src_rst_n) src_req_q |=> !src_req_q || $stable(src_data_q))
  else $error("tj_handshake_chk: source word changed under a pending request");

  src_done_or_drop :
  assert property (@(posedge src_clk) disable iff (!src_rst_n) !(src_done_o && src_drop_o))
  else $error("tj_handshake_chk: word both taken and dropped");

  // DESTINATION SIDE
  dst_valid_held :
  assert property (@(posedge dst_clk) disable iff (!dst_rst_n) dst_valid_o && !dst_ready_i |=> dst_valid_o && $stable(
      dst_data_o
  ))
  else $error("tj_handshake_chk: destination word withdrawn or changed before it was taken");

  dst_one_in_flight :
  assert property (@(posedge dst_clk) disable iff (!dst_rst_n) !(dst_valid_o && dst_ack_q))
  else $error("tj_handshake_chk: new word presented before the acknowledge completed");

  dst_capture_when_ready :
  assert property (@(posedge dst_clk) disable iff (!dst_rst_n) dst_capture |-> !dst_flag && dst_req)
  else $error("tj_handshake_chk: word captured during reset recovery");

  // The word seen by the destination never moves while its request is up.
  dst_sees_stable_word :
  assert property (@(posedge dst_clk) disable iff (!dst_rst_n) dst_req && $past(dst_req) |-> $stable(src_data_q))
  else $error("tj_handshake_chk: source word changed while the destination sees the request");

endmodule

bind tj_handshake tj_handshake_chk #(.DATA_W(DATA_W)) u_handshake_chk (.*);
