// Flat-port shell that times tj_sched between registers, as tj_top places it.
module tj_sched_syn
  import tj_pkg::*;
#(
    parameter int N_CLUSTERS = 32,
    parameter int N_MEMS = 32,
    // same map as the default of tj_top
    parameter logic [MAX_CLUSTERS*MAX_MEMS*TYPE_W-1:0] TYPE_MAP = DEFAULT_TYPE_MAP
) (
    input logic clk,
    input logic rst_n,

    // RUN COMMAND
    input logic                                     start,
    input logic                                     abort_cmd,
    input phase_sel_t                               phases,
    input logic        [   POWER_W-1:0]             budget,
    input logic        [APB_DATA_W-1:0]             policy,
    input logic        [N_CLUSTERS-1:0][N_MEMS-1:0] enable,
    input type_entry_t [     TYPES-1:0]             type_table,
    input march_elem_t [  ELEMENTS-1:0]             elem,
    input section_t    [           2:0]             section,
    input logic                                     boot_busy,
    input logic                                     fuse_busy,

    // HUB STATUS
    input  logic                  boot_done,
    input  logic                  release_flag,
    input  logic [N_CLUSTERS-1:0] link_error,
    output logic                  chain_taken,
    output logic                  link_error_any,
    output logic                  repair_done,

    // RUN STATUS
    output logic                  busy,
    output logic                  done,
    output logic                  any_fail,
    output logic [   POWER_W-1:0] power,
    output logic [   POWER_W-1:0] peak,
    output logic [APB_DATA_W-1:0] cycles,

    // RESULT READOUT
    input  logic                        result_req,
    input  logic        [CLUSTER_W-1:0] result_cluster,
    input  logic        [MEM_IDX_W-1:0] result_mem,
    output logic                        result_ack,
    output logic                        result_refused,
    output mem_result_t                 result_data,

    // CLUSTER PORTS
    output logic        [N_CLUSTERS-1:0]                               cl_launch,
    output logic        [N_CLUSTERS-1:0][    LANES-1:0]                cl_lane_valid,
    output logic        [N_CLUSTERS-1:0][    LANES-1:0][MEM_IDX_W-1:0] cl_lane_mem,
    output type_entry_t [N_CLUSTERS-1:0]                               cl_entry,
    output phase_sel_t  [N_CLUSTERS-1:0]                               cl_phases,
    output logic        [N_CLUSTERS-1:0]                               cl_abort,
    output logic        [N_CLUSTERS-1:0]                               cl_clear,
    output logic        [N_CLUSTERS-1:0]                               cl_mark,
    output logic        [N_CLUSTERS-1:0][MEM_IDX_W-1:0]                cl_mark_mem,
    output verdict_e    [N_CLUSTERS-1:0]                               cl_mark_verdict,
    output logic        [N_CLUSTERS-1:0]                               cl_result_req,
    output logic        [N_CLUSTERS-1:0][MEM_IDX_W-1:0]                cl_result_mem,
    input  logic        [N_CLUSTERS-1:0]                               cl_idle,
    input  logic        [N_CLUSTERS-1:0]                               cl_done,
    input  verdict_e    [N_CLUSTERS-1:0][    LANES-1:0]                cl_verdict,
    input  logic        [N_CLUSTERS-1:0]                               cl_result_ack,
    input  logic        [N_CLUSTERS-1:0]                               cl_result_refused,
    input  mem_result_t [N_CLUSTERS-1:0]                               cl_result
);

  tj_sched_if #(
      .N_CLUSTERS(N_CLUSTERS),
      .N_MEMS    (N_MEMS)
  ) ctl ();
  tj_prog_if prog ();
  tj_launch_if launch[N_CLUSTERS] ();

  // INPUT REGISTERS
  logic                                     boot_busy_q;
  logic                                     fuse_busy_q;
  logic                                     boot_done_q;
  logic                                     release_flag_q;
  logic        [N_CLUSTERS-1:0]             link_error_q;
  logic                                     chain_taken_d;
  logic                                     link_error_any_d;
  logic                                     repair_done_d;
  logic                                     start_q;
  logic                                     abort_cmd_q;
  phase_sel_t                               phases_q;
  logic        [   POWER_W-1:0]             budget_q;
  logic        [APB_DATA_W-1:0]             policy_q;
  logic        [N_CLUSTERS-1:0][N_MEMS-1:0] enable_q;
  type_entry_t [     TYPES-1:0]             type_table_q;
  march_elem_t [  ELEMENTS-1:0]             elem_q;
  section_t    [           2:0]             section_q;
  logic                                     result_req_q;
  logic        [ CLUSTER_W-1:0]             result_cluster_q;
  logic        [ MEM_IDX_W-1:0]             result_mem_q;
  logic        [N_CLUSTERS-1:0]             cl_idle_q;
  logic        [N_CLUSTERS-1:0]             cl_done_q;
  verdict_e    [N_CLUSTERS-1:0][ LANES-1:0] cl_verdict_q;
  logic        [N_CLUSTERS-1:0]             cl_result_ack_q;
  logic        [N_CLUSTERS-1:0]             cl_result_refused_q;
  mem_result_t [N_CLUSTERS-1:0]             cl_result_q;

  always_ff @(posedge clk) begin
    boot_busy_q         <= boot_busy;
    fuse_busy_q         <= fuse_busy;
    boot_done_q         <= boot_done;
    release_flag_q      <= release_flag;
    link_error_q        <= link_error;
    start_q             <= start;
    abort_cmd_q         <= abort_cmd;
    phases_q            <= phases;
    budget_q            <= budget;
    policy_q            <= policy;
    enable_q            <= enable;
    type_table_q        <= type_table;
    elem_q              <= elem;
    section_q           <= section;
    result_req_q        <= result_req;
    result_cluster_q    <= result_cluster;
    result_mem_q        <= result_mem;
    cl_idle_q           <= cl_idle;
    cl_done_q           <= cl_done;
    cl_verdict_q        <= cl_verdict;
    cl_result_ack_q     <= cl_result_ack;
    cl_result_refused_q <= cl_result_refused;
    cl_result_q         <= cl_result;
  end

  assign ctl.start = start_q;
  assign ctl.abort_cmd = abort_cmd_q;
  assign ctl.phases = phases_q;
  assign ctl.budget = budget_q;
  assign ctl.policy = policy_q;
  assign ctl.enable = enable_q;
  assign ctl.type_table = type_table_q;
  assign ctl.result_req = result_req_q;
  assign ctl.result_cluster = result_cluster_q;
  assign ctl.result_mem = result_mem_q;

  assign prog.elem = elem_q;
  assign prog.section = section_q;
  assign prog.bg = '0;
  assign prog.wr_elem = 1'b0;
  assign prog.wr_bg = 1'b0;
  assign prog.wr_sections = 1'b0;
  assign prog.wr_index = '0;

  // SCHEDULER
  tj_sched #(
      .N_CLUSTERS(N_CLUSTERS),
      .N_MEMS    (N_MEMS),
      .TYPE_MAP  (TYPE_MAP)
  ) u_sched (
      .clk          (clk),
      .rst_n        (rst_n),
      .boot_busy_i  (boot_busy_q),
      .fuse_busy_i  (fuse_busy_q),
      .boot_done_i  (boot_done_q),
      .release_i    (release_flag_q),
      .link_error_i (link_error_q),
      .chain_taken_o(chain_taken_d),
      .link_error_o (link_error_any_d),
      .repair_done_o(repair_done_d),
      .ctl          (ctl),
      .prog         (prog),
      .launch       (launch)
  );

  // OUTPUT REGISTERS
  always_ff @(posedge clk) begin
    busy           <= ctl.busy;
    done           <= ctl.done;
    any_fail       <= ctl.any_fail;
    power          <= ctl.power;
    peak           <= ctl.peak;
    cycles         <= ctl.cycles;
    result_ack     <= ctl.result_ack;
    result_refused <= ctl.result_refused;
    result_data    <= ctl.result_data;
    chain_taken    <= chain_taken_d;
    link_error_any <= link_error_any_d;
    repair_done    <= repair_done_d;
  end

  for (genvar c = 0; c < N_CLUSTERS; c++) begin : g_port
    assign launch[c].idle = cl_idle_q[c];
    assign launch[c].done = cl_done_q[c];
    assign launch[c].verdict = cl_verdict_q[c];
    assign launch[c].result_ack = cl_result_ack_q[c];
    assign launch[c].result_refused = cl_result_refused_q[c];
    assign launch[c].result = cl_result_q[c];

    always_ff @(posedge clk) begin
      cl_launch[c]       <= launch[c].launch;
      cl_lane_valid[c]   <= launch[c].lane_valid;
      cl_lane_mem[c]     <= launch[c].lane_mem;
      cl_entry[c]        <= launch[c].entry;
      cl_phases[c]       <= launch[c].phases;
      cl_abort[c]        <= launch[c].abort;
      cl_clear[c]        <= launch[c].clear;
      cl_mark[c]         <= launch[c].mark;
      cl_mark_mem[c]     <= launch[c].mark_mem;
      cl_mark_verdict[c] <= launch[c].mark_verdict;
      cl_result_req[c]   <= launch[c].result_req;
      cl_result_mem[c]   <= launch[c].result_mem;
    end
  end

endmodule
