// Flat-port shell that lays out a cluster's group sequencer and march engine together, as tj_cluster joins them.
module tj_seq_march_syn
  import tj_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // LAUNCH AND COMPLETION
    input  logic                                   launch_i,
    input  logic        [LANES-1:0]                launch_lanes_i,
    input  logic        [LANES-1:0][MEM_IDX_W-1:0] launch_mem_i,
    input  type_entry_t                            launch_entry_i,
    input  phase_sel_t                             launch_phases_i,
    input  logic                                   abort_i,
    input  logic                                   hold_i,
    output logic                                   idle_o,
    output logic                                   record_o,
    output logic                                   done_o,
    output logic        [LANES-1:0]                group_lanes_o,
    output mem_result_t [LANES-1:0]                result_o,

    // PROGRAM COPY
    input march_elem_t [   ELEMENTS-1:0] elem_i,
    input background_t [BACKGROUNDS-1:0] bg_i,
    input section_t    [            2:0] section_i,

    // COMMAND BUS FIELDS
    output logic                                  op_valid_o,
    output logic                                  op_write_o,
    output logic                                  op_compare_o,
    output logic   [   ADDR_W-1:0]                op_addr_o,
    output logic   [   TILE_W-1:0]                op_tile_o,
    output logic   [    LANES-1:0]                lane_valid_o,
    output logic   [    LANES-1:0][MEM_IDX_W-1:0] lane_mem_o,
    output rmode_e                                rmode_o,
    output mg_op_e                                mg_op_o,
    output logic   [MEM_IDX_W-1:0]                mg_mem_o,
    output logic                                  mg_col_o,
    output logic   [          1:0]                mg_spare_o,
    output logic                                  mg_en_o,
    output logic   [    ROW_W-1:0]                mg_addr_o,

    // LANE REGISTER
    input  resp_t    [LANES-1:0] lane_resp_i,
    output logic     [LANES-1:0] route_lanes_o,
    output section_e             route_section_o,
    output logic                 diag_on_o,

    // ANALYZERS
    output logic          [LANES-1:0]                     bira_load_o,
    output logic                                          bira_load_verify_o,
    output type_entry_t                                   bira_entry_o,
    output logic          [LANES-1:0][MAX_SPARE_ROWS-1:0] bira_row_good_o,
    output logic          [LANES-1:0][MAX_SPARE_COLS-1:0] bira_col_good_o,
    output repair_state_t [LANES-1:0]                     bira_state_o,
    output logic          [LANES-1:0]                     bira_finish_o,
    input  logic          [LANES-1:0]                     bira_all_failed_i,
    input  logic          [LANES-1:0]                     bira_result_valid_i,
    input  logic          [LANES-1:0]                     bira_repairable_i,
    input  repair_state_t [LANES-1:0]                     bira_repair_i,
    input  logic          [LANES-1:0][MAX_SPARE_ROWS-1:0] bira_suspect_rows_i,
    input  logic          [LANES-1:0][MAX_SPARE_COLS-1:0] bira_suspect_cols_i,
    input  logic          [LANES-1:0]                     bira_uncovered_i
);

  tj_march_if march_ctl ();

  assign op_valid_o = march_ctl.op_valid;
  assign op_write_o = march_ctl.op_write;
  assign op_compare_o = march_ctl.op_compare;
  assign op_addr_o = march_ctl.op_addr;
  assign op_tile_o = march_ctl.op_tile;

  tj_group_seq u_seq (
      .clk                (clk),
      .rst_n              (rst_n),
      .launch_i           (launch_i),
      .launch_lanes_i     (launch_lanes_i),
      .launch_mem_i       (launch_mem_i),
      .launch_entry_i     (launch_entry_i),
      .launch_phases_i    (launch_phases_i),
      .abort_i            (abort_i),
      .hold_i             (hold_i),
      .idle_o             (idle_o),
      .record_o           (record_o),
      .done_o             (done_o),
      .group_lanes_o      (group_lanes_o),
      .result_o           (result_o),
      .lane_valid_o       (lane_valid_o),
      .lane_mem_o         (lane_mem_o),
      .rmode_o            (rmode_o),
      .mg_op_o            (mg_op_o),
      .mg_mem_o           (mg_mem_o),
      .mg_col_o           (mg_col_o),
      .mg_spare_o         (mg_spare_o),
      .mg_en_o            (mg_en_o),
      .mg_addr_o          (mg_addr_o),
      .march              (march_ctl.seq),
      .lane_resp_i        (lane_resp_i),
      .route_lanes_o      (route_lanes_o),
      .route_section_o    (route_section_o),
      .diag_on_o          (diag_on_o),
      .bira_load_o        (bira_load_o),
      .bira_load_verify_o (bira_load_verify_o),
      .bira_entry_o       (bira_entry_o),
      .bira_row_good_o    (bira_row_good_o),
      .bira_col_good_o    (bira_col_good_o),
      .bira_state_o       (bira_state_o),
      .bira_finish_o      (bira_finish_o),
      .bira_all_failed_i  (bira_all_failed_i),
      .bira_result_valid_i(bira_result_valid_i),
      .bira_repairable_i  (bira_repairable_i),
      .bira_repair_i      (bira_repair_i),
      .bira_suspect_rows_i(bira_suspect_rows_i),
      .bira_suspect_cols_i(bira_suspect_cols_i),
      .bira_uncovered_i   (bira_uncovered_i)
  );

  tj_march u_march (
      .clk      (clk),
      .rst_n    (rst_n),
      .elem_i   (elem_i),
      .bg_i     (bg_i),
      .section_i(section_i),
      .ctl      (march_ctl.march)
  );

endmodule
