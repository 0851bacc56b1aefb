// Four-phase request and acknowledge crossing that carries one data word.
module tj_handshake #(
    parameter int DATA_W          = 32,
    parameter int SRC_HOLD        = 32,    // source cycles before an echo is trusted
    parameter int DST_HOLD        = 32,    // destination cycles before an echo is trusted
    parameter bit SRC_ASYNC_RESET = 1'b0,  // src_rst_n acts without a source clock edge
    parameter bit DST_ASYNC_RESET = 1'b0   // dst_rst_n acts without a destination clock edge
) (
    // source domain
    input  logic              src_clk,
    input  logic              src_rst_n,
    input  logic              src_valid_i,
    output logic              src_ready_o,
    input  logic [DATA_W-1:0] src_data_i,
    output logic              src_done_o,      // word taken by the destination
    output logic              src_drop_o,      // word dropped on a destination reset
    output logic              src_peer_rst_o,  // destination in reset or recovering
    // destination domain
    input  logic              dst_clk,
    input  logic              dst_rst_n,
    output logic              dst_valid_o,
    input  logic              dst_ready_i,
    output logic [DATA_W-1:0] dst_data_o,
    output logic              dst_peer_rst_o   // source in reset or recovering
);

  // Each side leaves reset with its reset flag raised. The other side answers
  // with an echo once it holds nothing in flight, and the flag then drops. A
  // side starts or accepts a new word only after the echo has dropped again,
  // so no stale request or acknowledge survives a reset of either side.
  //
  // An echo is trusted only after the flag has been up for the hold time,
  // because an echo of an earlier reset can still sit in the synchronizers.
  // Each hold should cover three cycles of the other clock plus three of its
  // own. Against a slow or stopped clock it cannot, and then an early echo is
  // one the peer raised while idle, which it cannot leave without seeing the
  // flag drop, so only a word started after the reset can get through.
  localparam int SRC_HOLD_W = $clog2(SRC_HOLD + 1);
  localparam int DST_HOLD_W = $clog2(DST_HOLD + 1);
  localparam logic [SRC_HOLD_W-1:0] SRC_HOLD_END = SRC_HOLD_W'(SRC_HOLD);
  localparam logic [DST_HOLD_W-1:0] DST_HOLD_END = DST_HOLD_W'(DST_HOLD);

  typedef enum logic [1:0] {
    RECOVER_RAISE = 2'd0,  // flag raised, waiting for the echo
    RECOVER_LOWER = 2'd1,  // flag lowered, waiting for the echo to drop
    READY         = 2'd2
  } recover_e;

  recover_e src_state_q;
  recover_e src_state_d;
  logic [SRC_HOLD_W-1:0] src_hold_q;
  logic [SRC_HOLD_W-1:0] src_hold_d;
  logic src_flag;
  logic src_req_q;
  logic src_req_d;
  logic src_echo_q;
  logic src_echo_d;
  logic [DATA_W-1:0] src_data_q;
  logic src_done_q;
  logic src_done_d;
  logic src_drop_q;
  logic src_drop_d;
  logic src_accept;
  logic src_ack;  // synchronized from the destination
  logic src_peer_flag;
  logic src_peer_echo;

  recover_e dst_state_q;
  recover_e dst_state_d;
  logic [DST_HOLD_W-1:0] dst_hold_q;
  logic [DST_HOLD_W-1:0] dst_hold_d;
  logic dst_flag;
  logic dst_ack_q;
  logic dst_ack_d;
  logic dst_valid_q;
  logic dst_valid_d;
  logic dst_echo_q;
  logic dst_echo_d;
  logic [DATA_W-1:0] dst_data_q;
  logic dst_req;  // synchronized from the source
  logic dst_peer_flag;
  logic dst_peer_echo;
  logic dst_capture;

  // SOURCE SIDE
  assign src_flag = src_state_q == RECOVER_RAISE;

  tj_sync2 #(
      .WIDTH      (3),
      .RESET_VALUE(3'b010),
      .ASYNC_RESET(SRC_ASYNC_RESET)
  ) u_src_sync (
      .clk  (src_clk),
      .rst_n(src_rst_n),
      .d_i  ({dst_echo_q, dst_flag, dst_ack_q}),
      .q_o  ({src_peer_echo, src_peer_flag, src_ack})
  );

  // A synchronous reset acts only at the next edge, so the port refuses words while it is low.
  assign src_ready_o = src_rst_n && src_state_q == READY && !src_req_q && !src_ack && !src_peer_flag &&
      !src_echo_q;
  assign src_accept  = src_valid_i && src_ready_o;

  always_comb begin
    src_state_d = src_state_q;
    src_hold_d  = src_hold_q;
    case (src_state_q)
      RECOVER_RAISE: begin
        if (src_hold_q != SRC_HOLD_END) begin
          src_hold_d = src_hold_q + 1'b1;
        end else if (src_peer_echo) begin
          src_state_d = RECOVER_LOWER;
        end
      end
      RECOVER_LOWER: if (!src_peer_echo) src_state_d = READY;
      READY: ;
      default: src_state_d = RECOVER_RAISE;
    endcase

    src_done_d = src_req_q && src_ack;
    src_drop_d = src_req_q && !src_ack && src_peer_flag;
    src_req_d  = src_req_q;
    if (src_accept) begin
      src_req_d = 1'b1;
    end else if (src_ack || src_peer_flag) begin
      src_req_d = 1'b0;
    end

    src_echo_d = src_peer_flag && !src_req_q;
  end

  if (SRC_ASYNC_RESET) begin : g_src_async
    always_ff @(posedge src_clk or negedge src_rst_n) begin
      if (!src_rst_n) begin
        src_state_q <= RECOVER_RAISE;
        src_hold_q  <= '0;
        src_req_q   <= 1'b0;
        src_echo_q  <= 1'b0;
        src_done_q  <= 1'b0;
        src_drop_q  <= 1'b0;
      end else begin
        src_state_q <= src_state_d;
        src_hold_q  <= src_hold_d;
        src_req_q   <= src_req_d;
        src_echo_q  <= src_echo_d;
        src_done_q  <= src_done_d;
        src_drop_q  <= src_drop_d;
      end
    end
  end else begin : g_src_sync
    always_ff @(posedge src_clk) begin
      if (!src_rst_n) begin
        src_state_q <= RECOVER_RAISE;
        src_hold_q  <= '0;
        src_req_q   <= 1'b0;
        src_echo_q  <= 1'b0;
        src_done_q  <= 1'b0;
        src_drop_q  <= 1'b0;
      end else begin
        src_state_q <= src_state_d;
        src_hold_q  <= src_hold_d;
        src_req_q   <= src_req_d;
        src_echo_q  <= src_echo_d;
        src_done_q  <= src_done_d;
        src_drop_q  <= src_drop_d;
      end
    end
  end

  // Held from acceptance until the acknowledge returns. Not reset, so a word
  // already seen by the destination stays stable through a source reset.
  always_ff @(posedge src_clk) begin
    if (src_accept) begin
      src_data_q <= src_data_i;
    end
  end

  assign src_done_o = src_done_q;
  assign src_drop_o = src_drop_q;
  assign src_peer_rst_o = src_peer_flag;

  // DESTINATION SIDE

  tj_sync2 #(
      .WIDTH      (3),
      .RESET_VALUE(3'b010),
      .ASYNC_RESET(DST_ASYNC_RESET)
  ) u_dst_sync (
      .clk  (dst_clk),
      .rst_n(dst_rst_n),
      .d_i  ({src_echo_q, src_flag, src_req_q}),
      .q_o  ({dst_peer_echo, dst_peer_flag, dst_req})
  );

  assign dst_flag = dst_state_q == RECOVER_RAISE;
  assign dst_capture = dst_state_q == READY && dst_req && !dst_ack_q && !dst_valid_q;

  always_comb begin
    dst_state_d = dst_state_q;
    dst_hold_d  = dst_hold_q;
    case (dst_state_q)
      RECOVER_RAISE: begin
        if (dst_hold_q != DST_HOLD_END) begin
          dst_hold_d = dst_hold_q + 1'b1;
        end else if (dst_peer_echo && !dst_req) begin
          dst_state_d = RECOVER_LOWER;
        end
      end
      RECOVER_LOWER: if (!dst_peer_echo) dst_state_d = READY;
      READY: ;
      default: dst_state_d = RECOVER_RAISE;
    endcase

    dst_valid_d = dst_valid_q;
    dst_ack_d   = dst_ack_q;
    if (dst_capture) begin
      dst_valid_d = 1'b1;
    end else if (dst_valid_o && dst_ready_i) begin
      dst_valid_d = 1'b0;
      dst_ack_d   = 1'b1;
    end else if (dst_ack_q && !dst_req) begin
      dst_ack_d = 1'b0;
    end

    dst_echo_d = dst_peer_flag && !dst_req && !dst_ack_q && !dst_valid_q;
  end

  if (DST_ASYNC_RESET) begin : g_dst_async
    always_ff @(posedge dst_clk or negedge dst_rst_n) begin
      if (!dst_rst_n) begin
        dst_state_q <= RECOVER_RAISE;
        dst_hold_q  <= '0;
        dst_ack_q   <= 1'b0;
        dst_valid_q <= 1'b0;
        dst_echo_q  <= 1'b0;
      end else begin
        dst_state_q <= dst_state_d;
        dst_hold_q  <= dst_hold_d;
        dst_ack_q   <= dst_ack_d;
        dst_valid_q <= dst_valid_d;
        dst_echo_q  <= dst_echo_d;
      end
    end
  end else begin : g_dst_sync
    always_ff @(posedge dst_clk) begin
      if (!dst_rst_n) begin
        dst_state_q <= RECOVER_RAISE;
        dst_hold_q  <= '0;
        dst_ack_q   <= 1'b0;
        dst_valid_q <= 1'b0;
        dst_echo_q  <= 1'b0;
      end else begin
        dst_state_q <= dst_state_d;
        dst_hold_q  <= dst_hold_d;
        dst_ack_q   <= dst_ack_d;
        dst_valid_q <= dst_valid_d;
        dst_echo_q  <= dst_echo_d;
      end
    end
  end

  // The word is sampled without a synchronizer. It is held from the request
  // edge until the acknowledge returns and the request needs two destination
  // cycles to get through, so its path takes a max-delay constraint of one
  // destination period.
  always_ff @(posedge dst_clk) begin
    if (dst_capture) begin
      dst_data_q <= src_data_q;
    end
  end

  assign dst_valid_o = dst_valid_q && dst_rst_n;
  assign dst_data_o = dst_data_q;
  assign dst_peer_rst_o = dst_peer_flag;

endmodule
