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
    input logic [DATA_W-1:0] src_data_i,
    input logic              src_done_o,
    input logic              src_drop_o,
    input logic              src_req_q,
    input logic              src_ack,
    input logic              src_peer_recovering,
    input logic              src_recovering_q,
    input logic [       2:0] src_steps_q,
    input logic              src_step_q,
    input logic              src_mirror_q,
    input logic              src_peer_mirror,
    input logic              src_accept,
    input logic [DATA_W-1:0] src_data_q,
    input logic              dst_clk,
    input logic              dst_rst_n,
    input logic              dst_valid_o,
    input logic              dst_ready_i,
    input logic [DATA_W-1:0] dst_data_o,
    input logic              dst_ack_q,
    input logic              dst_valid_q,
    input logic              dst_req,
    input logic              dst_peer_recovering,
    input logic              dst_recovering_q,
    input logic [       2:0] dst_steps_q,
    input logic              dst_step_q,
    input logic              dst_mirror_q,
    input logic              dst_peer_mirror,
    input logic              dst_capture
);

  localparam logic [2:0] RECOVERY_STEPS = 3'd6;
  localparam logic [1:0] LATE_EDGES = 2'd2;  // destination edges that may still see a reset source's request
  localparam logic [2:0] PRESENT_CYCLES = 3'd3;  // destination cycles from acceptance to presentation

  // RESET TRACKING
  // On an asynchronous side, reset_seen stays set from a reset until the next
  // clock edge, so a property that spans a reset between two edges is not
  // judged. A side is steady at an edge when no reset acted since the edge
  // before, so a change over that cycle was made by the logic and not by a
  // reset of one cycle.
  logic src_reset_seen;
  logic src_off;
  logic src_steady;
  logic dst_reset_seen;
  logic dst_off;
  logic dst_steady;

  if (SRC_ASYNC_RESET) begin : g_src_async
    always_ff @(posedge src_clk or negedge src_rst_n) begin
      if (!src_rst_n) src_reset_seen <= 1'b1;
      else src_reset_seen <= 1'b0;
    end

    assign src_steady = !src_reset_seen;
  end else begin : g_src_sync
    logic src_rst_q;

    always_ff @(posedge src_clk) src_rst_q <= src_rst_n;

    assign src_reset_seen = 1'b0;
    assign src_steady = src_rst_q;
  end

  if (DST_ASYNC_RESET) begin : g_dst_async
    always_ff @(posedge dst_clk or negedge dst_rst_n) begin
      if (!dst_rst_n) dst_reset_seen <= 1'b1;
      else dst_reset_seen <= 1'b0;
    end

    assign dst_steady = !dst_reset_seen;
  end else begin : g_dst_sync
    logic dst_rst_q;

    always_ff @(posedge dst_clk) dst_rst_q <= dst_rst_n;

    assign dst_reset_seen = 1'b0;
    assign dst_steady = dst_rst_q;
  end

  assign src_off = !src_rst_n || src_reset_seen;
  assign dst_off = !dst_rst_n || dst_reset_seen;

  // WORD RECORDS
  // Records start from known values and are never reset, because either side
  // can be reset alone with a word in flight. Each word handed over notes how
  // many words the destination had taken, and a source reset ends its life.
  // verilator lint_off PROCASSINIT
  logic word_valid_q = 1'b0;
  logic word_live_q = 1'b0;
  logic [DATA_W-1:0] word_q;
  logic [2:0] base_q = '0;
  logic [2:0] delivered_q = '0;
  logic [2:0] taken;
  logic [5:0] epoch_q = '0;
  logic [5:0] epoch_seen_q = '0;
  logic [1:0] late_q = 2'd3;
  logic [5:0] dst_epoch_q = '0;
  logic [5:0] dst_epoch_first_q = '0;  // destination epoch at the last two source edges
  logic [5:0] dst_epoch_second_q = '0;
  logic [5:0] word_dst_epoch_q = '0;
  logic word_toggle_q = 1'b0;  // flips at each acceptance
  logic presented_toggle_q = 1'b0;  // follows word_toggle_q once the word is presented or void
  logic [2:0] wait_q = '0;
  logic dst_valid_was_q = 1'b0;
  // verilator lint_on PROCASSINIT
  logic deliver;
  logic present;
  logic word_void;
  logic waiting;

  assign deliver   = dst_valid_o && dst_ready_i;
  assign present   = dst_valid_o && !dst_valid_was_q;
  assign taken     = delivered_q - base_q;

  // A word must be presented within PRESENT_CYCLES destination cycles of its
  // acceptance unless its source is reset or the destination is reset after
  // the second source edge before the acceptance. A destination reset that
  // late has not yet reached the source's synchronizer, so the word is
  // accepted and then dropped.
  assign word_void = !word_live_q || word_dst_epoch_q != dst_epoch_q;
  assign waiting   = word_toggle_q != presented_toggle_q && !word_void && !dst_off && !dst_valid_o;

  always @(posedge src_clk) begin
    dst_epoch_first_q  <= dst_epoch_q;
    dst_epoch_second_q <= dst_epoch_first_q;
    if (src_accept && !src_off) begin
      word_toggle_q    <= !word_toggle_q;
      word_dst_epoch_q <= dst_epoch_second_q;
    end
  end

  if (DST_ASYNC_RESET) begin : g_dst_records_async
    always @(negedge dst_rst_n) dst_epoch_q <= dst_epoch_q + 6'd1;
  end else begin : g_dst_records_sync
    logic dst_in_reset_q;

    always @(posedge dst_clk) begin
      dst_in_reset_q <= !dst_rst_n;
      if (!dst_rst_n && !dst_in_reset_q) dst_epoch_q <= dst_epoch_q + 6'd1;
    end
  end

  if (SRC_ASYNC_RESET) begin : g_src_records_async
    always @(negedge src_rst_n) epoch_q <= epoch_q + 6'd1;

    always @(posedge src_clk or negedge src_rst_n) begin
      if (!src_rst_n) begin
        word_live_q <= 1'b0;
      end else if (src_accept) begin
        word_valid_q <= 1'b1;
        word_live_q  <= 1'b1;
        word_q       <= src_data_i;
        base_q       <= delivered_q;
      end
    end
  end else begin : g_src_records_sync
    logic src_in_reset_q;

    always @(posedge src_clk) begin
      src_in_reset_q <= !src_rst_n;
      if (!src_rst_n) begin
        if (!src_in_reset_q) epoch_q <= epoch_q + 6'd1;
        word_live_q <= 1'b0;
      end else if (src_accept) begin
        word_valid_q <= 1'b1;
        word_live_q  <= 1'b1;
        word_q       <= src_data_i;
        base_q       <= delivered_q;
      end
    end
  end

  always @(posedge dst_clk) begin
    epoch_seen_q <= epoch_q;
    dst_valid_was_q <= dst_valid_o;
    if (deliver) delivered_q <= delivered_q + 3'd1;
    if (epoch_q != epoch_seen_q) late_q <= 2'd1;
    else if (late_q != 2'd3) late_q <= late_q + 2'd1;
    if (dst_valid_o || word_void) presented_toggle_q <= word_toggle_q;
    if (!waiting) wait_q <= '0;
    else if (wait_q != '1) wait_q <= wait_q + 3'd1;
  end

  // SOURCE SIDE
  src_accept_starts_request :
  assert property (@(posedge src_clk) disable iff (src_off) src_valid_i && src_ready_o |=> !src_steady || src_req_q)
  else $error("tj_handshake_chk: accepted word without a request");

  src_ready_only_when_idle :
  assert property (@(posedge src_clk) disable iff (src_off) src_ready_o |-> !src_req_q && !src_peer_recovering &&
      !src_recovering_q)
  else $error("tj_handshake_chk: source ready with a request pending or a side recovering");

  src_request_held :
  assert property (@(posedge src_clk) disable iff (src_off) src_req_q && !src_ack && !src_peer_recovering |=> !src_steady ||
      src_req_q)
  else $error("tj_handshake_chk: request withdrawn without acknowledge or destination reset");

  src_data_stable :
  assert property (@(posedge src_clk) disable iff (src_off) src_req_q |=> !src_req_q || $stable(src_data_q))
  else $error("tj_handshake_chk: source word changed under a pending request");

  src_done_or_drop :
  assert property (@(posedge src_clk) disable iff (src_off) !(src_done_o && src_drop_o))
  else $error("tj_handshake_chk: word both taken and dropped");

  src_step_on_mirror :
  assert property (@(posedge src_clk) disable iff (src_off) src_steady && !$stable(
      src_step_q
  ) |-> $past(
      src_recovering_q && src_peer_mirror == src_step_q
  ))
  else $error("tj_handshake_chk: source recovery stepped without its step bit mirrored back");

  src_recovery_counted :
  assert property (@(posedge src_clk) disable iff (src_off) src_recovering_q == (src_steps_q != RECOVERY_STEPS))
  else $error("tj_handshake_chk: source recovery ended after %0d steps", src_steps_q);

  src_mirror_when_clear :
  assert property (@(posedge src_clk) disable iff (src_off) src_steady && !$stable(src_mirror_q) |-> !$past(src_req_q))
  else $error("tj_handshake_chk: source mirrored a step bit with a request pending");

  // DESTINATION SIDE
  dst_valid_held :
  assert property (@(posedge dst_clk) disable iff (dst_off) dst_valid_o && !dst_ready_i |=> !dst_steady || dst_valid_o && $stable(
      dst_data_o
  ))
  else $error("tj_handshake_chk: destination word withdrawn or changed before it was taken");

  dst_one_in_flight :
  assert property (@(posedge dst_clk) disable iff (dst_off) !(dst_valid_o && dst_ack_q))
  else $error("tj_handshake_chk: new word presented before the acknowledge completed");

  dst_capture_when_ready :
  assert property (@(posedge dst_clk) disable iff (dst_off) dst_capture |-> !dst_recovering_q &&
      !dst_peer_recovering && dst_req)
  else $error("tj_handshake_chk: word captured during reset recovery");

  dst_step_on_mirror :
  assert property (@(posedge dst_clk) disable iff (dst_off) dst_steady && !$stable(
      dst_step_q
  ) |-> $past(
      dst_recovering_q && dst_peer_mirror == dst_step_q
  ))
  else $error("tj_handshake_chk: destination recovery stepped without its step bit mirrored back");

  dst_recovery_counted :
  assert property (@(posedge dst_clk) disable iff (dst_off) dst_recovering_q == (dst_steps_q != RECOVERY_STEPS))
  else $error("tj_handshake_chk: destination recovery ended after %0d steps", dst_steps_q);

  dst_mirror_when_clear :
  assert property (@(posedge dst_clk) disable iff (dst_off) dst_steady && !$stable(
      dst_mirror_q
  ) |-> $past(
      !dst_req && !dst_ack_q && !dst_valid_q
  ))
  else $error("tj_handshake_chk: destination mirrored a step bit with a word in flight");

  // The word seen by the destination never moves while its request is up.
  dst_sees_stable_word :
  assert property (@(posedge dst_clk) disable iff (dst_off) dst_steady && !dst_recovering_q && dst_req && $past(
      dst_req
  ) |-> $stable(
      src_data_q
  ))
  else $error("tj_handshake_chk: source word changed while the destination sees the request");

  // WORDS
  word_taken_once :
  assert property (@(posedge dst_clk) word_valid_q |-> taken <= 3'd1)
  else $error("tj_handshake_chk: word delivered twice");

  word_latest :
  assert property (@(posedge dst_clk) disable iff (dst_off) deliver |-> word_valid_q && taken == 3'd0 &&
      dst_data_o == word_q)
  else $error("tj_handshake_chk: delivered word is not the latest handed over");

  word_live :
  assert property (@(posedge dst_clk) disable iff (dst_off) present |-> word_live_q || epoch_q != epoch_seen_q ||
      late_q <= LATE_EDGES)
  else $error("tj_handshake_chk: word presented after its source was reset");

  word_done_delivered :
  assert property (@(posedge src_clk) disable iff (src_off) src_done_o |-> word_valid_q && taken == 3'd1)
  else $error("tj_handshake_chk: done reported for a word not delivered");

  word_presented_in_time :
  assert property (@(posedge dst_clk) wait_q <= PRESENT_CYCLES)
  else $error("tj_handshake_chk: accepted word not presented within %0d destination cycles", PRESENT_CYCLES);

endmodule

bind tj_handshake tj_handshake_chk #(
    .DATA_W         (DATA_W),
    .SRC_ASYNC_RESET(SRC_ASYNC_RESET),
    .DST_ASYNC_RESET(DST_ASYNC_RESET)
) u_handshake_chk (.*);
