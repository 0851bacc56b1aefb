// Bound assertions of the cluster: lane register, command bus and group completion.
// verilator lint_off UNUSEDSIGNAL
// The checker takes whole buses and looks at a few fields of each.
module tj_cluster_chk
  import tj_pkg::*;
#(
    parameter int N_MEMS = 4
) (
    input logic                                       clk,
    input logic                                       rst_n,
    input cmd_t                                       cmd_q,
    input logic        [   N_MEMS-1:0][   RESP_W-1:0] resp_i,
    input resp_t       [    LANES-1:0]                lane_resp_q,
    input logic        [    LANES-1:0][MEM_IDX_W-1:0] seq_lane_mem,
    input logic                                       chain_mg_valid,
    input mg_op_e                                     seq_mg_op,
    input logic                                       launch_valid,
    input type_entry_t                                launch_entry,
    input logic                                       seq_idle,
    input logic                                       seq_record,
    input logic                                       seq_done,
    input logic        [    LANES-1:0]                group_lanes,
    input mem_result_t [    LANES-1:0]                group_result,
    input logic        [    LANES-1:0]                route_lanes,
    input logic        [    LANES-1:0]                bira_load,
    input logic        [    LANES-1:0]                bira_finish,
    // link pins and what the link port takes
    input logic        [          1:0]                dn_valid_i,
    input logic        [     LINK_W:0]                dn_data_i,
    input logic        [          1:0]                up_valid_o,
    input logic        [     LINK_W:0]                up_data_o,
    input logic                                       rx_msg_valid,
    input logic        [LINK_OP_W-1:0]                rx_msg_op,
    input logic                                       link_take,
    input logic                                       done_owed,       // group running or its UP_DONE waiting
    input logic                                       chain_shift,
    input logic                                       chain_en_o
);
  // verilator lint_on UNUSEDSIGNAL

  localparam int HISTORY = RESP_FIXED + MAX_LATENCY + 1;
  localparam int BIRA_RESULT_LAT = 3;  // finish to result_valid in tj_bira
  localparam int AGE_W = $clog2(LINK_ANSWER + 1);
  localparam logic [AGE_W-1:0] ANSWER_DUE = AGE_W'(LINK_ANSWER - 1);  // age k - 1 in the k-th cycle
  localparam int ABORT_AGE_W = $clog2(LINK_ABORT_MAX + 1);
  localparam logic [ABORT_AGE_W-1:0] ABORT_DUE = ABORT_AGE_W'(LINK_ABORT_MAX - 1);

  logic past_valid_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      past_valid_q <= 1'b0;
    end else begin
      past_valid_q <= 1'b1;
    end
  end

  // LANE MUX REGISTER
  resp_t [LANES-1:0] lane_expected;

  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      lane_expected[k] = int'(seq_lane_mem[k]) < N_MEMS ? resp_t'(resp_i[seq_lane_mem[k]]) : '0;
    end
  end

  for (genvar k = 0; k < LANES; k++) begin : g_lane
    logic finished_q;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        finished_q <= 1'b0;
      end else if (bira_load[k]) begin
        finished_q <= 1'b0;
      end else if (bira_finish[k]) begin
        finished_q <= 1'b1;
      end
    end

    assert property (@(posedge clk) disable iff (!rst_n) past_valid_q |-> lane_resp_q[k] == $past(lane_expected[k]));

    // every failing word of a section reaches the analyzer before its finish
    assert property (@(posedge clk) disable iff (!rst_n)
        (finished_q || bira_finish[k]) |-> !(lane_resp_q[k].fail && route_lanes[k]));

    // no load from a finish until its result_valid
    logic [BIRA_RESULT_LAT-1:1] finish_age_q;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        finish_age_q <= '0;
      end else begin
        finish_age_q <= {finish_age_q[BIRA_RESULT_LAT-2:1], bira_finish[k]};
      end
    end

    a_no_load_before_result :
    assert property (@(posedge clk) disable iff (!rst_n) bira_load[k] |-> !bira_finish[k] && finish_age_q == '0);
  end

  // COMMAND BUS
  logic [HISTORY-2:0] compare_history_q;
  logic [HISTORY-1:0] compare_history;
  logic [HISTORY-1:0] read_window;
  logic [  LAT_W-1:0] latency_q;

  assign compare_history = {compare_history_q[HISTORY-2:0], cmd_q.op_valid && cmd_q.op_compare && !cmd_q.op_write};

  always_comb begin
    for (int i = 0; i < HISTORY; i++) begin
      read_window[i] = i <= RESP_FIXED + int'(latency_q);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      compare_history_q <= '0;
      latency_q <= LAT_W'(MAX_LATENCY);
    end else begin
      compare_history_q <= compare_history[HISTORY-2:0];
      if (launch_valid && seq_idle) begin
        latency_q <= launch_entry.latency;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) !(chain_mg_valid && seq_mg_op != MG_NONE));

  // A state read never meets a failing word on a response port.
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_q.mg_op == MG_READ |-> (compare_history & read_window) == '0);

  assert property (@(posedge clk) disable iff (!rst_n) cmd_q.mg_op != MG_NONE && !cmd_q.mg_all |->
      int'(cmd_q.mg_mem) < N_MEMS);

  // A collar applies a command the cycle after it is on the bus, and a shift
  // must not meet a capture, clear or update there. The rule is checked on
  // the cluster's own enable, so a collar whose enable pin is held by a
  // fault does not trip it.
  no_shift_with_capture :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_q.mg_op inside {MG_CAPTURE_ALL, MG_CAPTURE_NEW, MG_UPDATE, MG_CLEAR_SHADOW} |=> !chain_en_o);

  // GROUP COMPLETION
  logic outstanding_q;
  logic [2:0] retry_limit_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding_q <= 1'b0;
      retry_limit_q <= '0;
    end else begin
      if (launch_valid && seq_idle) begin
        outstanding_q <= 1'b1;
        retry_limit_q <= launch_entry.spare_rows + 3'(launch_entry.spare_cols);
      end else if (seq_done) begin
        outstanding_q <= 1'b0;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) launch_valid |-> seq_idle);
  assert property (@(posedge clk) disable iff (!rst_n) seq_done |-> outstanding_q);
  assert property (@(posedge clk) disable iff (!rst_n) seq_done |=> !seq_done);
  assert property (@(posedge clk) disable iff (!rst_n) seq_record |=> seq_done);
  assert property (@(posedge clk) disable iff (!rst_n) outstanding_q |-> !seq_idle);

  for (genvar k = 0; k < LANES; k++) begin : g_result
    logic legal;

    assign legal = group_result[k].verdict inside {VERDICT_PASS, VERDICT_REPAIRED, VERDICT_UNREPAIRABLE,
        VERDICT_VERIFY_FAIL, VERDICT_REPAIRABLE, VERDICT_ABORTED};

    assert property (@(posedge clk) disable iff (!rst_n) seq_done && group_lanes[k] |-> legal);
    assert property (@(posedge clk) disable iff (!rst_n) seq_done && group_lanes[k] |->
        group_result[k].retries <= retry_limit_q);
    assert property (@(posedge clk) disable iff (!rst_n) seq_done && group_lanes[k] &&
        group_result[k].verdict != VERDICT_REPAIRED && group_result[k].verdict != VERDICT_REPAIRABLE |->
        group_result[k].new_rows == '0 && group_result[k].new_cols == '0);
  end

  // LINK START
  link_beat_t dn_beat;
  link_beat_t up_beat;
  logic dn_sync_beat;
  logic up_ready_beat;
  logic answer_owed_q;
  logic [AGE_W-1:0] answer_age_q;
  logic ready_left_q;
  logic ready_left;

  assign dn_beat = link_beat_t'(dn_data_i[LINK_W-1:0]);
  assign up_beat = link_beat_t'(up_data_o[LINK_W-1:0]);
  assign dn_sync_beat = dn_valid_i[0] && dn_beat.first && dn_beat.data[LINK_DATA_W-1-:LINK_OP_W] == DN_SYNC;
  assign up_ready_beat = up_valid_o[0] && up_beat.first && up_beat.data[LINK_DATA_W-1-:LINK_OP_W] == UP_READY;
  assign ready_left = ready_left_q || up_ready_beat;

  // A later DN_SYNC restarts the count, because the answer then carries its epoch.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      answer_owed_q <= 1'b0;
      answer_age_q  <= '0;
    end else if (dn_sync_beat) begin
      answer_owed_q <= 1'b1;
      answer_age_q  <= '0;
    end else if (up_ready_beat) begin
      answer_owed_q <= 1'b0;
    end else if (answer_owed_q) begin
      answer_age_q <= answer_age_q + 1'b1;
    end
  end

  // UP_READY left since the latest DN_SYNC was decoded
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready_left_q <= 1'b0;
    end else if (rx_msg_valid && rx_msg_op == LINK_OP_W'(DN_SYNC)) begin
      ready_left_q <= 1'b0;
    end else if (up_ready_beat) begin
      ready_left_q <= 1'b1;
    end
  end

  a_sync_answered :
  assert property (@(posedge clk) disable iff (!rst_n) answer_owed_q && answer_age_q == ANSWER_DUE |-> up_ready_beat);

  // ABORT ANSWER
  // The count starts at the DN_ABORT beat on the pins and is dropped when the
  // link decodes it with no UP_DONE owed, or by a DN_SYNC, which drops the
  // UP_DONE too. A second DN_ABORT keeps the first count.
  logic dn_abort_beat;
  logic up_done_beat;
  logic abort_owed_q;
  logic [ABORT_AGE_W-1:0] abort_age_q;

  assign dn_abort_beat = dn_valid_i[0] && dn_beat.first && dn_beat.data[LINK_DATA_W-1-:LINK_OP_W] == DN_ABORT;
  assign up_done_beat  = up_valid_o[0] && up_beat.first && up_beat.data[LINK_DATA_W-1-:LINK_OP_W] == UP_DONE;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      abort_owed_q <= 1'b0;
      abort_age_q  <= '0;
    end else if (up_done_beat || dn_sync_beat) begin
      abort_owed_q <= 1'b0;
    end else if (rx_msg_valid && rx_msg_op == LINK_OP_W'(DN_ABORT) && !(link_take && done_owed)) begin
      abort_owed_q <= 1'b0;
    end else if (dn_abort_beat && !abort_owed_q) begin
      abort_owed_q <= 1'b1;
      abort_age_q  <= '0;
    end else if (abort_owed_q) begin
      abort_age_q <= abort_age_q + 1'b1;
    end
  end

  a_abort_answered :
  assert property (@(posedge clk) disable iff (!rst_n) abort_owed_q && abort_age_q == ABORT_DUE |-> up_done_beat);

  a_nothing_before_ready :
  assert property (@(posedge clk) disable iff (!rst_n) link_take && rx_msg_op != LINK_OP_W'(DN_SYNC) |-> ready_left);
  a_no_shift_before_ready :
  assert property (@(posedge clk) disable iff (!rst_n) chain_shift |-> ready_left);

endmodule

bind tj_cluster tj_cluster_chk #(
    .N_MEMS(N_MEMS)
) u_cluster_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .cmd_q         (cmd_q),
    .resp_i        (resp_i),
    .lane_resp_q   (lane_resp_q),
    .seq_lane_mem  (seq_lane_mem),
    .chain_mg_valid(chain_mg_valid),
    .seq_mg_op     (seq_mg_op),
    .launch_valid  (launch),
    .launch_entry  (launch_entry),
    .seq_idle      (seq_idle),
    .seq_record    (seq_record),
    .seq_done      (seq_done),
    .group_lanes   (group_lanes),
    .group_result  (group_result),
    .route_lanes   (route_lanes),
    .bira_load     (bira_load),
    .bira_finish   (bira_finish),
    .dn_valid_i    (dn_valid_i),
    .dn_data_i     (dn_data_i),
    .up_valid_o    (up_valid_o),
    .up_data_o     (up_data_o),
    .rx_msg_valid  (msg_valid),
    .rx_msg_op     (msg_op),
    .link_take     (u_link.take),
    .done_owed     (u_link.group_busy || u_link.refused_pending_q),
    .chain_shift   (u_rchain.shift_i),
    .chain_en_o    (chain_en_o)
);
