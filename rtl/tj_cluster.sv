// Controller of one cluster, reached from the hub over its link.
module tj_cluster
  import tj_pkg::*;
#(
    parameter int N_MEMS = 4
) (
    input  logic                          clk,
    input  logic                          rst_n,
    // link
    input  logic [       1:0]             dn_valid_i,
    input  logic [  LINK_W:0]             dn_data_i,
    output logic [       1:0]             up_valid_o,
    output logic [  LINK_W:0]             up_data_o,
    // collars
    output logic [ CMD_W-1:0]             cmd_o,
    input  logic [N_MEMS-1:0][RESP_W-1:0] resp_i,
    output logic                          chain_en_o,
    output logic                          chain_si_o,
    input  logic                          chain_so_i,
    output logic                          repair_done_o
);

  localparam int PAYLOAD_W = LINK_HEAD_W + LINK_BODY_W;

  if (N_MEMS < 1 || N_MEMS > MAX_MEMS) begin : g_bad_mems
    $error("tj_cluster: N_MEMS %0d out of range", N_MEMS);
  end

  // UNIT INTERFACES
  tj_march_if march_ctl ();
  tj_bira_if bira_lane[LANES] ();

  // LINK RECEIVE
  logic msg_valid;
  logic [LINK_OP_W-1:0] msg_op;
  logic [PAYLOAD_W-1:0] msg_payload;
  logic rx_fault_valid;
  link_fault_e rx_fault_reason;
  logic [LINK_OP_W-1:0] rx_fault_op;
  logic rx_shift;
  logic rx_shift_data;

  tj_cluster_rx u_rx (
      .clk           (clk),
      .rst_n         (rst_n),
      .dn_valid_i    (dn_valid_i),
      .dn_data_i     (dn_data_i),
      .msg_valid_o   (msg_valid),
      .msg_op_o      (msg_op),
      .msg_payload_o (msg_payload),
      .fault_valid_o (rx_fault_valid),
      .fault_reason_o(rx_fault_reason),
      .fault_op_o    (rx_fault_op),
      .shift_o       (rx_shift),
      .shift_data_o  (rx_shift_data)
  );

  // LINK PORT
  logic up_beat_valid;
  link_beat_t up_beat;
  logic linked;
  logic launch;
  logic [LANES-1:0] launch_lanes;
  logic [LANES-1:0][MEM_IDX_W-1:0] launch_mem;
  type_entry_t launch_entry;
  phase_sel_t launch_phases;
  logic abort;
  logic seq_idle;
  logic seq_record;
  logic seq_done;
  logic [LANES-1:0] group_lanes;
  mem_result_t [LANES-1:0] group_result;
  logic chain_cmd_valid;
  link_chain_e chain_cmd;
  logic [CHAIN_LEN_W-1:0] chain_length;
  logic chain_refuse;
  logic chain_close;
  logic chain_idle;
  logic chain_open;
  logic chain_answer_valid;
  up_chain_t chain_answer;
  logic diag_flush;
  logic diag_empty;
  up_diag_t diag_head;
  logic diag_pop;

  logic [LANES-1:0] seq_lanes;
  logic [LANES-1:0][MEM_IDX_W-1:0] seq_lane_mem;
  march_elem_t [ELEMENTS-1:0] prog_elem;
  background_t [BACKGROUNDS-1:0] prog_bg;
  section_t [2:0] prog_section;

  tj_cluster_link #(
      .N_MEMS(N_MEMS)
  ) u_link (
      .clk                 (clk),
      .rst_n               (rst_n),
      .msg_valid_i         (msg_valid),
      .msg_op_i            (msg_op),
      .msg_payload_i       (msg_payload),
      .rx_fault_valid_i    (rx_fault_valid),
      .rx_fault_reason_i   (rx_fault_reason),
      .rx_fault_op_i       (rx_fault_op),
      .up_valid_o          (up_beat_valid),
      .up_beat_o           (up_beat),
      .linked_o            (linked),
      .elem_o              (prog_elem),
      .bg_o                (prog_bg),
      .section_o           (prog_section),
      .launch_o            (launch),
      .launch_lanes_o      (launch_lanes),
      .launch_mem_o        (launch_mem),
      .launch_entry_o      (launch_entry),
      .launch_phases_o     (launch_phases),
      .abort_o             (abort),
      .seq_idle_i          (seq_idle),
      .seq_record_i        (seq_record),
      .seq_done_i          (seq_done),
      .group_lanes_i       (group_lanes),
      .group_mem_i         (seq_lane_mem),
      .group_result_i      (group_result),
      .chain_cmd_valid_o   (chain_cmd_valid),
      .chain_cmd_o         (chain_cmd),
      .chain_length_o      (chain_length),
      .chain_refuse_o      (chain_refuse),
      .chain_close_o       (chain_close),
      .chain_idle_i        (chain_idle),
      .chain_open_i        (chain_open),
      .chain_answer_valid_i(chain_answer_valid),
      .chain_answer_i      (chain_answer),
      .diag_flush_o        (diag_flush),
      .diag_empty_i        (diag_empty),
      .diag_head_i         (diag_head),
      .diag_pop_o          (diag_pop),
      .repair_done_o       (repair_done_o)
  );

  // GROUP SEQUENCER
  rmode_e seq_rmode;
  mg_op_e seq_mg_op;
  logic [MEM_IDX_W-1:0] seq_mg_mem;
  logic seq_mg_col;
  logic [1:0] seq_mg_spare;
  logic seq_mg_en;
  logic [ROW_W-1:0] seq_mg_addr;
  resp_t [LANES-1:0] lane_resp_q;
  logic [LANES-1:0] route_lanes;
  section_e route_section;
  logic diag_on;
  logic diag_hold;

  logic [LANES-1:0] bira_load;
  logic bira_load_verify;
  type_entry_t bira_entry;
  logic [LANES-1:0][MAX_SPARE_ROWS-1:0] bira_row_good;
  logic [LANES-1:0][MAX_SPARE_COLS-1:0] bira_col_good;
  repair_state_t [LANES-1:0] bira_state;
  logic [LANES-1:0] bira_finish;
  logic [LANES-1:0] bira_all_failed;
  logic [LANES-1:0] bira_result_valid;
  logic [LANES-1:0] bira_repairable;
  repair_state_t [LANES-1:0] bira_repair;
  logic [LANES-1:0][MAX_SPARE_ROWS-1:0] bira_suspect_rows;
  logic [LANES-1:0][MAX_SPARE_COLS-1:0] bira_suspect_cols;
  logic [LANES-1:0] bira_uncovered;

  tj_group_seq u_seq (
      .clk                (clk),
      .rst_n              (rst_n),
      .launch_i           (launch),
      .launch_lanes_i     (launch_lanes),
      .launch_mem_i       (launch_mem),
      .launch_entry_i     (launch_entry),
      .launch_phases_i    (launch_phases),
      .abort_i            (abort),
      .hold_i             (diag_hold),
      .idle_o             (seq_idle),
      .record_o           (seq_record),
      .done_o             (seq_done),
      .group_lanes_o      (group_lanes),
      .result_o           (group_result),
      .lane_valid_o       (seq_lanes),
      .lane_mem_o         (seq_lane_mem),
      .rmode_o            (seq_rmode),
      .mg_op_o            (seq_mg_op),
      .mg_mem_o           (seq_mg_mem),
      .mg_col_o           (seq_mg_col),
      .mg_spare_o         (seq_mg_spare),
      .mg_en_o            (seq_mg_en),
      .mg_addr_o          (seq_mg_addr),
      .march              (march_ctl.seq),
      .lane_resp_i        (lane_resp_q),
      .route_lanes_o      (route_lanes),
      .route_section_o    (route_section),
      .diag_on_o          (diag_on),
      .bira_load_o        (bira_load),
      .bira_load_verify_o (bira_load_verify),
      .bira_entry_o       (bira_entry),
      .bira_row_good_o    (bira_row_good),
      .bira_col_good_o    (bira_col_good),
      .bira_state_o       (bira_state),
      .bira_finish_o      (bira_finish),
      .bira_all_failed_i  (bira_all_failed),
      .bira_result_valid_i(bira_result_valid),
      .bira_repairable_i  (bira_repairable),
      .bira_repair_i      (bira_repair),
      .bira_suspect_rows_i(bira_suspect_rows),
      .bira_suspect_cols_i(bira_suspect_cols),
      .bira_uncovered_i   (bira_uncovered)
  );

  // MARCH ENGINE
  tj_march u_march (
      .clk      (clk),
      .rst_n    (rst_n),
      .elem_i   (prog_elem),
      .bg_i     (prog_bg),
      .section_i(prog_section),
      .ctl      (march_ctl.march)
  );

  // ANALYZERS
  for (genvar k = 0; k < LANES; k++) begin : g_lane
    assign bira_lane[k].load = bira_load[k];
    assign bira_lane[k].load_verify = bira_load_verify;
    assign bira_lane[k].entry = bira_entry;
    assign bira_lane[k].row_good = bira_row_good[k];
    assign bira_lane[k].col_good = bira_col_good[k];
    assign bira_lane[k].state = bira_state[k];
    assign bira_lane[k].word_valid = lane_resp_q[k].fail && route_lanes[k];
    assign bira_lane[k].word_addr = lane_resp_q[k].addr;
    assign bira_lane[k].word_vec = lane_resp_q[k].vec;
    assign bira_lane[k].finish = bira_finish[k];

    assign bira_all_failed[k] = bira_lane[k].all_failed;
    assign bira_result_valid[k] = bira_lane[k].result_valid;
    assign bira_repairable[k] = bira_lane[k].repairable;
    assign bira_repair[k] = bira_lane[k].repair;
    assign bira_suspect_rows[k] = bira_lane[k].suspect_rows;
    assign bira_suspect_cols[k] = bira_lane[k].suspect_cols;
    assign bira_uncovered[k] = bira_lane[k].uncovered;

    tj_bira #(
        .MAX_ROWS(MAX_SPARE_ROWS),
        .MAX_COLS(MAX_SPARE_COLS)
    ) u_bira (
        .clk  (clk),
        .rst_n(rst_n),
        .lane (bira_lane[k].bira)
    );
  end

  // LANE MUX REGISTER
  // The selected responses are registered here so analyzer stage 1 starts
  // from a flop. This register is counted in the fixed response latency.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lane_resp_q <= '0;
    end else begin
      for (int k = 0; k < LANES; k++) begin
        if (int'(seq_lane_mem[k]) < N_MEMS) begin
          lane_resp_q[k] <= resp_t'(resp_i[seq_lane_mem[k]]);
        end else begin
          lane_resp_q[k] <= '0;
        end
      end
    end
  end

  // REPAIR CHAIN
  logic   chain_mg_valid;
  mg_op_e chain_mg_op;
  logic   chain_out_valid;
  logic   chain_out_data;

  tj_rchain u_rchain (
      .clk           (clk),
      .rst_n         (rst_n),
      .cmd_valid_i   (chain_cmd_valid),
      .cmd_i         (chain_cmd),
      .length_i      (chain_length),
      .refuse_i      (chain_refuse),
      .close_i       (chain_close),
      .answer_valid_o(chain_answer_valid),
      .answer_o      (chain_answer),
      .idle_o        (chain_idle),
      .open_o        (chain_open),
      .shift_i       (rx_shift && linked),
      .shift_data_i  (rx_shift_data),
      .out_valid_o   (chain_out_valid),
      .out_data_o    (chain_out_data),
      .mg_valid_o    (chain_mg_valid),
      .mg_op_o       (chain_mg_op),
      .chain_en_o    (chain_en_o),
      .chain_si_o    (chain_si_o),
      .chain_so_i    (chain_so_i)
  );

  // DIAGNOSIS BUFFER
  // A diagnosis group holds one memory, so at most one lane fails per cycle.
  // The lowest failing lane is taken should the hub launch more.
  logic diag_push;
  up_diag_t diag_word;
  logic march_compare;

  always_comb begin
    diag_push = 1'b0;
    diag_word = '0;
    for (int k = LANES - 1; k >= 0; k--) begin
      if (lane_resp_q[k].fail && seq_lanes[k]) begin
        diag_push = diag_on && !seq_idle;
        diag_word.mem = seq_lane_mem[k];
        diag_word.addr = lane_resp_q[k].addr;
        diag_word.vec = lane_resp_q[k].vec;
      end
    end
    diag_word.phase = route_section;
  end

  assign march_compare = march_ctl.op_valid && march_ctl.op_compare && !march_ctl.op_write;

  tj_cluster_diag u_diag (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush_i  (diag_flush),
      .push_i   (diag_push),
      .word_i   (diag_word),
      .pop_i    (diag_pop),
      .head_o   (diag_head),
      .empty_o  (diag_empty),
      .diag_on_i(diag_on && !seq_idle),
      .compare_i(march_compare),
      .latency_i(launch_entry.latency),
      .hold_o   (diag_hold)
  );

  // COMMAND BUS
  // Chain commands are refused while a group runs and a launch is refused
  // while a chain command is open, so the two management sources never meet.
  cmd_t cmd_d;
  cmd_t cmd_q;

  always_comb begin
    cmd_d = '0;
    cmd_d.op_valid = march_ctl.op_valid;
    cmd_d.op_write = march_ctl.op_write;
    cmd_d.op_compare = march_ctl.op_compare;
    cmd_d.op_addr = march_ctl.op_addr;
    cmd_d.op_tile = march_ctl.op_tile;
    cmd_d.lane_valid = seq_lanes;
    cmd_d.lane_mem = seq_lane_mem;
    cmd_d.rmode = seq_rmode;
    if (chain_mg_valid) begin
      cmd_d.mg_op  = chain_mg_op;
      cmd_d.mg_all = 1'b1;
    end else begin
      cmd_d.mg_op = seq_mg_op;
      cmd_d.mg_mem = seq_mg_mem;
      cmd_d.mg_col = seq_mg_col;
      cmd_d.mg_spare = seq_mg_spare;
      cmd_d.mg_en = seq_mg_en;
      cmd_d.mg_addr = seq_mg_addr;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cmd_q <= '0;
    end else begin
      cmd_q <= cmd_d;
    end
  end

  assign cmd_o = cmd_q;

  // UPSTREAM PINS
  // Both halves come straight from flops: the arbiter's beat register and the
  // chain controller's out-bit register.
  assign up_valid_o = {chain_out_valid, up_beat_valid};
  assign up_data_o = {chain_out_data, up_beat};

endmodule
