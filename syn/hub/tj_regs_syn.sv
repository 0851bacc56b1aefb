// Flat-port shell that lays out the register file with its program store.
module tj_regs_syn
  import tj_pkg::*;
#(
    parameter int N_CLUSTERS = 2,
    parameter int N_MEMS = 4,
    parameter logic [MAX_CLUSTERS*MAX_MEMS*TYPE_W-1:0] TYPE_MAP = DEFAULT_TYPE_MAP,
    parameter type_entry_t [TYPES-1:0] TYPE_RESET = DEFAULT_TYPE_RESET,
    parameter int ERR_SOURCES = 3
) (
    input logic clk,
    input logic rst_n,

    // APB4
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic [APB_DATA_W-1:0] pwdata,
    input  logic [           3:0] pstrb,
    input  logic [           2:0] pprot,
    output logic [APB_DATA_W-1:0] prdata,
    output logic                  pready,
    output logic                  pslverr,

    // TAP REQUESTER
    input  logic                  tap_req_i,
    input  logic                  tap_write_i,
    input  logic [APB_ADDR_W-1:0] tap_addr_i,
    input  logic [APB_DATA_W-1:0] tap_wdata_i,
    output logic                  tap_ack_o,
    output logic [APB_DATA_W-1:0] tap_rdata_o,
    output logic                  tap_error_o,

    // SEGMENT NETWORK
    output logic [N_CLUSTERS-1:0][NET_STATUS_W-1:0] net_status_o,
    output logic [N_CLUSTERS-1:0][    MAX_MEMS-1:0] net_enable_o,
    input  logic                                    net_wr_req_i,
    input  logic [ CLUSTER_W-1:0]                   net_wr_cluster_i,
    input  logic [  MAX_MEMS-1:0]                   net_wr_mask_i,
    output logic                                    net_wr_ack_o,
    output logic                                    net_wr_error_o,

    // FUSE AND DIAGNOSIS REGISTERS
    output logic                  fuse_req_o,
    output logic                  fuse_write_o,
    output logic [APB_ADDR_W-1:0] fuse_addr_o,
    output logic [APB_DATA_W-1:0] fuse_wdata_o,
    input  logic                  fuse_ack_i,
    input  logic [APB_DATA_W-1:0] fuse_rdata_i,
    input  logic                  fuse_error_i,
    output logic                  diag_req_o,
    output logic                  diag_write_o,
    output logic [APB_ADDR_W-1:0] diag_addr_o,
    output logic [APB_DATA_W-1:0] diag_wdata_o,
    input  logic                  diag_ack_i,
    input  logic [APB_DATA_W-1:0] diag_rdata_i,
    input  logic                  diag_error_i,

    // SCHEDULER
    output logic                                     sched_start_o,
    output logic                                     sched_abort_cmd_o,
    output phase_sel_t                               sched_phases_o,
    output logic        [   POWER_W-1:0]             sched_budget_o,
    output logic        [APB_DATA_W-1:0]             sched_policy_o,
    output logic        [N_CLUSTERS-1:0][N_MEMS-1:0] sched_enable_o,
    output type_entry_t [     TYPES-1:0]             sched_type_table_o,
    input  logic                                     sched_busy_i,
    input  logic                                     sched_done_i,
    input  logic                                     sched_any_fail_i,
    input  logic        [   POWER_W-1:0]             sched_power_i,
    input  logic        [   POWER_W-1:0]             sched_peak_i,
    input  logic        [APB_DATA_W-1:0]             sched_cycles_i,
    input  logic                                     sched_boot_busy_i,
    input  logic                                     sched_fuse_busy_i,
    output logic                                     sched_result_req_o,
    output logic        [ CLUSTER_W-1:0]             sched_result_cluster_o,
    output logic        [ MEM_IDX_W-1:0]             sched_result_mem_o,
    input  logic                                     sched_result_ack_i,
    input  logic                                     sched_result_refused_i,
    input  mem_result_t                              sched_result_data_i,

    // MARCH PROGRAM
    output march_elem_t [   ELEMENTS-1:0] prog_elem_o,
    output background_t [BACKGROUNDS-1:0] prog_bg_o,
    output section_t    [            2:0] prog_section_o,
    output logic                          prog_wr_elem_o,
    output logic                          prog_wr_bg_o,
    output logic                          prog_wr_sections_o,
    output logic        [     ELEM_W-1:0] prog_wr_index_o,

    // CHAIN ACCESS
    output logic       [N_CLUSTERS-1:0]                  chain_req_o,
    output chain_cmd_e [N_CLUSTERS-1:0]                  chain_cmd_o,
    output logic       [N_CLUSTERS-1:0][ APB_DATA_W-1:0] chain_wdata_o,
    input  logic       [N_CLUSTERS-1:0]                  chain_busy_i,
    input  logic       [N_CLUSTERS-1:0]                  chain_ack_i,
    input  logic       [N_CLUSTERS-1:0]                  chain_link_error_i,
    input  logic       [N_CLUSTERS-1:0][ APB_DATA_W-1:0] chain_rdata_i,
    input  logic       [N_CLUSTERS-1:0]                  chain_open_i,
    input  logic       [N_CLUSTERS-1:0]                  chain_error_i,
    input  logic       [N_CLUSTERS-1:0][CHAIN_LEN_W-1:0] chain_length_i,

    // STATUS
    output type_entry_t [      TYPES-1:0] type_table_o,
    input  net_status_t [ N_CLUSTERS-1:0] link_status_i,
    input  logic        [ERR_SOURCES-1:0] err_valid_i,
    input  error_e      [ERR_SOURCES-1:0] err_code_i,
    input  logic                          repair_done_i,
    output logic                          release_o,
    output logic                          release_send_o,
    output logic                          irq_o
);

  tj_regacc_if regacc ();
  tj_net_if #(.N_CLUSTERS(N_CLUSTERS)) net ();
  tj_regacc_if fuse_regs ();
  tj_regacc_if diag_regs ();
  tj_sched_if #(
      .N_CLUSTERS(N_CLUSTERS),
      .N_MEMS    (N_MEMS)
  ) sched ();
  tj_prog_if prog ();
  tj_chain_if chain[N_CLUSTERS] ();

  // TAP REQUESTER
  assign regacc.req = tap_req_i;
  assign regacc.write = tap_write_i;
  assign regacc.addr = tap_addr_i;
  assign regacc.wdata = tap_wdata_i;
  assign tap_ack_o = regacc.ack;
  assign tap_rdata_o = regacc.rdata;
  assign tap_error_o = regacc.error;

  // SEGMENT NETWORK
  assign net_status_o = net.status;
  assign net_enable_o = net.enable;
  assign net.wr_req = net_wr_req_i;
  assign net.wr_cluster = net_wr_cluster_i;
  assign net.wr_mask = net_wr_mask_i;
  assign net_wr_ack_o = net.wr_ack;
  assign net_wr_error_o = net.wr_error;

  // FUSE AND DIAGNOSIS REGISTERS
  assign fuse_req_o = fuse_regs.req;
  assign fuse_write_o = fuse_regs.write;
  assign fuse_addr_o = fuse_regs.addr;
  assign fuse_wdata_o = fuse_regs.wdata;
  assign fuse_regs.ack = fuse_ack_i;
  assign fuse_regs.rdata = fuse_rdata_i;
  assign fuse_regs.error = fuse_error_i;

  assign diag_req_o = diag_regs.req;
  assign diag_write_o = diag_regs.write;
  assign diag_addr_o = diag_regs.addr;
  assign diag_wdata_o = diag_regs.wdata;
  assign diag_regs.ack = diag_ack_i;
  assign diag_regs.rdata = diag_rdata_i;
  assign diag_regs.error = diag_error_i;

  // SCHEDULER
  assign sched_start_o = sched.start;
  assign sched_abort_cmd_o = sched.abort_cmd;
  assign sched_phases_o = sched.phases;
  assign sched_budget_o = sched.budget;
  assign sched_policy_o = sched.policy;
  assign sched_enable_o = sched.enable;
  assign sched_type_table_o = sched.type_table;
  assign sched.busy = sched_busy_i;
  assign sched.done = sched_done_i;
  assign sched.any_fail = sched_any_fail_i;
  assign sched.power = sched_power_i;
  assign sched.peak = sched_peak_i;
  assign sched.cycles = sched_cycles_i;
  assign sched.boot_busy = sched_boot_busy_i;
  assign sched.fuse_busy = sched_fuse_busy_i;
  assign sched_result_req_o = sched.result_req;
  assign sched_result_cluster_o = sched.result_cluster;
  assign sched_result_mem_o = sched.result_mem;
  assign sched.result_ack = sched_result_ack_i;
  assign sched.result_refused = sched_result_refused_i;
  assign sched.result_data = sched_result_data_i;

  // MARCH PROGRAM
  assign prog_elem_o = prog.elem;
  assign prog_bg_o = prog.bg;
  assign prog_section_o = prog.section;
  assign prog_wr_elem_o = prog.wr_elem;
  assign prog_wr_bg_o = prog.wr_bg;
  assign prog_wr_sections_o = prog.wr_sections;
  assign prog_wr_index_o = prog.wr_index;

  // CHAIN ACCESS
  for (genvar c = 0; c < N_CLUSTERS; c++) begin : g_chain
    assign chain_req_o[c] = chain[c].req;
    assign chain_cmd_o[c] = chain[c].cmd;
    assign chain_wdata_o[c] = chain[c].wdata;
    assign chain[c].busy = chain_busy_i[c];
    assign chain[c].ack = chain_ack_i[c];
    assign chain[c].link_error = chain_link_error_i[c];
    assign chain[c].rdata = chain_rdata_i[c];
    assign chain[c].open = chain_open_i[c];
    assign chain[c].error = chain_error_i[c];
    assign chain[c].length = chain_length_i[c];
  end

  tj_regs #(
      .N_CLUSTERS (N_CLUSTERS),
      .N_MEMS     (N_MEMS),
      .TYPE_MAP   (TYPE_MAP),
      .TYPE_RESET (TYPE_RESET),
      .HAS_TAP    (1'b1),
      .HAS_FUSE   (1'b1),
      .HAS_DIAG   (1'b1),
      .ERR_SOURCES(ERR_SOURCES)
  ) u_regs (
      .clk           (clk),
      .rst_n         (rst_n),
      .psel          (psel),
      .penable       (penable),
      .pwrite        (pwrite),
      .paddr         (paddr),
      .pwdata        (pwdata),
      .pstrb         (pstrb),
      .pprot         (pprot),
      .prdata        (prdata),
      .pready        (pready),
      .pslverr       (pslverr),
      .regacc        (regacc),
      .net           (net),
      .fuse_regs     (fuse_regs),
      .diag_regs     (diag_regs),
      .sched         (sched),
      .prog          (prog),
      .chain         (chain),
      .type_table_o  (type_table_o),
      .link_status_i (link_status_i),
      .err_valid_i   (err_valid_i),
      .err_code_i    (err_code_i),
      .repair_done_i (repair_done_i),
      .release_o     (release_o),
      .release_send_o(release_send_o),
      .irq_o         (irq_o)
  );

endmodule
