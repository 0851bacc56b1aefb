// Formal harness of the handshake crossing with two clocks and a reset on either side.
module fv_handshake #(
    parameter bit SRC_ASYNC_RESET = 1'b0,
    parameter bit DST_ASYNC_RESET = 1'b0,
    parameter bit RESETS          = 1'b1,  // either side may be reset after the start
    parameter bit FREE_CLOCKS     = 1'b0,  // clocks may stop or run at any ratio
    parameter bit MIXED_SAMPLES   = 1'b0   // synchronizer model that samples changing buses mixed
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

  // A mixed sample can hold back every bit of one field for a cycle, so with
  // MIXED_SAMPLES each bound below that counts synchronizer edges gets one more.
  localparam int LATE_EDGES = MIXED_SAMPLES ? 3 : 2;  // destination edges that may still see a reset source's request
  localparam int PRESENT_CYCLES = MIXED_SAMPLES ? 4 : 3;  // destination cycles from acceptance to presentation
  localparam int VOID_EDGES = MIXED_SAMPLES ? 3 : 2;  // source edges a destination reset takes to stop acceptance
  localparam int STEP_ROUNDS = 6;  // rounds a recovery step may take
  localparam int NOTICE_ROUNDS = 3;  // rounds until both sides see the other ready
  localparam int READY_ROUNDS = 8;  // rounds from a delivery until the source is ready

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
  // Each side counts its resets in an epoch. A source reset kills the word
  // in flight. Destination edges are counted from the first one after a
  // source reset, which is the first that can sample the request low.
  logic [3:0] epoch_q;  // source resets, wrapping
  logic [3:0] epoch_seen_q;
  logic [3:0] dst_epoch_q;
  logic [3:0] dst_epoch_seen_q;
  logic reset_since;  // a reset since the previous destination edge
  logic [2:0] late_q;  // destination edges since the last source reset, saturating
  logic src_held;  // source state held in reset
  logic dst_held;

  if (SRC_ASYNC_RESET) begin : g_src_async
    assign src_held = !src_rst_n;

    always_ff @(negedge src_rst_n) begin
      epoch_q <= epoch_q + 4'd1;
    end

    always_ff @(posedge src_clk or negedge src_rst_n) begin
      if (!src_rst_n) begin
        word_live_q <= 1'b0;
      end else if (accept) begin
        word_live_q <= 1'b1;
      end
    end
  end else begin : g_src_sync
    logic src_in_reset_q;

    // A synchronous reset holds the state from the edge that samples it low
    // to the edge that samples it high.
    assign src_held = !src_rst_n || src_in_reset_q;

    always_ff @(posedge src_clk) begin
      src_in_reset_q <= !src_rst_n;
      if (!src_rst_n) begin
        if (!src_in_reset_q) epoch_q <= epoch_q + 4'd1;
        word_live_q <= 1'b0;
      end else if (accept) begin
        word_live_q <= 1'b1;
      end
    end
  end

  if (DST_ASYNC_RESET) begin : g_dst_async
    assign dst_held = !dst_rst_n;

    always_ff @(negedge dst_rst_n) begin
      dst_epoch_q <= dst_epoch_q + 4'd1;
    end
  end else begin : g_dst_sync
    logic dst_in_reset_q;

    assign dst_held = !dst_rst_n || dst_in_reset_q;

    always_ff @(posedge dst_clk) begin
      dst_in_reset_q <= !dst_rst_n;
      if (!dst_rst_n && !dst_in_reset_q) dst_epoch_q <= dst_epoch_q + 4'd1;
    end
  end

  assign reset_since = epoch_q != epoch_seen_q || dst_epoch_q != dst_epoch_seen_q;

  // Resets after the start, for the covers
  logic src_reset_later_q;
  logic dst_reset_later_q;

  always_ff @(posedge src_clk) begin
    if (check_rst) begin
      src_reset_later_q <= 1'b0;
    end else if (src_held) begin
      src_reset_later_q <= 1'b1;
    end
  end

  always_ff @(posedge dst_clk) begin
    if (check_rst) begin
      dst_reset_later_q <= 1'b0;
    end else if (dst_held) begin
      dst_reset_later_q <= 1'b1;
    end
  end

  always_ff @(posedge dst_clk) begin
    epoch_seen_q <= epoch_q;
    dst_epoch_seen_q <= dst_epoch_q;
    if (check_rst) begin
      late_q <= '1;
    end else if (epoch_q != epoch_seen_q) begin
      late_q <= 3'd1;
    end else if (late_q != '1) begin
      late_q <= late_q + 3'd1;
    end
  end

  // ROUNDS
  // A round ends at a destination edge that follows at least one source edge
  // since the previous destination edge, so it holds an edge of each clock.
  // The source count is wide enough for any clock ratio up to 3.
  logic [1:0] src_edges_q;
  logic [1:0] src_edges_seen_q;
  logic round;

  always_ff @(posedge src_clk) begin
    src_edges_q <= src_edges_q + 2'd1;
  end

  always_ff @(posedge dst_clk) begin
    src_edges_seen_q <= src_edges_q;
  end

  assign round = src_edges_q != src_edges_seen_q;

  // PRESENTATION
  // A word counts from its acceptance until it is presented, unless its
  // source is reset or the destination is reset after the VOID_EDGES-th source
  // edge before the acceptance. A reset that late reaches the source's
  // synchronizer too late to stop the acceptance, and the word is dropped.
  logic word_toggle_q;  // flips at each acceptance
  logic presented_toggle_q;  // follows word_toggle_q once the word is presented or void
  logic [3:0] dst_epoch_first_q;  // destination epoch at the last three source edges
  logic [3:0] dst_epoch_second_q;
  logic [3:0] dst_epoch_third_q;
  logic [3:0] word_dst_epoch_q;
  logic word_void;
  logic word_waiting;
  logic [2:0] present_wait_q;  // destination cycles a live word has waited

  always_ff @(posedge src_clk) begin
    dst_epoch_first_q  <= dst_epoch_q;
    dst_epoch_second_q <= dst_epoch_first_q;
    dst_epoch_third_q  <= dst_epoch_second_q;
    if (check_rst) begin
      word_toggle_q <= 1'b0;
    end else if (accept) begin
      word_toggle_q <= !word_toggle_q;
      word_dst_epoch_q <= VOID_EDGES == 3 ? dst_epoch_third_q : dst_epoch_second_q;
    end
  end

  assign word_void = !word_live_q || word_dst_epoch_q != dst_epoch_q;
  assign word_waiting = word_toggle_q != presented_toggle_q && !word_void && !dst_held && !dst_valid;

  always_ff @(posedge dst_clk) begin
    if (check_rst) begin
      presented_toggle_q <= 1'b0;
      present_wait_q <= '0;
    end else begin
      if (dst_valid || word_void) begin
        presented_toggle_q <= word_toggle_q;
      end
      if (!word_waiting) begin
        present_wait_q <= '0;
      end else if (present_wait_q != '1) begin
        present_wait_q <= present_wait_q + 3'd1;
      end
    end
  end

  // READY AGAIN
  // After a delivery the source owes a ready cycle, unless a side is reset
  // or the word outlived a reset of its source, whose recovery comes first.
  logic taken_toggle_q;  // flips at each delivery
  logic opened_toggle_q;  // follows taken_toggle_q at the next ready source cycle
  logic [3:0] taken_epoch_q;
  logic [3:0] taken_dst_epoch_q;
  logic taken_live_q;  // the delivered word's source had not been reset
  logic ready_owed;
  logic [3:0] ready_wait_q;  // rounds since the delivery

  always_ff @(posedge dst_clk) begin
    if (check_rst) begin
      taken_toggle_q <= 1'b0;
    end else if (deliver) begin
      taken_toggle_q <= !taken_toggle_q;
      taken_epoch_q <= epoch_q;
      taken_dst_epoch_q <= dst_epoch_q;
      taken_live_q <= word_live_q;
    end
  end

  always_ff @(posedge src_clk) begin
    if (check_rst) begin
      opened_toggle_q <= 1'b0;
    end else if (src_ready) begin
      opened_toggle_q <= taken_toggle_q;
    end
  end

  assign ready_owed = taken_toggle_q != opened_toggle_q && taken_live_q && taken_epoch_q == epoch_q &&
      taken_dst_epoch_q == dst_epoch_q && !src_held && !dst_held;

  always_ff @(posedge dst_clk) begin
    if (check_rst || !ready_owed) begin
      ready_wait_q <= '0;
    end else if (round && ready_wait_q != '1) begin
      ready_wait_q <= ready_wait_q + 4'd1;
    end
  end

  // RECOVERY
  // A side that is recovering must take its next step within one round trip,
  // counted in rounds from its last step or the later end of the resets.
  // Rounds in which the destination presents a word are not counted, because
  // it mirrors nothing then and waits on its user. Once neither side is
  // recovering, both must see the other as ready within NOTICE_ROUNDS.
  logic [2:0] src_steps_seen_q;
  logic [2:0] dst_steps_seen_q;
  logic step_stall;
  logic [2:0] src_step_wait_q;  // rounds since the source last stepped
  logic [2:0] dst_step_wait_q;
  logic [1:0] notice_wait_q;  // rounds since both sides ended recovery

  assign step_stall = src_held || dst_held || reset_since || dst_valid;

  always_ff @(posedge dst_clk) begin
    src_steps_seen_q <= u_handshake.src_steps_q;
    dst_steps_seen_q <= u_handshake.dst_steps_q;
    if (check_rst || step_stall || u_handshake.src_steps_q != src_steps_seen_q || !u_handshake.src_recovering_q) begin
      src_step_wait_q <= '0;
    end else if (round && src_step_wait_q != '1) begin
      src_step_wait_q <= src_step_wait_q + 3'd1;
    end
    if (check_rst || step_stall || u_handshake.dst_steps_q != dst_steps_seen_q || !u_handshake.dst_recovering_q) begin
      dst_step_wait_q <= '0;
    end else if (round && dst_step_wait_q != '1) begin
      dst_step_wait_q <= dst_step_wait_q + 3'd1;
    end
    if (check_rst || step_stall || u_handshake.src_recovering_q || u_handshake.dst_recovering_q ||
        !src_peer_rst && !dst_peer_rst) begin
      notice_wait_q <= '0;
    end else if (round && notice_wait_q != '1) begin
      notice_wait_q <= notice_wait_q + 2'd1;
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
      a_present_in_time : assert (present_wait_q <= PRESENT_CYCLES);
      if (!FREE_CLOCKS) begin
        a_ready_in_time : assert (ready_wait_q < READY_ROUNDS);
        a_step_in_time : assert (src_step_wait_q < STEP_ROUNDS && dst_step_wait_q < STEP_ROUNDS);
        a_notice_in_time : assert (notice_wait_q < NOTICE_ROUNDS);
      end
      c_word_done : cover (src_done && taken == 3'd1);
      c_word_after_resets : cover (deliver && RESETS && late_q > LATE_EDGES && taken == 3'd0);
      c_word_after_src_reset : cover (deliver && word_live_q && src_reset_later_q && taken == 3'd0);
      c_word_after_dst_reset : cover (deliver && dst_reset_later_q && taken == 3'd0);
      c_present_slowest : cover (present && present_wait_q == PRESENT_CYCLES);
      if (!FREE_CLOCKS) begin
        c_step_slowest : cover (src_step_wait_q == STEP_ROUNDS - 1 || dst_step_wait_q == STEP_ROUNDS - 1);
        c_notice_slowest : cover (notice_wait_q == NOTICE_ROUNDS - 1);
      end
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
  s_present_in_time :
  assert property (@(posedge dst_clk) disable iff (check_rst) present_wait_q <= PRESENT_CYCLES);
  s_ready_in_time :
  assert property (@(posedge dst_clk) disable iff (check_rst) ready_wait_q < READY_ROUNDS);
  s_step_in_time :
  assert property (@(posedge dst_clk) disable iff (check_rst) src_step_wait_q < STEP_ROUNDS && dst_step_wait_q < STEP_ROUNDS);
  s_notice_in_time :
  assert property (@(posedge dst_clk) disable iff (check_rst) notice_wait_q < NOTICE_ROUNDS);
`endif

endmodule
