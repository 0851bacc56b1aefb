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

  // Only single-bit signals cross, so a late bit can delay a change by a
  // cycle but never make up a value. After a reset a side holds its
  // recovering flag and toggles its step bit RECOVERY_STEPS times, each time
  // only once the other side mirrors the current step bit back. Up to four
  // mirrors from before the reset can still be on their way (the mirror flop,
  // two synchronizer flops and a bit that settles late), so the last two
  // steps are always answered by the other side after it has seen the flag
  // and dropped its word.
  localparam int RECOVERY_STEPS = 6;
  localparam int STEP_W = $clog2(RECOVERY_STEPS + 1);
  localparam int LINK_W = 4;

  // A side leaves reset with its step bit at 0, and its synchronizer reads
  // the mirror as 1, so only a real sample can answer a step. The mirror flop
  // and the synchronized peer step bit leave reset at 0 and 1 instead, so
  // after a reset of both sides the first two steps are usually answered at
  // once. Both are among the stale mirrors counted above.
  localparam logic [LINK_W-1:0] LINK_RESET = {1'b1, 1'b0, 1'b1, 1'b1};  // handshake, recovering, step, mirror

  logic src_recovering_q;
  // Step counts are read only by the bound checker and the formal harness.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [STEP_W-1:0] src_steps_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic src_step_q;
  logic src_mirror_q;  // destination step bit, mirrored back
  logic src_peer_step;  // synchronized from the destination
  logic src_peer_mirror;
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

  logic dst_recovering_q;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [STEP_W-1:0] dst_steps_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic dst_step_q;
  logic dst_mirror_q;  // source step bit, mirrored back
  logic dst_peer_step;  // synchronized from the source
  logic dst_peer_mirror;
  logic dst_peer_recovering;
  logic dst_ack_q;
  logic dst_ack_d;
  logic dst_valid_q;
  logic dst_valid_d;
  logic [DATA_W-1:0] dst_data_q;
  logic dst_req;
  logic dst_capture;

  // SOURCE SIDE
  // The acknowledge comes out of reset as high, so no word is accepted
  // before the synchronizer holds real samples.
  tj_sync2 #(
      .WIDTH      (LINK_W),
      .RESET_VALUE(LINK_RESET),
      .ASYNC_RESET(SRC_ASYNC_RESET)
  ) u_src_sync (
      .clk  (src_clk),
      .rst_n(src_rst_n),
      .d_i  ({dst_ack_q, dst_recovering_q, dst_step_q, dst_mirror_q}),
      .q_o  ({src_ack, src_peer_recovering, src_peer_step, src_peer_mirror})
  );

  // A synchronous reset acts only at the next edge, so the port refuses words while it is low.
  assign src_ready_o = src_rst_n && !src_recovering_q && !src_req_q && !src_ack && !src_peer_recovering;
  assign src_accept = src_valid_i && src_ready_o;

  tj_handshake_side #(
      .STEPS      (RECOVERY_STEPS),
      .STEP_W     (STEP_W),
      .ASYNC_RESET(SRC_ASYNC_RESET)
  ) u_src_side (
      .clk              (src_clk),
      .rst_n            (src_rst_n),
      .busy_i           (src_req_q),
      .peer_recovering_i(src_peer_recovering),
      .peer_step_i      (src_peer_step),
      .peer_mirror_i    (src_peer_mirror),
      .recovering_o     (src_recovering_q),
      .steps_o          (src_steps_q),
      .step_o           (src_step_q),
      .mirror_o         (src_mirror_q)
  );

  always_comb begin
    src_done_d = src_req_q && src_ack;
    src_drop_d = src_req_q && !src_ack && src_peer_recovering;
    src_req_d  = src_req_q;
    if (src_accept) begin
      src_req_d = 1'b1;
    end else if (src_ack || src_peer_recovering) begin
      src_req_d = 1'b0;
    end
  end

  if (SRC_ASYNC_RESET) begin : g_src_async
    always_ff @(posedge src_clk or negedge src_rst_n) begin
      if (!src_rst_n) begin
        src_req_q  <= 1'b0;
        src_done_q <= 1'b0;
        src_drop_q <= 1'b0;
      end else begin
        src_req_q  <= src_req_d;
        src_done_q <= src_done_d;
        src_drop_q <= src_drop_d;
      end
    end
  end else begin : g_src_sync
    always_ff @(posedge src_clk) begin
      if (!src_rst_n) begin
        src_req_q  <= 1'b0;
        src_done_q <= 1'b0;
        src_drop_q <= 1'b0;
      end else begin
        src_req_q  <= src_req_d;
        src_done_q <= src_done_d;
        src_drop_q <= src_drop_d;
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
      .WIDTH      (LINK_W),
      .RESET_VALUE(LINK_RESET),
      .ASYNC_RESET(DST_ASYNC_RESET)
  ) u_dst_sync (
      .clk  (dst_clk),
      .rst_n(dst_rst_n),
      .d_i  ({src_req_q, src_recovering_q, src_step_q, src_mirror_q}),
      .q_o  ({dst_req, dst_peer_recovering, dst_peer_step, dst_peer_mirror})
  );

  assign dst_capture = !dst_recovering_q && dst_req && !dst_peer_recovering && !dst_ack_q && !dst_valid_q;

  tj_handshake_side #(
      .STEPS      (RECOVERY_STEPS),
      .STEP_W     (STEP_W),
      .ASYNC_RESET(DST_ASYNC_RESET)
  ) u_dst_side (
      .clk              (dst_clk),
      .rst_n            (dst_rst_n),
      .busy_i           (dst_req || dst_ack_q || dst_valid_q),
      .peer_recovering_i(dst_peer_recovering),
      .peer_step_i      (dst_peer_step),
      .peer_mirror_i    (dst_peer_mirror),
      .recovering_o     (dst_recovering_q),
      .steps_o          (dst_steps_q),
      .step_o           (dst_step_q),
      .mirror_o         (dst_mirror_q)
  );

  always_comb begin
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
  end

  if (DST_ASYNC_RESET) begin : g_dst_async
    always_ff @(posedge dst_clk or negedge dst_rst_n) begin
      if (!dst_rst_n) begin
        dst_ack_q   <= 1'b0;
        dst_valid_q <= 1'b0;
      end else begin
        dst_ack_q   <= dst_ack_d;
        dst_valid_q <= dst_valid_d;
      end
    end
  end else begin : g_dst_sync
    always_ff @(posedge dst_clk) begin
      if (!dst_rst_n) begin
        dst_ack_q   <= 1'b0;
        dst_valid_q <= 1'b0;
      end else begin
        dst_ack_q   <= dst_ack_d;
        dst_valid_q <= dst_valid_d;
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
