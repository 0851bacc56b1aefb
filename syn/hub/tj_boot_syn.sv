// Flat-port shell that lays out the boot loader with its streams, store and field registers.
module tj_boot_syn
  import tj_pkg::*;
#(
    parameter int N_CLUSTERS = 2,
    parameter int N_MEMS = 4,
    // tj_top's own default
    parameter logic [MAX_CLUSTERS*MAX_MEMS*TYPE_W-1:0] TYPE_MAP = DEFAULT_TYPE_MAP
) (
    input logic clk,
    input logic rst_n,

    // FUSE READS
    output logic        fuse_rd_req_o,
    output logic [ 6:0] fuse_rd_addr_o,
    input  logic        fuse_rd_busy_i,
    input  logic        fuse_rd_ack_i,
    input  logic [31:0] fuse_rd_data_i,

    // CHAIN PORTS
    output logic        [N_CLUSTERS-1:0]                  chain_cmd_req_o,
    output link_chain_e [N_CLUSTERS-1:0]                  chain_cmd_o,
    output logic        [N_CLUSTERS-1:0][CHAIN_LEN_W-1:0] chain_cmd_length_o,
    input  logic        [N_CLUSTERS-1:0]                  chain_cmd_busy_i,
    input  logic        [N_CLUSTERS-1:0]                  chain_cmd_ack_i,
    input  logic        [N_CLUSTERS-1:0]                  chain_cmd_refused_i,
    input  logic        [N_CLUSTERS-1:0]                  chain_cmd_marker_ok_i,
    output logic        [N_CLUSTERS-1:0]                  chain_release_req_o,
    input  logic        [N_CLUSTERS-1:0]                  chain_release_sent_i,
    output logic        [N_CLUSTERS-1:0]                  chain_shift_o,
    output logic        [N_CLUSTERS-1:0]                  chain_shift_data_o,
    input  logic        [N_CLUSTERS-1:0]                  chain_out_valid_i,
    input  logic        [N_CLUSTERS-1:0]                  chain_out_data_i,
    input  logic        [N_CLUSTERS-1:0]                  chain_ready_i,

    // STATUS
    input  type_entry_t [TYPES-1:0] type_table_i,
    output logic                    busy_o,
    output logic                    done_o,
    output logic        [     63:0] status_o,
    output logic                    err_valid_o,
    output error_e                  err_code_o
);

  tj_fuse_rd_if fuse_rd ();
  tj_chain_port_if chain[N_CLUSTERS] ();

  // FUSE READS
  assign fuse_rd_req_o = fuse_rd.req;
  assign fuse_rd_addr_o = fuse_rd.addr;
  assign fuse_rd.busy = fuse_rd_busy_i;
  assign fuse_rd.ack = fuse_rd_ack_i;
  assign fuse_rd.data = fuse_rd_data_i;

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
    assign chain[c].release_sent = chain_release_sent_i[c];
    assign chain_shift_o[c] = chain[c].shift;
    assign chain_shift_data_o[c] = chain[c].shift_data;
    assign chain[c].out_valid = chain_out_valid_i[c];
    assign chain[c].out_data = chain_out_data_i[c];
    assign chain[c].ready = chain_ready_i[c];
  end

  tj_boot #(
      .N_CLUSTERS(N_CLUSTERS),
      .N_MEMS    (N_MEMS),
      .TYPE_MAP  (TYPE_MAP)
  ) u_boot (
      .clk         (clk),
      .rst_n       (rst_n),
      .fuse_rd     (fuse_rd),
      .chain       (chain),
      .type_table_i(type_table_i),
      .busy_o      (busy_o),
      .done_o      (done_o),
      .status_o    (status_o),
      .err_valid_o (err_valid_o),
      .err_code_o  (err_code_o)
  );

endmodule
