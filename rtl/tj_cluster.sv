// One cluster: march engine, four analyzers, group sequencer and repair chain.
module tj_cluster
  import tj_pkg::*;
#(
    parameter int CLUSTER = 0,
    parameter int N_MEMS = 4,
    parameter logic [MAX_MEMS*TYPE_W-1:0] TYPE_MAP = '0,  // type of memory m at [m*4 +: 4]
    parameter bit HAS_DIAG = 1'b0
) (
    input  logic                                            clk,
    input  logic                                            rst_n,
           tj_launch_if.cluster                             launch,
           tj_prog_if.march                                 prog,
           tj_chain_if.rchain                               chain_access,
    input  type_entry_t         [    TYPES-1:0]             type_table,
    output logic                [    CMD_W-1:0]             cmd_o,
    input  logic                [   N_MEMS-1:0][RESP_W-1:0] resp_i,
    output logic                                            chain_en_o,
    output logic                                            chain_si_o,
    input  logic                                            chain_so_i,
    output logic                                            diag_valid_o,
    output logic                [MEM_IDX_W-1:0]             diag_mem_o,
    output section_e                                        diag_phase_o,
    output logic                [   ADDR_W-1:0]             diag_addr_o,
    output logic                [   DATA_W-1:0]             diag_vec_o
);

  if (N_MEMS < 1 || N_MEMS > MAX_MEMS) begin : g_bad_mems
    $error("tj_cluster %0d: N_MEMS %0d out of range", CLUSTER, N_MEMS);
  end

  // UNIT INTERFACES
  tj_march_if march_ctl ();
  tj_bira_if bira_lane[LANES] ();

  // GROUP SEQUENCER
  logic [LANES-1:0] seq_lanes;
  logic [LANES-1:0][MEM_IDX_W-1:0] seq_lane_mem;
  rmode_e seq_rmode;
  mg_op_e seq_mg_op;
  logic [MEM_IDX_W-1:0] seq_mg_mem;
  logic seq_mg_col;
  logic [1:0] seq_mg_spare;
  logic seq_mg_en;
  logic [ROW_W-1:0] seq_mg_addr;
  logic seq_idle;
  logic seq_record;
  logic seq_done;
  logic [LANES-1:0] group_lanes;
  mem_result_t [LANES-1:0] group_result;
  resp_t [LANES-1:0] lane_resp_q;
  logic [LANES-1:0] route_lanes;
  section_e route_section;
  logic diag_on;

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
      .launch_i           (launch.launch),
      .launch_lanes_i     (launch.lane_valid),
      .launch_mem_i       (launch.lane_mem),
      .launch_entry_i     (launch.entry),
      .launch_phases_i    (launch.phases),
      .abort_i            (launch.abort),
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

  assign launch.idle = seq_idle;
  assign launch.done = seq_done;

  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      launch.verdict[k] = group_result[k].verdict;
    end
  end

  // MARCH ENGINE
  tj_march u_march (
      .clk  (clk),
      .rst_n(rst_n),
      .prog (prog),
      .ctl  (march_ctl.march)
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
  // verilator lint_off UNUSEDSIGNAL
  // The loader path is not driven in this cluster yet.
  logic   boot_so_unused;
  // verilator lint_on UNUSEDSIGNAL

  tj_rchain #(
      .N_MEMS  (N_MEMS),
      .TYPE_MAP(TYPE_MAP)
  ) u_rchain (
      .clk       (clk),
      .rst_n     (rst_n),
      .access    (chain_access),
      .type_table(type_table),
      .boot_sel_i(1'b0),
      .boot_en_i (1'b0),
      .boot_si_i (1'b0),
      .boot_so_o (boot_so_unused),
      .mg_valid_o(chain_mg_valid),
      .mg_op_o   (chain_mg_op),
      .chain_en_o(chain_en_o),
      .chain_si_o(chain_si_o),
      .chain_so_i(chain_so_i)
  );

  // COMMAND BUS
  // The registers refuse chain access while a run is busy, so the two
  // management sources never meet. The chain wins if they ever did.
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

  // RESULT LATCHES
  mem_result_t [N_MEMS-1:0] result_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      result_q <= '0;
    end else begin
      if (launch.clear) begin
        result_q <= '0;
      end
      if (launch.mark && int'(launch.mark_mem) < N_MEMS) begin
        result_q[launch.mark_mem] <= '{verdict: launch.mark_verdict, default: '0};
      end
      if (seq_record) begin
        for (int k = 0; k < LANES; k++) begin
          if (group_lanes[k] && int'(seq_lane_mem[k]) < N_MEMS) begin
            result_q[seq_lane_mem[k]] <= group_result[k];
          end
        end
      end
    end
  end

  assign launch.result = int'(launch.result_sel) < N_MEMS ? result_q[launch.result_sel] : '0;

  // DIAGNOSIS STREAM
  if (HAS_DIAG) begin : g_diag
    logic diag_valid_q;
    logic [MEM_IDX_W-1:0] diag_mem_q;
    section_e diag_phase_q;
    logic [ADDR_W-1:0] diag_addr_q;
    logic [DATA_W-1:0] diag_vec_q;
    logic [LANES-1:0] diag_hits;
    logic [LANE_W-1:0] diag_lane;

    // Diagnosis runs one memory at a time, so the lowest lane is the only one.
    always_comb begin
      diag_hits = '0;
      diag_lane = '0;
      for (int k = LANES - 1; k >= 0; k--) begin
        diag_hits[k] = lane_resp_q[k].fail && route_lanes[k];
        if (diag_hits[k]) begin
          diag_lane = LANE_W'(unsigned'(k));
        end
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        diag_valid_q <= 1'b0;
      end else begin
        diag_valid_q <= diag_on && |diag_hits;
      end
    end

    always_ff @(posedge clk) begin
      if (diag_on && |diag_hits) begin
        diag_mem_q   <= seq_lane_mem[diag_lane];
        diag_phase_q <= route_section;
        diag_addr_q  <= lane_resp_q[diag_lane].addr;
        diag_vec_q   <= lane_resp_q[diag_lane].vec;
      end
    end

    assign diag_valid_o = diag_valid_q;
    assign diag_mem_o   = diag_mem_q;
    assign diag_phase_o = diag_phase_q;
    assign diag_addr_o  = diag_addr_q;
    assign diag_vec_o   = diag_vec_q;
  end else begin : g_no_diag
    // verilator lint_off UNUSEDSIGNAL
    // Routing of failing words to the log has no use without the log.
    logic unused_route;
    // verilator lint_on UNUSEDSIGNAL

    assign unused_route = diag_on ^ ^route_section;
    assign diag_valid_o = 1'b0;
    assign diag_mem_o   = '0;
    assign diag_phase_o = SEC_SPARE;
    assign diag_addr_o  = '0;
    assign diag_vec_o   = '0;
  end

endmodule
