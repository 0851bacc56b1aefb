// Bound assertions of the cluster's link port: upstream framing, start handshake and answers.
// verilator lint_off UNUSEDSIGNAL
// Only the epoch of the payload is looked at.
module tj_cluster_link_chk
  import tj_pkg::*;
#(
    parameter int SOURCES   = 8,
    parameter int PAYLOAD_W = LINK_HEAD_W + LINK_BODY_W
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       msg_valid_i,
    input logic       [LINK_OP_W-1:0] msg_op_i,
    input logic       [PAYLOAD_W-1:0] msg_payload_i,
    input logic                       linked_o,
    input logic                       up_valid_o,
    input link_beat_t                 up_beat_o,
    input logic       [  SOURCES-1:0] grant,
    input logic                       take_result,
    input logic                       take_chain,
    input logic                       seq_done_i,
    input logic                       chain_answer_valid_i,
    input logic                       rx_fault_valid_i,
    input link_fault_e                rx_fault_reason_i,
    input logic       [LINK_OP_W-1:0] rx_fault_op_i,
    input logic                       group_running
);
  // verilator lint_on UNUSEDSIGNAL

  localparam int DIAG_BEATS = link_beats(UP_DIAG_W);
  localparam int SRC_CHAIN = 3;
  localparam int SRC_RESULT = 4;
  localparam int SRC_REFUSED = 5;
  localparam int SRC_DONE = 6;

  // UPSTREAM FRAMING
  logic [LINK_OP_W-1:0] up_op;
  logic [2:0] beats_left_q;

  assign up_op = up_beat_o.data[LINK_DATA_W-1-:LINK_OP_W];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beats_left_q <= '0;
    end else if (up_valid_o && up_beat_o.first) begin
      beats_left_q <= up_op == UP_DIAG ? 3'(DIAG_BEATS - 1) : '0;
    end else if (beats_left_q != '0) begin
      beats_left_q <= beats_left_q - 3'd1;
    end
  end

  // beats of one message are consecutive, and no message starts inside another
  assert property (@(posedge clk) disable iff (!rst_n) beats_left_q != '0 |-> up_valid_o && !up_beat_o.first);
  assert property (@(posedge clk) disable iff (!rst_n) up_valid_o && !up_beat_o.first |-> beats_left_q != '0);
  assert property (@(posedge clk) disable iff (!rst_n) up_valid_o && up_beat_o.first |->
      up_op inside {UP_HELLO, UP_READY, UP_DONE, UP_RESULT, UP_CHAIN, UP_DIAG, UP_FAULT});

  // START HANDSHAKE
  logic sync_seen_q;
  logic [EPOCH_W-1:0] sync_epoch_q;
  logic is_sync;

  assign is_sync = msg_valid_i && msg_op_i == DN_SYNC;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sync_seen_q  <= 1'b0;
      sync_epoch_q <= '0;
    end else if (is_sync) begin
      sync_seen_q  <= 1'b1;
      sync_epoch_q <= msg_payload_i[EPOCH_W-1:0];
    end
  end

  // UP_READY only after a DN_SYNC, and with the epoch of the latest one
  assert property (@(posedge clk) disable iff (!rst_n) up_valid_o && up_beat_o.first && up_op == UP_READY |->
      sync_seen_q && up_beat_o.data[EPOCH_W-1:0] == sync_epoch_q);
  assert property (@(posedge clk) disable iff (!rst_n) up_valid_o && up_beat_o.first && up_op == UP_HELLO |->
      !sync_seen_q);
  assert property (@(posedge clk) disable iff (!rst_n) linked_o |-> sync_seen_q);

  // ONE ANSWER PER REQUEST
  // Requests are counted as the link takes them and answers as they are
  // granted, and a DN_SYNC cancels what is owed.
  logic [1:0] owed_done_q;
  logic owed_result_q;
  logic owed_chain_q;
  logic chain_done_q;
  logic launch_seen;
  logic done_grant;

  // a launch cut off while no group runs is answered as well
  assign launch_seen = msg_valid_i && linked_o && msg_op_i == DN_LAUNCH ||
      linked_o && rx_fault_valid_i && rx_fault_reason_i == FAULT_SHORT && rx_fault_op_i == DN_LAUNCH && !group_running;
  assign done_grant  = grant[SRC_DONE] || grant[SRC_REFUSED];

  always_ff @(posedge clk) begin
    if (!rst_n || is_sync) begin
      owed_done_q   <= '0;
      owed_result_q <= 1'b0;
      owed_chain_q  <= 1'b0;
      chain_done_q  <= 1'b0;
    end else begin
      owed_done_q <= owed_done_q + 2'(launch_seen) - 2'(done_grant);
      if (take_result) begin
        owed_result_q <= 1'b1;
      end else if (grant[SRC_RESULT]) begin
        owed_result_q <= 1'b0;
      end
      if (take_chain) begin
        owed_chain_q <= 1'b1;
      end else if (grant[SRC_CHAIN]) begin
        owed_chain_q <= 1'b0;
      end
      if (chain_answer_valid_i) begin
        chain_done_q <= 1'b1;
      end else if (grant[SRC_CHAIN]) begin
        chain_done_q <= 1'b0;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) done_grant |-> owed_done_q != '0);
  assert property (@(posedge clk) disable iff (!rst_n) !(grant[SRC_DONE] && grant[SRC_REFUSED]));
  assert property (@(posedge clk) disable iff (!rst_n) grant[SRC_RESULT] |-> owed_result_q);
  assert property (@(posedge clk) disable iff (!rst_n) grant[SRC_CHAIN] |-> owed_chain_q && chain_done_q);
  assert property (@(posedge clk) disable iff (!rst_n) chain_answer_valid_i && linked_o |-> owed_chain_q);
  assert property (@(posedge clk) disable iff (!rst_n) seq_done_i && linked_o |-> owed_done_q != '0);

endmodule

bind tj_cluster_link tj_cluster_link_chk #(
    .SOURCES  (SOURCES),
    .PAYLOAD_W(PAYLOAD_W)
) u_cluster_link_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .msg_valid_i         (msg_valid_i),
    .msg_op_i            (msg_op_i),
    .msg_payload_i       (msg_payload_i),
    .linked_o            (linked_o),
    .up_valid_o          (up_valid_o),
    .up_beat_o           (up_beat_o),
    .grant               (grant),
    .take_result         (take_result),
    .take_chain          (take_chain),
    .seq_done_i          (seq_done_i),
    .chain_answer_valid_i(chain_answer_valid_i),
    .rx_fault_valid_i    (rx_fault_valid_i),
    .rx_fault_reason_i   (rx_fault_reason_i),
    .rx_fault_op_i       (rx_fault_op_i),
    .group_running       (group_running)
);
