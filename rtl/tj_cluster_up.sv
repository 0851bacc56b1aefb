// Upstream message arbiter of a cluster: one whole message at a time, lowest source first.
module tj_cluster_up
  import tj_pkg::*;
#(
    parameter int SOURCES = 8
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic       [SOURCES-1:0]                     req_i,
    input  up_op_e     [SOURCES-1:0]                     op_i,
    input  logic       [SOURCES-1:0][LINK_PAYLOAD_W-1:0] payload_i,
    output logic       [SOURCES-1:0]                     grant_o,
    output logic                                         beat_valid_o,
    output link_beat_t                                   beat_o
);

  localparam int BEAT_CNT_W = $clog2(LINK_MAX_BEATS);
  localparam int REST_W = LINK_PAYLOAD_W - LINK_HEAD_W;
  localparam int DIAG_BEATS = link_beats(UP_DIAG_W);

  // PICK
  logic free;
  logic pick_valid;
  up_op_e pick_op;
  logic [LINK_PAYLOAD_W-1:0] pick_payload;

  always_comb begin
    grant_o = '0;
    pick_valid = 1'b0;
    pick_op = op_i[0];
    pick_payload = payload_i[0];
    for (int s = 0; s < SOURCES; s++) begin
      if (free && req_i[s] && !pick_valid) begin
        grant_o[s] = 1'b1;
        pick_valid = 1'b1;
        pick_op = op_i[s];
        pick_payload = payload_i[s];
      end
    end
  end

  // BEAT SHIFTER
  logic [BEAT_CNT_W-1:0] beats_left_q;
  logic [REST_W-1:0] rest_q;
  logic beat_valid_q;
  link_beat_t beat_q;

  assign free = beats_left_q == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beats_left_q <= '0;
      rest_q <= '0;
      beat_valid_q <= 1'b0;
      beat_q <= '0;
    end else begin
      beat_valid_q <= 1'b0;
      if (pick_valid) begin
        beat_valid_q <= 1'b1;
        beat_q.first <= 1'b1;
        beat_q.data <= {pick_op, pick_payload[LINK_HEAD_W-1:0]};
        rest_q <= pick_payload[LINK_PAYLOAD_W-1:LINK_HEAD_W];
        beats_left_q <= pick_op == UP_DIAG ? BEAT_CNT_W'(DIAG_BEATS - 1) : '0;
      end else if (!free) begin
        beat_valid_q <= 1'b1;
        beat_q.first <= 1'b0;
        beat_q.data <= rest_q[LINK_BODY_W-1:0];
        rest_q <= rest_q >> LINK_BODY_W;
        beats_left_q <= beats_left_q - BEAT_CNT_W'(1);
      end
    end
  end

  assign beat_valid_o = beat_valid_q;
  assign beat_o = beat_q;

endmodule
