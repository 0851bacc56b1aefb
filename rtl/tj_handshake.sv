// Four-phase request and acknowledge crossing that carries one data word.
module tj_handshake #(
    parameter int DATA_W          = 32,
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

  // Each side leaves reset with its recovery code at CODE_RESET and steps it
  // along CODE_SECOND and CODE_THIRD to CODE_READY, setting one more bit at
  // each step. It moves one step only when the other side mirrors the current
  // code back, and the other side mirrors only while it holds nothing in
  // flight. A mirror still in the synchronizers from before the reset can
  // answer at most the first two steps, so the third answer is fresh and the
  // other side has dropped every old word by then. No step depends on a cycle
  // count, so a stopped or slow clock only delays recovery.
  //
  // A code can step twice, or fall back to CODE_RESET, between two samples
  // of the other side, and its bits then cross as a mix of old and new values
  // for a cycle. The codes are therefore a thermometer and not a Gray count.
  // Every code but CODE_READY has the top bit clear, so a mix reads as
  // CODE_READY only when it equals the old or the new code, as if the change
  // had been sampled a cycle later or earlier.
  localparam int CODE_W = 3;
  localparam logic [CODE_W-1:0] CODE_RESET = 3'b000;
  localparam logic [CODE_W-1:0] CODE_SECOND = 3'b001;
  localparam logic [CODE_W-1:0] CODE_THIRD = 3'b011;
  localparam logic [CODE_W-1:0] CODE_READY = 3'b111;

  function automatic logic [CODE_W-1:0] next_code(logic [CODE_W-1:0] code);
    case (code)
      CODE_RESET:  return CODE_SECOND;
      CODE_SECOND: return CODE_THIRD;
      default:     return CODE_READY;
    endcase
  endfunction

  logic [CODE_W-1:0] src_code_q;
  logic [CODE_W-1:0] src_code_d;
  logic [CODE_W-1:0] src_mirror_q;  // destination code, mirrored back
  logic [CODE_W-1:0] src_mirror_d;
  logic [CODE_W-1:0] src_peer_code;  // synchronized from the destination
  logic [CODE_W-1:0] src_peer_mirror;
  logic src_peer_recovering;
  logic src_req_q;
  logic src_req_d;
  logic [DATA_W-1:0] src_data_q;
  logic src_done_q;
  logic src_done_d;
  logic src_drop_q;
  logic src_drop_d;
  logic src_accept;
  logic src_ack;

  logic [CODE_W-1:0] dst_code_q;
  logic [CODE_W-1:0] dst_code_d;
  logic [CODE_W-1:0] dst_mirror_q;  // source code, mirrored back
  logic [CODE_W-1:0] dst_mirror_d;
  logic [CODE_W-1:0] dst_peer_code;  // synchronized from the source
  logic [CODE_W-1:0] dst_peer_mirror;
  logic dst_peer_recovering;
  logic dst_ack_q;
  logic dst_ack_d;
  logic dst_valid_q;
  logic dst_valid_d;
  logic [DATA_W-1:0] dst_data_q;
  logic dst_req;
  logic dst_capture;

  // SOURCE SIDE
  // The peer code and mirror come out of reset as CODE_READY, which matches
  // no recovery step, and the acknowledge as high, so nothing is trusted
  // before the synchronizers hold real samples.
  tj_sync2 #(
      .WIDTH      (1 + 2 * CODE_W),
      .RESET_VALUE({1'b1, CODE_READY, CODE_READY}),
      .ASYNC_RESET(SRC_ASYNC_RESET)
  ) u_src_sync (
      .clk  (src_clk),
      .rst_n(src_rst_n),
      .d_i  ({dst_ack_q, dst_code_q, dst_mirror_q}),
      .q_o  ({src_ack, src_peer_code, src_peer_mirror})
  );

  assign src_peer_recovering = src_peer_code != CODE_READY;

  // A synchronous reset acts only at the next edge, so the port refuses words while it is low.
  assign src_ready_o = src_rst_n && src_code_q == CODE_READY && !src_req_q && !src_ack &&
      !src_peer_recovering;
  assign src_accept = src_valid_i && src_ready_o;

  always_comb begin
    src_code_d = src_code_q;
    if (src_code_q != CODE_READY && src_peer_mirror == src_code_q) begin
      src_code_d = next_code(src_code_q);
    end

    src_done_d = src_req_q && src_ack;
    src_drop_d = src_req_q && !src_ack && src_peer_recovering;
    src_req_d  = src_req_q;
    if (src_accept) begin
      src_req_d = 1'b1;
    end else if (src_ack || src_peer_recovering) begin
      src_req_d = 1'b0;
    end

    // Mirrored a cycle after the request has dropped, never in the same edge.
    src_mirror_d = src_req_q ? src_mirror_q : src_peer_code;
  end

  if (SRC_ASYNC_RESET) begin : g_src_async
    always_ff @(posedge src_clk or negedge src_rst_n) begin
      if (!src_rst_n) begin
        src_code_q   <= CODE_RESET;
        src_mirror_q <= CODE_READY;
        src_req_q    <= 1'b0;
        src_done_q   <= 1'b0;
        src_drop_q   <= 1'b0;
      end else begin
        src_code_q   <= src_code_d;
        src_mirror_q <= src_mirror_d;
        src_req_q    <= src_req_d;
        src_done_q   <= src_done_d;
        src_drop_q   <= src_drop_d;
      end
    end
  end else begin : g_src_sync
    always_ff @(posedge src_clk) begin
      if (!src_rst_n) begin
        src_code_q   <= CODE_RESET;
        src_mirror_q <= CODE_READY;
        src_req_q    <= 1'b0;
        src_done_q   <= 1'b0;
        src_drop_q   <= 1'b0;
      end else begin
        src_code_q   <= src_code_d;
        src_mirror_q <= src_mirror_d;
        src_req_q    <= src_req_d;
        src_done_q   <= src_done_d;
        src_drop_q   <= src_drop_d;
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
  assign src_peer_rst_o = src_peer_recovering;

  // DESTINATION SIDE
  // The request comes out of reset as high, so the destination mirrors
  // nothing until it has seen the request low.
  tj_sync2 #(
      .WIDTH      (1 + 2 * CODE_W),
      .RESET_VALUE({1'b1, CODE_READY, CODE_READY}),
      .ASYNC_RESET(DST_ASYNC_RESET)
  ) u_dst_sync (
      .clk  (dst_clk),
      .rst_n(dst_rst_n),
      .d_i  ({src_req_q, src_code_q, src_mirror_q}),
      .q_o  ({dst_req, dst_peer_code, dst_peer_mirror})
  );

  assign dst_peer_recovering = dst_peer_code != CODE_READY;
  assign dst_capture = dst_code_q == CODE_READY && dst_req && !dst_peer_recovering && !dst_ack_q &&
      !dst_valid_q;

  always_comb begin
    dst_code_d = dst_code_q;
    if (dst_code_q != CODE_READY && dst_peer_mirror == dst_code_q) begin
      dst_code_d = next_code(dst_code_q);
    end

    // A word already presented stays until it is taken, also when the source resets.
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

    dst_mirror_d = dst_req || dst_ack_q || dst_valid_q ? dst_mirror_q : dst_peer_code;
  end

  if (DST_ASYNC_RESET) begin : g_dst_async
    always_ff @(posedge dst_clk or negedge dst_rst_n) begin
      if (!dst_rst_n) begin
        dst_code_q   <= CODE_RESET;
        dst_mirror_q <= CODE_READY;
        dst_ack_q    <= 1'b0;
        dst_valid_q  <= 1'b0;
      end else begin
        dst_code_q   <= dst_code_d;
        dst_mirror_q <= dst_mirror_d;
        dst_ack_q    <= dst_ack_d;
        dst_valid_q  <= dst_valid_d;
      end
    end
  end else begin : g_dst_sync
    always_ff @(posedge dst_clk) begin
      if (!dst_rst_n) begin
        dst_code_q   <= CODE_RESET;
        dst_mirror_q <= CODE_READY;
        dst_ack_q    <= 1'b0;
        dst_valid_q  <= 1'b0;
      end else begin
        dst_code_q   <= dst_code_d;
        dst_mirror_q <= dst_mirror_d;
        dst_ack_q    <= dst_ack_d;
        dst_valid_q  <= dst_valid_d;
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
  assign dst_peer_rst_o = dst_peer_recovering;

endmodule
