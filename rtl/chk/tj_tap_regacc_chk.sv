// Assertions on the TAP register access: the register port, the access flags and the reset flag.
module tj_tap_regacc_chk
  import tj_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  tck,
    input logic                  trst_n,
    input logic                  req,
    input logic                  write,
    input logic [APB_ADDR_W-1:0] addr,
    input logic [APB_DATA_W-1:0] wdata,
    input logic                  ack,
    input logic                  error,
    input logic                  req_dst_valid,
    input logic                  staged_q,
    input logic                  outstanding_q,
    input logic                  done_q,
    input logic                  lost_q,
    input logic                  resp_match,
    input logic                  start
);

  // RESET SEEN
  // Set from TRST until the next rising edge of tck, so a property that spans
  // an asynchronous reset is not judged.
  logic reset_seen;
  logic tck_off;

  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) reset_seen <= 1'b1;
    else reset_seen <= 1'b0;
  end

  assign tck_off = !trst_n || reset_seen;

  // REGISTER PORT
  a_req_held :
  assert property (@(posedge clk) disable iff (!rst_n) req && !ack |=> req && $stable(
      write
  ) && $stable(
      addr
  ) && $stable(
      wdata
  ))
  else $error("tj_tap_regacc_chk: register request dropped or changed before its ack");

  a_req_gap :
  assert property (@(posedge clk) disable iff (!rst_n) ack |=> !req)
  else $error("tj_tap_regacc_chk: register request not dropped after its ack");

  a_ack_with_req :
  assert property (@(posedge clk) disable iff (!rst_n) ack |-> req)
  else $error("tj_tap_regacc_chk: ack without a request");

  a_error_with_ack :
  assert property (@(posedge clk) disable iff (!rst_n) error |-> ack)
  else $error("tj_tap_regacc_chk: error without ack");

  // RESET FLAG
  // After a clk reset an access starts only from a word the crossing took
  // after its reset flag was echoed, never from what the tck side held before.
  logic taken_since_reset;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taken_since_reset <= 1'b0;
    end else if (req_dst_valid) begin
      taken_since_reset <= 1'b1;
    end
  end

  a_req_after_word :
  assert property (@(posedge clk) disable iff (!rst_n) req |-> taken_since_reset && req_dst_valid)
  else $error("tj_tap_regacc_chk: register request without a word from the crossing");

  // CUT OFF AFTER THE CLK SIDE FINISHED
  // clk resets are counted from their first edge. An access may be reported
  // finished only if no clk reset began between its start and the tck edge
  // that took its answer, even when the register port had acknowledged it.
  // verilator lint_off PROCASSINIT
  logic [3:0] clk_resets_q = '0;
  logic       clk_in_reset_q = 1'b0;
  logic [3:0] start_resets_q = '0;
  logic [3:0] answer_resets_q = '0;
  // verilator lint_on PROCASSINIT

  always @(posedge clk) begin
    clk_in_reset_q <= !rst_n;
    if (!rst_n && !clk_in_reset_q) clk_resets_q <= clk_resets_q + 4'd1;
  end

  always @(posedge tck) begin
    if (start) start_resets_q <= clk_resets_q;
    if (resp_match) answer_resets_q <= clk_resets_q;
  end

  a_finished_before_clk_reset :
  assert property (@(posedge tck) disable iff (tck_off) $rose(done_q) && !lost_q |-> answer_resets_q == start_resets_q)
  else $error("tj_tap_regacc_chk: access reported finished although a clk reset began before its answer arrived");

  // LOST BEFORE THE FOURTH TCK EDGE
  // Counted from the clk edge that samples the acknowledge. A clk reset that
  // begins before the fourth rising tck edge after it comes before any answer
  // can be taken, so the access must read lost.
  // verilator lint_off PROCASSINIT
  logic       ack_toggle_q = 1'b0;
  logic [3:0] ack_resets_q = '0;
  logic       ack_seen_q = 1'b0;
  logic       start_ack_q = 1'b0;
  logic [2:0] ack_edges_q = '1;
  logic [3:0] fourth_resets_q = '0;
  // verilator lint_on PROCASSINIT

  always @(posedge clk) begin
    if (rst_n && req && ack) begin
      ack_toggle_q <= !ack_toggle_q;
      ack_resets_q <= clk_resets_q;
    end
  end

  always @(posedge tck) begin
    if (start) start_ack_q <= ack_toggle_q;
    if (ack_seen_q != ack_toggle_q) begin
      ack_seen_q  <= ack_toggle_q;
      ack_edges_q <= 3'd1;
    end else if (ack_edges_q != '1) begin
      ack_edges_q <= ack_edges_q + 3'd1;
    end
    if (ack_seen_q == ack_toggle_q && ack_edges_q == 3'd3) fourth_resets_q <= clk_resets_q;
  end

  a_lost_before_fourth :
  assert property (@(posedge tck) disable iff (tck_off) $rose(
      done_q
  ) && !lost_q && ack_seen_q != start_ack_q |-> fourth_resets_q == ack_resets_q)
  else $error("tj_tap_regacc_chk: access reported finished after a clk reset that began before the fourth tck edge");

  // TCK SIDE FLAGS
  a_one_phase :
  assert property (@(posedge tck) disable iff (tck_off) !(staged_q && outstanding_q))
  else $error("tj_tap_regacc_chk: access both staged and outstanding");

  a_done_not_busy :
  assert property (@(posedge tck) disable iff (tck_off) done_q |-> !staged_q && !outstanding_q)
  else $error("tj_tap_regacc_chk: access done while still busy");

  a_answer_outstanding :
  assert property (@(posedge tck) disable iff (tck_off) resp_match |-> outstanding_q)
  else $error("tj_tap_regacc_chk: answer taken with no access outstanding");

  a_start_idle :
  assert property (@(posedge tck) disable iff (tck_off) start |-> !staged_q && !outstanding_q)
  else $error("tj_tap_regacc_chk: access started while one is in flight");

endmodule

bind tj_tap_regacc tj_tap_regacc_chk u_tap_regacc_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .tck          (tck),
    .trst_n       (trst_n),
    .req          (regacc.req),
    .write        (regacc.write),
    .addr         (regacc.addr),
    .wdata        (regacc.wdata),
    .ack          (regacc.ack),
    .error        (regacc.error),
    .req_dst_valid(req_dst_valid),
    .staged_q     (staged_q),
    .outstanding_q(outstanding_q),
    .done_q       (done_q),
    .lost_q       (lost_q),
    .resp_match   (resp_match),
    .start        (start)
);
