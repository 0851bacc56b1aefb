// Reset recovery of one side of the handshake crossing.
module tj_handshake_side #(
    parameter int STEPS       = 6,
    parameter int STEP_W      = $clog2(STEPS + 1),
    parameter bit ASYNC_RESET = 1'b0                // rst_n acts without a clock edge
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              busy_i,             // a word of this side is still in flight
    input  logic              peer_recovering_i,
    input  logic              peer_step_i,
    input  logic              peer_mirror_i,
    output logic              recovering_o,
    output logic [STEP_W-1:0] steps_o,
    output logic              step_o,
    output logic              mirror_o            // peer step bit, mirrored back
);

  localparam logic [STEP_W-1:0] LAST_STEP = STEP_W'(STEPS - 1);
  localparam logic STEP_RESET = 1'b0;
  localparam logic MIRROR_RESET = 1'b0;

  logic recovering_q;
  logic recovering_d;
  logic [STEP_W-1:0] steps_q;
  logic [STEP_W-1:0] steps_d;
  logic step_q;
  logic step_d;
  logic step_taken;
  logic mirror_q;
  logic mirror_d;

  // STEPS
  assign step_taken = recovering_q && peer_mirror_i == step_q;

  always_comb begin
    recovering_d = recovering_q;
    steps_d = steps_q;
    step_d = step_q;
    if (step_taken) begin
      step_d = !step_q;
      steps_d = steps_q + 1'b1;
      recovering_d = steps_q != LAST_STEP;
    end

    // The mirror moves only while this side holds no word, so never in the
    // edge that drops its request or acknowledge. A recovering side holds
    // nothing, so it mirrors without waiting for the other side's flag to
    // arrive, which shortens a recovery of both sides.
    mirror_d = mirror_q;
    if (!busy_i && (peer_recovering_i || recovering_q)) begin
      mirror_d = peer_step_i;
    end
  end

  // STATE
  if (ASYNC_RESET) begin : g_async
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        recovering_q <= 1'b1;
        steps_q      <= '0;
        step_q       <= STEP_RESET;
        mirror_q     <= MIRROR_RESET;
      end else begin
        recovering_q <= recovering_d;
        steps_q      <= steps_d;
        step_q       <= step_d;
        mirror_q     <= mirror_d;
      end
    end
  end else begin : g_sync
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        recovering_q <= 1'b1;
        steps_q      <= '0;
        step_q       <= STEP_RESET;
        mirror_q     <= MIRROR_RESET;
      end else begin
        recovering_q <= recovering_d;
        steps_q      <= steps_d;
        step_q       <= step_d;
        mirror_q     <= mirror_d;
      end
    end
  end

  assign recovering_o = recovering_q;
  assign steps_o = steps_q;
  assign step_o = step_q;
  assign mirror_o = mirror_q;

endmodule
