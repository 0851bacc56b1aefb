// Formal harness of the handshake crossing with two free clocks and a reset on either side.
module fv_handshake #(
    parameter bit SRC_ASYNC_RESET = 1'b0,
    parameter bit RESETS = 1'b1  // either side may be reset after the start
) (
    input logic       src_clk,
    input logic       src_rst_n,
    input logic       src_valid,
    input logic [3:0] src_data,
    input logic       dst_clk,
    input logic       dst_rst_n,
    input logic       dst_ready,
    input logic       check_rst   // clears the records below, at the start only
);

  logic src_ready;
  logic src_done;
  logic src_drop;
  logic src_peer_rst;
  logic dst_valid;
  logic [3:0] dst_data;
  logic dst_peer_rst;

  tj_handshake #(
      .DATA_W         (4),
      .SRC_HOLD       (10),
      .DST_HOLD       (10),
      .SRC_ASYNC_RESET(SRC_ASYNC_RESET),
      .DST_ASYNC_RESET(1'b0)
  ) u_handshake (
      .src_clk       (src_clk),
      .src_rst_n     (src_rst_n),
      .src_valid_i   (src_valid),
      .src_ready_o   (src_ready),
      .src_data_i    (src_data),
      .src_done_o    (src_done),
      .src_drop_o    (src_drop),
      .src_peer_rst_o(src_peer_rst),
      .dst_clk       (dst_clk),
      .dst_rst_n     (dst_rst_n),
      .dst_valid_o   (dst_valid),
      .dst_ready_i   (dst_ready),
      .dst_data_o    (dst_data),
      .dst_peer_rst_o(dst_peer_rst)
  );

  // WORD IN FLIGHT
  // The source side notes each word it hands over and how many words the
  // destination had taken by then, so every later delivery can be matched to
  // that word.
  logic accept;
  logic deliver;
  logic word_valid_q;
  logic [3:0] word_q;
  logic [2:0] base_q;
  logic [2:0] delivered_q;
  logic [2:0] taken;

  assign accept  = src_valid && src_ready && src_rst_n;
  assign deliver = dst_valid && dst_ready && dst_rst_n;
  assign taken   = delivered_q - base_q;

  always_ff @(posedge src_clk) begin
    if (check_rst) begin
      word_valid_q <= 1'b0;
      base_q <= '0;
    end else if (accept) begin
      word_valid_q <= 1'b1;
      word_q <= src_data;
      base_q <= delivered_q;
    end
  end

  always_ff @(posedge dst_clk) begin
    if (check_rst) begin
      delivered_q <= '0;
    end else if (deliver) begin
      delivered_q <= delivered_q + 3'd1;
    end
  end

`ifdef FORMAL
  // START
  // Both sides are in reset for the first clock edge of each.
  (* gclk *) logic global_clock;
  logic [2:0] steps_q = '0;

  logic [1:0] src_clk_q;
  logic [1:0] dst_clk_q;

  always_ff @(posedge global_clock) begin
    if (steps_q != '1) begin
      steps_q <= steps_q + 3'd1;
    end
    src_clk_q <= {src_clk_q[0], src_clk};
    dst_clk_q <= {dst_clk_q[0], dst_clk};
  end

  // Both clocks run, each toggling at least every second step, so their
  // periods are 2 to 4 steps and the hold counts cover the crossing.
  always_comb begin
    if (steps_q >= 3'd4) begin
      assume (!(src_clk_q == {2{src_clk}}) && !(dst_clk_q == {2{dst_clk}}));
    end
  end

  always_comb begin
    assume (check_rst == (steps_q < 3'd4));
    if (steps_q >= 3'd4 && !RESETS) begin
      assume (src_rst_n && dst_rst_n);
    end
    if (steps_q < 3'd4) begin
      assume (!src_rst_n && !dst_rst_n);
      assume (src_clk == steps_q[0] && dst_clk == steps_q[0]);
    end
  end

  // PROPERTIES
  always_comb begin
    if (steps_q >= 3'd4) begin
      a_ready_in_reset : assert (src_rst_n || !src_ready);
      a_taken_once : assert (!word_valid_q || taken <= 3'd1);
      if (deliver) begin
        a_deliver_accepted : assert (word_valid_q && taken == 3'd0);
        a_deliver_data : assert (dst_data == word_q);
      end
      if (src_done && src_rst_n) begin
        a_done_delivered : assert (word_valid_q && taken == 3'd1);
      end
      c_word_done : cover (src_done && taken == 3'd1);
    end
  end
`else
  // SIMULATION FORMS
  s_taken_once_src :
  assert property (@(posedge src_clk) disable iff (check_rst) word_valid_q |-> taken <= 3'd1);
  s_taken_once_dst :
  assert property (@(posedge dst_clk) disable iff (check_rst) word_valid_q |-> taken <= 3'd1);
  s_deliver_accepted :
  assert property (@(posedge dst_clk) disable iff (check_rst) deliver |-> word_valid_q && taken == 3'd0);
  s_deliver_data :
  assert property (@(posedge dst_clk) disable iff (check_rst) deliver |-> dst_data == word_q);
  s_done_delivered :
  assert property (@(posedge src_clk) disable iff (check_rst) src_done && src_rst_n |-> word_valid_q && taken == 3'd1);
`endif

endmodule
