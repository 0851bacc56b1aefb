// Flat-port shell that lays out the scheduler as tj_top places it, with no registers of its own.
module tj_sched_hub_syn
  import tj_pkg::*;
#(
    parameter int N_CLUSTERS = 2,
    parameter int N_MEMS = 4,
    // tj_top's own default
    parameter logic [MAX_CLUSTERS*MAX_MEMS*TYPE_W-1:0] TYPE_MAP = DEFAULT_TYPE_MAP
) (
    input logic clk,
    input logic rst_n,
    input logic boot_busy_i,
    input logic fuse_busy_i,

    // HUB STATUS
    input  logic                  boot_done_i,
    input  logic                  release_i,
    input  logic [N_CLUSTERS-1:0] link_error_i,
    output logic                  chain_taken_o,
    output logic                  link_error_o,
    output logic                  repair_done_o,

    // RUN COMMAND
    input logic                                     start_i,
    input logic                                     abort_cmd_i,
    input phase_sel_t                               phases_i,
    input logic        [   POWER_W-1:0]             budget_i,
    input logic        [APB_DATA_W-1:0]             policy_i,
    input logic        [N_CLUSTERS-1:0][N_MEMS-1:0] enable_i,
    input type_entry_t [     TYPES-1:0]             type_table_i,

    // RUN STATUS
    output logic                  busy_o,
    output logic                  done_o,
    output logic                  any_fail_o,
    output logic [   POWER_W-1:0] power_o,
    output logic [   POWER_W-1:0] peak_o,
    output logic [APB_DATA_W-1:0] cycles_o,
    output logic                  boot_busy_o,
    output logic                  fuse_busy_o,

    // RESULT READOUT
    input  logic                        result_req_i,
    input  logic        [CLUSTER_W-1:0] result_cluster_i,
    input  logic        [MEM_IDX_W-1:0] result_mem_i,
    output logic                        result_ack_o,
    output logic                        result_refused_o,
    output mem_result_t                 result_data_o,

    // MARCH PROGRAM
    input march_elem_t [   ELEMENTS-1:0] prog_elem_i,
    input background_t [BACKGROUNDS-1:0] prog_bg_i,
    input section_t    [            2:0] prog_section_i,
    input logic                          prog_wr_elem_i,
    input logic                          prog_wr_bg_i,
    input logic                          prog_wr_sections_i,
    input logic        [     ELEM_W-1:0] prog_wr_index_i,

    // CLUSTER PORTS
    output logic        [N_CLUSTERS-1:0]                               cl_launch_o,
    output logic        [N_CLUSTERS-1:0][    LANES-1:0]                cl_lane_valid_o,
    output logic        [N_CLUSTERS-1:0][    LANES-1:0][MEM_IDX_W-1:0] cl_lane_mem_o,
    output type_entry_t [N_CLUSTERS-1:0]                               cl_entry_o,
    output phase_sel_t  [N_CLUSTERS-1:0]                               cl_phases_o,
    output logic        [N_CLUSTERS-1:0]                               cl_abort_o,
    output logic        [N_CLUSTERS-1:0]                               cl_clear_o,
    output logic        [N_CLUSTERS-1:0]                               cl_mark_o,
    output logic        [N_CLUSTERS-1:0][MEM_IDX_W-1:0]                cl_mark_mem_o,
    output verdict_e    [N_CLUSTERS-1:0]                               cl_mark_verdict_o,
    output logic        [N_CLUSTERS-1:0]                               cl_result_req_o,
    output logic        [N_CLUSTERS-1:0][MEM_IDX_W-1:0]                cl_result_mem_o,
    input  logic        [N_CLUSTERS-1:0]                               cl_idle_i,
    input  logic        [N_CLUSTERS-1:0]                               cl_done_i,
    input  verdict_e    [N_CLUSTERS-1:0][    LANES-1:0]                cl_verdict_i,
    input  logic        [N_CLUSTERS-1:0]                               cl_result_ack_i,
    input  logic        [N_CLUSTERS-1:0]                               cl_result_refused_i,
    input  mem_result_t [N_CLUSTERS-1:0]                               cl_result_i
);

  tj_sched_if #(
      .N_CLUSTERS(N_CLUSTERS),
      .N_MEMS    (N_MEMS)
  ) ctl ();
  tj_prog_if prog ();
  tj_launch_if launch[N_CLUSTERS] ();

  // RUN COMMAND AND STATUS
  assign ctl.start = start_i;
  assign ctl.abort_cmd = abort_cmd_i;
  assign ctl.phases = phases_i;
  assign ctl.budget = budget_i;
  assign ctl.policy = policy_i;
  assign ctl.enable = enable_i;
  assign ctl.type_table = type_table_i;
  assign busy_o = ctl.busy;
  assign done_o = ctl.done;
  assign any_fail_o = ctl.any_fail;
  assign power_o = ctl.power;
  assign peak_o = ctl.peak;
  assign cycles_o = ctl.cycles;
  assign boot_busy_o = ctl.boot_busy;
  assign fuse_busy_o = ctl.fuse_busy;

  // RESULT READOUT
  assign ctl.result_req = result_req_i;
  assign ctl.result_cluster = result_cluster_i;
  assign ctl.result_mem = result_mem_i;
  assign result_ack_o = ctl.result_ack;
  assign result_refused_o = ctl.result_refused;
  assign result_data_o = ctl.result_data;

  // MARCH PROGRAM
  assign prog.elem = prog_elem_i;
  assign prog.bg = prog_bg_i;
  assign prog.section = prog_section_i;
  assign prog.wr_elem = prog_wr_elem_i;
  assign prog.wr_bg = prog_wr_bg_i;
  assign prog.wr_sections = prog_wr_sections_i;
  assign prog.wr_index = prog_wr_index_i;

  // CLUSTER PORTS
  for (genvar c = 0; c < N_CLUSTERS; c++) begin : g_port
    assign cl_launch_o[c] = launch[c].launch;
    assign cl_lane_valid_o[c] = launch[c].lane_valid;
    assign cl_lane_mem_o[c] = launch[c].lane_mem;
    assign cl_entry_o[c] = launch[c].entry;
    assign cl_phases_o[c] = launch[c].phases;
    assign cl_abort_o[c] = launch[c].abort;
    assign cl_clear_o[c] = launch[c].clear;
    assign cl_mark_o[c] = launch[c].mark;
    assign cl_mark_mem_o[c] = launch[c].mark_mem;
    assign cl_mark_verdict_o[c] = launch[c].mark_verdict;
    assign cl_result_req_o[c] = launch[c].result_req;
    assign cl_result_mem_o[c] = launch[c].result_mem;
    assign launch[c].idle = cl_idle_i[c];
    assign launch[c].done = cl_done_i[c];
    assign launch[c].verdict = cl_verdict_i[c];
    assign launch[c].result_ack = cl_result_ack_i[c];
    assign launch[c].result_refused = cl_result_refused_i[c];
    assign launch[c].result = cl_result_i[c];
  end

  tj_sched #(
      .N_CLUSTERS(N_CLUSTERS),
      .N_MEMS    (N_MEMS),
      .TYPE_MAP  (TYPE_MAP)
  ) u_sched (
      .clk          (clk),
      .rst_n        (rst_n),
      .boot_busy_i  (boot_busy_i),
      .fuse_busy_i  (fuse_busy_i),
      .boot_done_i  (boot_done_i),
      .release_i    (release_i),
      .link_error_i (link_error_i),
      .chain_taken_o(chain_taken_o),
      .link_error_o (link_error_o),
      .repair_done_o(repair_done_o),
      .ctl          (ctl),
      .prog         (prog),
      .launch       (launch)
  );

endmodule
