// Bound assertions of the request and acknowledge crossing.
module tj_handshake_chk #(
    parameter int DATA_W          = 32,
    parameter bit SRC_ASYNC_RESET = 1'b0,
    parameter bit DST_ASYNC_RESET = 1'b0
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
    input logic              src_peer_echo,
    input logic              src_flag,
    input logic              src_accept,
    input logic [DATA_W-1:0] src_data_q,
    input logic              dst_clk,
    input logic              dst_rst_n,
    input logic              dst_valid_o,
    input logic              dst_ready_i,
    input logic [DATA_W-1:0] dst_data_o,
    input logic              dst_ack_q,
    input logic              dst_req,
    input logic              dst_flag,
    input logic              dst_peer_echo,
    input logic              dst_capture
);

  // RESET TRACKING
  // On an asynchronous side, reset_seen stays set from a reset until the next
  // clock edge, so a property that spans a reset between two edges is not
  // judged. Each side must see the echo of its own flag, with no request in
  // sight on the destination side, and then see it drop before it moves a word.
  logic src_reset_seen;
  logic src_echo_seen;
  logic src_recovered;
  logic src_off;
  logic dst_reset_seen;
  logic dst_echo_seen;
  logic dst_recovered;
  logic dst_off;

  if (SRC_ASYNC_RESET) begin : g_src_async
    always_ff @(posedge src_clk or negedge src_rst_n) begin
      if (!src_rst_n) begin
        src_reset_seen <= 1'b1;
        src_echo_seen  <= 1'b0;
        src_recovered  <= 1'b0;
      end else begin
        src_reset_seen <= 1'b0;
        if (src_flag && src_peer_echo) src_echo_seen <= 1'b1;
        if (src_echo_seen && !src_flag && !src_peer_echo) src_recovered <= 1'b1;
      end
    end
  end else begin : g_src_sync
    assign src_reset_seen = 1'b0;
    always_ff @(posedge src_clk) begin
      if (!src_rst_n) begin
        src_echo_seen <= 1'b0;
        src_recovered <= 1'b0;
      end else begin
        if (src_flag && src_peer_echo) src_echo_seen <= 1'b1;
        if (src_echo_seen && !src_flag && !src_peer_echo) src_recovered <= 1'b1;
      end
    end
  end

  if (DST_ASYNC_RESET) begin : g_dst_async
    always_ff @(posedge dst_clk or negedge dst_rst_n) begin
      if (!dst_rst_n) begin
        dst_reset_seen <= 1'b1;
        dst_echo_seen  <= 1'b0;
        dst_recovered  <= 1'b0;
      end else begin
        dst_reset_seen <= 1'b0;
        if (dst_flag && dst_peer_echo && !dst_req) dst_echo_seen <= 1'b1;
        if (dst_echo_seen && !dst_flag && !dst_peer_echo) dst_recovered <= 1'b1;
      end
    end
  end else begin : g_dst_sync
    assign dst_reset_seen = 1'b0;
    always_ff @(posedge dst_clk) begin
      if (!dst_rst_n) begin
        dst_echo_seen <= 1'b0;
        dst_recovered <= 1'b0;
      end else begin
        if (dst_flag && dst_peer_echo && !dst_req) dst_echo_seen <= 1'b1;
        if (dst_echo_seen && !dst_flag && !dst_peer_echo) dst_recovered <= 1'b1;
      end
    end
  end

  assign src_off = !src_rst_n || src_reset_seen;
  assign dst_off = !dst_rst_n || dst_reset_seen;

  // SOURCE SIDE
  src_accept_starts_request :
  assert property (@(posedge src_clk) disable iff (src_off) src_valid_i && src_ready_o |=> src_req_q)
  else $error("tj_handshake_chk: accepted word without a request");

  src_ready_only_when_idle :
  assert property (@(posedge src_clk) disable iff (src_off) src_ready_o |-> !src_req_q && !src_peer_flag)
  else $error("tj_handshake_chk: source ready with a request pending or the destination in reset");

  src_request_held :
  assert property (@(posedge src_clk) disable iff (src_off) src_req_q && !src_ack && !src_peer_flag |=> src_req_q)
  else $error("tj_handshake_chk: request withdrawn without acknowledge or destination reset");

  src_data_stable :
  assert property (@(posedge src_clk) disable iff (src_off) src_req_q |=> !src_req_q || $stable(src_data_q))
  else $error("tj_handshake_chk: source word changed under a pending request");

  src_accept_after_recovery :
  assert property (@(posedge src_clk) disable iff (src_off) src_accept |-> src_recovered)
  else $error("tj_handshake_chk: word accepted before the reset flag was echoed and dropped");

  src_done_or_drop :
  assert property (@(posedge src_clk) disable iff (src_off) !(src_done_o && src_drop_o))
  else $error("tj_handshake_chk: word both taken and dropped");

  // DESTINATION SIDE
  dst_valid_held :
  assert property (@(posedge dst_clk) disable iff (dst_off) dst_valid_o && !dst_ready_i |=> dst_valid_o && $stable(
      dst_data_o
  ))
  else $error("tj_handshake_chk: destination word withdrawn or changed before it was taken");

  dst_one_in_flight :
  assert property (@(posedge dst_clk) disable iff (dst_off) !(dst_valid_o && dst_ack_q))
  else $error("tj_handshake_chk: new word presented before the acknowledge completed");

  dst_capture_when_ready :
  assert property (@(posedge dst_clk) disable iff (dst_off) dst_capture |-> !dst_flag && dst_req)
  else $error("tj_handshake_chk: word captured during reset recovery");

  dst_capture_after_recovery :
  assert property (@(posedge dst_clk) disable iff (dst_off) dst_capture |-> dst_recovered)
  else $error("tj_handshake_chk: word taken before the reset flag was echoed and dropped");

  // The word seen by the destination never moves while its request is up.
  dst_sees_stable_word :
  assert property (@(posedge dst_clk) disable iff (dst_off) dst_req && $past(dst_req) |-> $stable(src_data_q))
  else $error("tj_handshake_chk: source word changed while the destination sees the request");

endmodule

bind tj_handshake tj_handshake_chk #(
    .DATA_W         (DATA_W),
    .SRC_ASYNC_RESET(SRC_ASYNC_RESET),
    .DST_ASYNC_RESET(DST_ASYNC_RESET)
) u_handshake_chk (.*);
