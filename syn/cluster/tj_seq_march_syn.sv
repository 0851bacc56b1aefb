// Layout shell that places a cluster's group sequencer and march engine together, as tj_cluster joins them.
module tj_seq_march_syn
  import tj_pkg::*;
#(
    parameter int SHIFT_LANES = 8
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic [SHIFT_LANES-1:0] shift_in_i,
    output logic [SHIFT_LANES-1:0] shift_out_o
);

  // The units have 2,913 port bits, which do not fit around a die of their
  // size. Every input is loaded from a shift register and every output is
  // folded into a registered XOR shift register, so synthesis keeps all of
  // both units and their paths are timed register to register.

  // UNIT INPUTS
  typedef struct packed {
    logic                                          launch;
    logic [LANES-1:0]                              launch_lanes;
    logic [LANES-1:0][MEM_IDX_W-1:0]               launch_mem;
    type_entry_t                                   launch_entry;
    phase_sel_t                                    launch_phases;
    logic                                          abort;
    logic                                          hold;
    march_elem_t [ELEMENTS-1:0]                    elem;
    background_t [BACKGROUNDS-1:0]                 bg;
    section_t [2:0]                                section;
    resp_t [LANES-1:0]                             lane_resp;
    logic [LANES-1:0]                              bira_all_failed;
    logic [LANES-1:0]                              bira_result_valid;
    logic [LANES-1:0]                              bira_repairable;
    repair_state_t [LANES-1:0]                     bira_repair;
    logic [LANES-1:0][MAX_SPARE_ROWS-1:0]          bira_suspect_rows;
    logic [LANES-1:0][MAX_SPARE_COLS-1:0]          bira_suspect_cols;
    logic [LANES-1:0]                              bira_uncovered;
  } unit_in_t;

  // UNIT OUTPUTS
  typedef struct packed {
    logic                                          idle;
    logic                                          record;
    logic                                          done;
    logic [LANES-1:0]                              group_lanes;
    mem_result_t [LANES-1:0]                       result;
    logic                                          op_valid;
    logic                                          op_write;
    logic                                          op_compare;
    logic [ADDR_W-1:0]                             op_addr;
    logic [TILE_W-1:0]                             op_tile;
    logic [LANES-1:0]                              lane_valid;
    logic [LANES-1:0][MEM_IDX_W-1:0]               lane_mem;
    rmode_e                                        rmode;
    mg_op_e                                        mg_op;
    logic [MEM_IDX_W-1:0]                          mg_mem;
    logic                                          mg_col;
    logic [1:0]                                    mg_spare;
    logic                                          mg_en;
    logic [ROW_W-1:0]                              mg_addr;
    logic [LANES-1:0]                              route_lanes;
    section_e                                      route_section;
    logic                                          diag_on;
    logic [LANES-1:0]                              bira_load;
    logic                                          bira_load_verify;
    type_entry_t                                   bira_entry;
    logic [LANES-1:0][MAX_SPARE_ROWS-1:0]          bira_row_good;
    logic [LANES-1:0][MAX_SPARE_COLS-1:0]          bira_col_good;
    repair_state_t [LANES-1:0]                     bira_state;
    logic [LANES-1:0]                              bira_finish;
  } unit_out_t;

  localparam int IN_BITS = $bits(unit_in_t);
  localparam int IN_DEPTH = (IN_BITS + SHIFT_LANES - 1) / SHIFT_LANES;
  localparam int OUT_BITS = $bits(unit_out_t);
  localparam int OUT_DEPTH = (OUT_BITS + SHIFT_LANES - 1) / SHIFT_LANES;

  unit_in_t                                  unit_in;
  unit_out_t                                 unit_out;
  logic      [ IN_DEPTH-1:0][SHIFT_LANES-1:0] in_q;
  logic      [ IN_DEPTH*SHIFT_LANES-1:0]      in_flat;
  logic      [OUT_DEPTH-1:0][SHIFT_LANES-1:0] out_q;
  logic      [OUT_DEPTH*SHIFT_LANES-1:0]      out_flat;

  // INPUT SHIFT REGISTER
  always_ff @(posedge clk) begin
    in_q <= {in_q[IN_DEPTH-2:0], shift_in_i};
  end

  assign in_flat = in_q;
  assign unit_in = in_flat[IN_BITS-1:0];

  // OUTPUT XOR SHIFT REGISTER
  assign out_flat = (OUT_DEPTH * SHIFT_LANES)'(unit_out);

  always_ff @(posedge clk) begin
    out_q <= {out_q[OUT_DEPTH-2:0], SHIFT_LANES'(0)} ^ out_flat;
  end

  assign shift_out_o = out_q[OUT_DEPTH-1];

  // UNITS
  tj_march_if march_ctl ();

  assign unit_out.op_valid = march_ctl.op_valid;
  assign unit_out.op_write = march_ctl.op_write;
  assign unit_out.op_compare = march_ctl.op_compare;
  assign unit_out.op_addr = march_ctl.op_addr;
  assign unit_out.op_tile = march_ctl.op_tile;

  tj_group_seq u_seq (
      .clk                (clk),
      .rst_n              (rst_n),
      .launch_i           (unit_in.launch),
      .launch_lanes_i     (unit_in.launch_lanes),
      .launch_mem_i       (unit_in.launch_mem),
      .launch_entry_i     (unit_in.launch_entry),
      .launch_phases_i    (unit_in.launch_phases),
      .abort_i            (unit_in.abort),
      .hold_i             (unit_in.hold),
      .idle_o             (unit_out.idle),
      .record_o           (unit_out.record),
      .done_o             (unit_out.done),
      .group_lanes_o      (unit_out.group_lanes),
      .result_o           (unit_out.result),
      .lane_valid_o       (unit_out.lane_valid),
      .lane_mem_o         (unit_out.lane_mem),
      .rmode_o            (unit_out.rmode),
      .mg_op_o            (unit_out.mg_op),
      .mg_mem_o           (unit_out.mg_mem),
      .mg_col_o           (unit_out.mg_col),
      .mg_spare_o         (unit_out.mg_spare),
      .mg_en_o            (unit_out.mg_en),
      .mg_addr_o          (unit_out.mg_addr),
      .march              (march_ctl.seq),
      .lane_resp_i        (unit_in.lane_resp),
      .route_lanes_o      (unit_out.route_lanes),
      .route_section_o    (unit_out.route_section),
      .diag_on_o          (unit_out.diag_on),
      .bira_load_o        (unit_out.bira_load),
      .bira_load_verify_o (unit_out.bira_load_verify),
      .bira_entry_o       (unit_out.bira_entry),
      .bira_row_good_o    (unit_out.bira_row_good),
      .bira_col_good_o    (unit_out.bira_col_good),
      .bira_state_o       (unit_out.bira_state),
      .bira_finish_o      (unit_out.bira_finish),
      .bira_all_failed_i  (unit_in.bira_all_failed),
      .bira_result_valid_i(unit_in.bira_result_valid),
      .bira_repairable_i  (unit_in.bira_repairable),
      .bira_repair_i      (unit_in.bira_repair),
      .bira_suspect_rows_i(unit_in.bira_suspect_rows),
      .bira_suspect_cols_i(unit_in.bira_suspect_cols),
      .bira_uncovered_i   (unit_in.bira_uncovered)
  );

  tj_march u_march (
      .clk      (clk),
      .rst_n    (rst_n),
      .elem_i   (unit_in.elem),
      .bg_i     (unit_in.bg),
      .section_i(unit_in.section),
      .ctl      (march_ctl.march)
  );

endmodule
