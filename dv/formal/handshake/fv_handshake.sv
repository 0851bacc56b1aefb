// Formal harness of the handshake crossing with two clocks and a reset on either side.
module fv_handshake #(
    parameter bit SRC_ASYNC_RESET = 1'b0,
    parameter bit DST_ASYNC_RESET = 1'b0,
    parameter bit RESETS          = 1'b1,  // either side may be reset after the start
    parameter bit FREE_CLOCKS     = 1'b0   // clocks may stop or run at any ratio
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

  localparam int LATE_EDGES = 2;  // destination edges that may still see a reset source's request
  localparam int PROGRESS_CYCLES = 40;  // destination cycles from a request to its delivery

  logic src_ready;
  logic src_done;
  logic src_drop;
  logic src_peer_rst;
  logic dst_valid;
  logic [3:0] dst_data;
  logic dst_peer_rst;

  tj_handshake #(
      .DATA_W         (4),
      .SRC_ASYNC_RESET(SRC_ASYNC_RESET),
      .DST_ASYNC_RESET(DST_ASYNC_RESET)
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
  // that word. A word stays live until its source is reset.
  logic accept;
  logic deliver;
  logic present;
  logic word_valid_q;
  logic word_live_q;
  logic [3:0] word_q;
  logic [2:0] base_q;
  logic [2:0] delivered_q;
  logic [2:0] taken;
  logic dst_valid_q;
  logic [5:0] epoch_q;  // source resets, counted past the depth of any run
  logic [5:0] epoch_seen_q;
  logic src_in_reset_q;
  logic [1:0] late_q;  // destination edges since the last source reset, saturating
  logic [5:0] wait_q;  // destination cycles a word waits to be presented
  logic pending;

  assign accept  = src_valid && src_ready && src_rst_n;
  assign deliver = dst_valid && dst_ready && dst_rst_n;
  assign present = dst_valid && !dst_valid_q;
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
      dst_valid_q <= 1'b0;
    end else begin
      dst_valid_q <= dst_valid;
      if (deliver) begin
        delivered_q <= delivered_q + 3'd1;
      end
    end
  end

  // RESET RECORDS
  // A source reset kills the word in flight. Destination edges are counted
  // from the first one after the reset, which is the first that can sample
  // the request low.
  if (SRC_ASYNC_RESET) begin : g_src_async
    always_ff @(negedge src_rst_n) begin
      epoch_q <= epoch_q + 6'd1;
    end

    always_ff @(posedge src_clk or negedge src_rst_n) begin
      if (!src_rst_n) begin
        word_live_q <= 1'b0;
      end else if (accept) begin
        word_live_q <= 1'b1;
      end
    end
  end else begin : g_src_sync
    always_ff @(posedge src_clk) begin
      src_in_reset_q <= !src_rst_n;
      if (!src_rst_n) begin
        if (!src_in_reset_q) epoch_q <= epoch_q + 6'd1;
        word_live_q <= 1'b0;
      end else if (accept) begin
        word_live_q <= 1'b1;
      end
    end
  end

  // PROGRESS
  // A word offered or in flight must be presented within PROGRESS_CYCLES
  // destination cycles unless a side is reset meanwhile.
  assign pending = (src_valid || u_handshake.src_req_q) && !dst_valid;

  always_ff @(posedge dst_clk) begin
    if (check_rst) begin
      epoch_seen_q <= epoch_q;
      late_q <= 2'd3;
      wait_q <= '0;
    end else begin
      epoch_seen_q <= epoch_q;
      if (epoch_q != epoch_seen_q) begin
        late_q <= 2'd1;
      end else if (late_q != 2'd3) begin
        late_q <= late_q + 2'd1;
      end
      if (epoch_q != epoch_seen_q || !src_rst_n || !dst_rst_n || !pending) begin
        wait_q <= '0;
      end else if (wait_q != '1) begin
        wait_q <= wait_q + 6'd1;
      end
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

  // Without FREE_CLOCKS each clock toggles at least every second step, so its
  // period is 2 to 4 steps. With it either clock may stop for any time.
  always_comb begin
    if (steps_q >= 3'd4 && !FREE_CLOCKS) begin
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
      a_valid_in_reset : assert (dst_rst_n || !dst_valid);
      a_taken_once : assert (!word_valid_q || taken <= 3'd1);
      if (deliver) begin
        a_deliver_accepted : assert (word_valid_q && taken == 3'd0);
        a_deliver_data : assert (dst_data == word_q);
      end
      if (present) begin
        a_present_live : assert (word_live_q || epoch_q != epoch_seen_q || late_q <= LATE_EDGES);
      end
      if (src_done && src_rst_n) begin
        a_done_delivered : assert (word_valid_q && taken == 3'd1);
      end
      if (!FREE_CLOCKS) begin
        a_progress : assert (wait_q < PROGRESS_CYCLES);
      end
      c_word_done : cover (src_done && taken == 3'd1);
      c_word_after_resets : cover (deliver && RESETS && late_q == 2'd3 && taken == 3'd0);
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
  s_present_live :
  assert property (@(posedge dst_clk) disable iff (check_rst) present |-> word_live_q || epoch_q != epoch_seen_q || late_q <= LATE_EDGES);
  s_progress :
  assert property (@(posedge dst_clk) disable iff (check_rst) wait_q < PROGRESS_CYCLES);
`endif

endmodule
