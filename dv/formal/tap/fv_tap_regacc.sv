// Formal harness of the REGACC access with a clk reset against its answer window.
module fv_tap_regacc
  import tj_pkg::*;
(
    input logic                  tck,
    input logic                  clk,
    input logic                  rst_n,
    input logic                  capture,
    input logic                  shift,
    input logic                  update,
    input logic                  tdi,
    input logic                  ack,
    input logic                  error,
    input logic [APB_DATA_W-1:0] rdata
);

  tj_regacc_if regacc ();

  logic tdo;

  tj_tap_regacc u_regacc (
      .clk      (clk),
      .rst_n    (rst_n),
      .tck      (tck),
      .trst_n   (1'b1),
      .tap_reset(1'b0),
      .select   (1'b1),
      .capture  (capture),
      .shift    (shift),
      .update   (update),
      .tdi      (tdi),
      .tdo      (tdo),
      .regacc   (regacc.requester)
  );

  assign regacc.ack   = ack;
  assign regacc.error = error;
  assign regacc.rdata = rdata;

  // CLK RESETS
  // Resets are counted from their first clk edge. The tck side records the
  // count at its own edges, so a reset counts as before a tck edge only if
  // its first edge comes at an earlier step.
  logic [3:0] clk_resets_q;
  logic       clk_in_reset_q;

  always_ff @(posedge clk) begin
    clk_in_reset_q <= !rst_n;
    if (!rst_n && !clk_in_reset_q) clk_resets_q <= clk_resets_q + 4'd1;
  end

  // ACKNOWLEDGE
  // The clk edge that samples the acknowledge, and the reset count at it
  logic       ack_toggle_q;
  logic [3:0] ack_resets_q;

  always_ff @(posedge clk) begin
    if (rst_n && regacc.req && ack) begin
      ack_toggle_q <= !ack_toggle_q;
      ack_resets_q <= clk_resets_q;
    end
  end

  // ACCESS RECORDS
  // The reset count at the start, at the tck edge that takes the answer and
  // at the fourth and fifth tck edges after the acknowledge
  logic [3:0] start_resets_q;
  logic [3:0] answer_resets_q;
  logic       ack_seen_q;
  logic       start_ack_q;
  logic [2:0] ack_edges_q;  // tck edges since the acknowledge, saturating
  logic [3:0] fourth_resets_q;
  logic [3:0] fifth_resets_q;
  logic       done_seen_q;
  logic       finish;
  logic       acked;  // the access was acknowledged after its start

  always_ff @(posedge tck) begin
    done_seen_q <= u_regacc.done_q;
    if (u_regacc.start) begin
      start_resets_q <= clk_resets_q;
      start_ack_q    <= ack_toggle_q;
    end
    if (u_regacc.resp_match) answer_resets_q <= clk_resets_q;
    if (ack_seen_q != ack_toggle_q) begin
      ack_seen_q  <= ack_toggle_q;
      ack_edges_q <= 3'd1;
    end else if (ack_edges_q != '1) begin
      ack_edges_q <= ack_edges_q + 3'd1;
    end
    if (ack_seen_q == ack_toggle_q && ack_edges_q == 3'd3) fourth_resets_q <= clk_resets_q;
    if (ack_seen_q == ack_toggle_q && ack_edges_q == 3'd4) fifth_resets_q <= clk_resets_q;
  end

  assign finish = u_regacc.done_q && !done_seen_q;
  assign acked  = ack_seen_q != start_ack_q;

`ifdef FORMAL
  // START
  // The trace begins with both sides idle and both crossings recovered, as
  // long after a reset, so the depth goes to accesses and not to a recovery.
  (* gclk *)logic       global_clock;
  logic [5:0] steps_q = '0;
  logic       captured_q;  // a Capture-DR since the last Update-DR

  always_ff @(posedge global_clock) begin
    if (steps_q != '1) steps_q <= steps_q + 6'd1;
  end

  always_ff @(posedge tck) begin
    if (capture) captured_q <= 1'b1;
    else if (update) captured_q <= 1'b0;
  end

  // TAP states and the register port
  always_comb begin
    assume (!(capture && shift) && !(capture && update) && !(shift && update));
    assume (!update || captured_q);
    assume (!ack || regacc.req);
    assume (!error || ack);
  end

  always_comb begin
    if (steps_q == '0) begin
      assume (!tck && !clk && rst_n);
      assume (!clk_in_reset_q && clk_resets_q == '0);
      assume (ack_seen_q == ack_toggle_q && start_ack_q == ack_toggle_q && done_seen_q == u_regacc.done_q);
      assume (!u_regacc.busy_at_capture_q && !u_regacc.staged_q && !u_regacc.outstanding_q);
      assume (!u_regacc.answered_q && u_regacc.confirm_q == '0 && !u_regacc.clk_reset_q);
      assume (u_regacc.acc_state_q == 2'd0);
      assume (u_regacc.u_request.src_req_q == 1'b0 && u_regacc.u_request.dst_ack_q == 1'b0);
      assume (!u_regacc.u_request.src_done_q && !u_regacc.u_request.src_drop_q && !u_regacc.u_request.dst_valid_q);
      assume (u_regacc.u_response.src_req_q == 1'b0 && u_regacc.u_response.dst_ack_q == 1'b0);
      assume (!u_regacc.u_response.src_done_q && !u_regacc.u_response.src_drop_q && !u_regacc.u_response.dst_valid_q);
      assume (!u_regacc.u_request.u_src_side.recovering_q && u_regacc.u_request.u_src_side.steps_q == 3'd6);
      assume (!u_regacc.u_request.u_dst_side.recovering_q && u_regacc.u_request.u_dst_side.steps_q == 3'd6);
      assume (!u_regacc.u_response.u_src_side.recovering_q && u_regacc.u_response.u_src_side.steps_q == 3'd6);
      assume (!u_regacc.u_response.u_dst_side.recovering_q && u_regacc.u_response.u_dst_side.steps_q == 3'd6);
      assume (!u_regacc.u_request.u_src_side.step_q && !u_regacc.u_request.u_dst_side.step_q);
      assume (!u_regacc.u_response.u_src_side.step_q && !u_regacc.u_response.u_dst_side.step_q);
      // synchronizers settled on the other side's flops, mirrors free
      assume (u_regacc.u_request.u_src_sync.meta_q == {3'b000, u_regacc.u_request.u_dst_side.mirror_q});
      assume (u_regacc.u_request.u_dst_sync.meta_q == {3'b000, u_regacc.u_request.u_src_side.mirror_q});
      assume (u_regacc.u_response.u_src_sync.meta_q == {3'b000, u_regacc.u_response.u_dst_side.mirror_q});
      assume (u_regacc.u_response.u_dst_sync.meta_q == {3'b000, u_regacc.u_response.u_src_side.mirror_q});
      assume (u_regacc.u_request.u_src_sync.sync_q == u_regacc.u_request.u_src_sync.meta_q);
      assume (u_regacc.u_request.u_dst_sync.sync_q == u_regacc.u_request.u_dst_sync.meta_q);
      assume (u_regacc.u_response.u_src_sync.sync_q == u_regacc.u_response.u_src_sync.meta_q);
      assume (u_regacc.u_response.u_dst_sync.sync_q == u_regacc.u_response.u_dst_sync.meta_q);
      assume (u_regacc.u_request.u_src_sync.d_last_q == u_regacc.u_request.u_src_sync.meta_q);
      assume (u_regacc.u_request.u_dst_sync.d_last_q == u_regacc.u_request.u_dst_sync.meta_q);
      assume (u_regacc.u_response.u_src_sync.d_last_q == u_regacc.u_response.u_src_sync.meta_q);
      assume (u_regacc.u_response.u_dst_sync.d_last_q == u_regacc.u_response.u_dst_sync.meta_q);
    end
  end

  // PROPERTIES
  always_comb begin
    if (steps_q != '0 && finish && !u_regacc.lost_q) begin
      a_finished_after_answer : assert (answer_resets_q == start_resets_q);
      if (acked) a_lost_before_fourth : assert (fourth_resets_q == ack_resets_q);
    end
    if (steps_q != '0) begin
      c_finished : cover (finish && !u_regacc.lost_q && acked);
      c_lost_after_answer : cover (finish && u_regacc.lost_q && acked && answer_resets_q == start_resets_q);
      c_finished_before_fifth : cover (finish && !u_regacc.lost_q && acked && fifth_resets_q != ack_resets_q);
    end
  end
`endif

endmodule
