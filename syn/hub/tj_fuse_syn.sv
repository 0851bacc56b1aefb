// Flat-port shell that lays out the fuse controller with its record writer and program sequencer.
module tj_fuse_syn
  import tj_pkg::*;
#(
    parameter int N_CLUSTERS = 2,
    parameter int N_MEMS = 4,
    // tj_top's own default
    parameter logic [MAX_CLUSTERS*MAX_MEMS*TYPE_W-1:0] TYPE_MAP = DEFAULT_TYPE_MAP
) (
    input logic clk,
    input logic rst_n,

    // EFUSE
    output logic        fuse_rd_o,
    output logic [ 6:0] fuse_raddr_o,
    input  logic [31:0] fuse_rdata_i,
    output logic        fuse_pgm_o,
    output logic [11:0] fuse_paddr_o,

    // REGISTER ACCESS
    input  logic                  reg_req_i,
    input  logic                  reg_write_i,
    input  logic [APB_ADDR_W-1:0] reg_addr_i,
    input  logic [APB_DATA_W-1:0] reg_wdata_i,
    output logic                  reg_ack_o,
    output logic [APB_DATA_W-1:0] reg_rdata_o,
    output logic                  reg_error_o,

    // LOADER READS
    input  logic        boot_rd_req_i,
    input  logic [ 6:0] boot_rd_addr_i,
    output logic        boot_rd_busy_o,
    output logic        boot_rd_ack_o,
    output logic [31:0] boot_rd_data_o,

    // CHAIN PORTS
    output logic        [N_CLUSTERS-1:0]                  chain_cmd_req_o,
    output link_chain_e [N_CLUSTERS-1:0]                  chain_cmd_o,
    output logic        [N_CLUSTERS-1:0][CHAIN_LEN_W-1:0] chain_cmd_length_o,
    input  logic        [N_CLUSTERS-1:0]                  chain_cmd_busy_i,
    input  logic        [N_CLUSTERS-1:0]                  chain_cmd_ack_i,
    input  logic        [N_CLUSTERS-1:0]                  chain_cmd_refused_i,
    input  logic        [N_CLUSTERS-1:0]                  chain_cmd_marker_ok_i,
    output logic        [N_CLUSTERS-1:0]                  chain_release_req_o,
    output logic        [N_CLUSTERS-1:0]                  chain_shift_o,
    output logic        [N_CLUSTERS-1:0]                  chain_shift_data_o,
    input  logic        [N_CLUSTERS-1:0]                  chain_out_valid_i,
    input  logic        [N_CLUSTERS-1:0]                  chain_out_data_i,
    input  logic        [N_CLUSTERS-1:0]                  chain_ready_i,

    // STATUS
    input  type_entry_t [TYPES-1:0] type_table_i,
    input  logic                    run_busy_i,
    input  logic                    boot_busy_i,
    input  logic        [N_CLUSTERS-1:0] chain_open_i,
    input  logic        [     63:0] boot_status_i,
    output logic                    busy_o,
    output logic                    err_valid_o,
    output error_e                  err_code_o
);

  tj_regacc_if regs ();
  tj_fuse_rd_if boot_rd ();
  tj_chain_port_if chain[N_CLUSTERS] ();

  // REGISTER ACCESS
  assign regs.req = reg_req_i;
  assign regs.write = reg_write_i;
  assign regs.addr = reg_addr_i;
  assign regs.wdata = reg_wdata_i;
  assign reg_ack_o = regs.ack;
  assign reg_rdata_o = regs.rdata;
  assign reg_error_o = regs.error;

  // LOADER READS
  assign boot_rd.req = boot_rd_req_i;
  assign boot_rd.addr = boot_rd_addr_i;
  assign boot_rd_busy_o = boot_rd.busy;
  assign boot_rd_ack_o = boot_rd.ack;
  assign boot_rd_data_o = boot_rd.data;

  // CHAIN PORTS
  for (genvar c = 0; c < N_CLUSTERS; c++) begin : g_chain
    assign chain_cmd_req_o[c] = chain[c].cmd_req;
    assign chain_cmd_o[c] = chain[c].cmd;
    assign chain_cmd_length_o[c] = chain[c].cmd_length;
    assign chain[c].cmd_busy = chain_cmd_busy_i[c];
    assign chain[c].cmd_ack = chain_cmd_ack_i[c];
    assign chain[c].cmd_refused = chain_cmd_refused_i[c];
    assign chain[c].cmd_marker_ok = chain_cmd_marker_ok_i[c];
    assign chain_release_req_o[c] = chain[c].release_req;
    assign chain[c].release_sent = 1'b0;  // the fuse controller never requests a release
    assign chain_shift_o[c] = chain[c].shift;
    assign chain_shift_data_o[c] = chain[c].shift_data;
    assign chain[c].out_valid = chain_out_valid_i[c];
    assign chain[c].out_data = chain_out_data_i[c];
    assign chain[c].ready = chain_ready_i[c];
  end

  tj_fuse #(
      .N_CLUSTERS(N_CLUSTERS),
      .N_MEMS    (N_MEMS),
      .TYPE_MAP  (TYPE_MAP)
  ) u_fuse (
      .clk          (clk),
      .rst_n        (rst_n),
      .fuse_rd_o    (fuse_rd_o),
      .fuse_raddr_o (fuse_raddr_o),
      .fuse_rdata_i (fuse_rdata_i),
      .fuse_pgm_o   (fuse_pgm_o),
      .fuse_paddr_o (fuse_paddr_o),
      .regs         (regs),
      .boot_rd      (boot_rd),
      .chain        (chain),
      .type_table_i (type_table_i),
      .run_busy_i   (run_busy_i),
      .boot_busy_i  (boot_busy_i),
      .chain_open_i (chain_open_i),
      .boot_status_i(boot_status_i),
      .busy_o       (busy_o),
      .err_valid_o  (err_valid_o),
      .err_code_o   (err_code_o)
  );

endmodule
