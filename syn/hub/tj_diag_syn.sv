// Flat-port shell that lays out the diagnosis log with its RAM macros.
module tj_diag_syn
  import tj_pkg::*;
#(
    parameter int N_CLUSTERS = 2
) (
    input logic clk,
    input logic rst_n,

    // FAILING WORDS
    input logic     [N_CLUSTERS-1:0]                valid_i,
    input logic     [N_CLUSTERS-1:0][MEM_IDX_W-1:0] mem_i,
    input section_e [N_CLUSTERS-1:0]                phase_i,
    input logic     [N_CLUSTERS-1:0][   ADDR_W-1:0] addr_i,
    input logic     [N_CLUSTERS-1:0][   DATA_W-1:0] vec_i,

    // REGISTER ACCESS
    input  logic                  reg_req_i,
    input  logic                  reg_write_i,
    input  logic [APB_ADDR_W-1:0] reg_addr_i,
    input  logic [APB_DATA_W-1:0] reg_wdata_i,
    output logic                  reg_ack_o,
    output logic [APB_DATA_W-1:0] reg_rdata_o,
    output logic                  reg_error_o
);

  tj_regacc_if regs ();

  assign regs.req = reg_req_i;
  assign regs.write = reg_write_i;
  assign regs.addr = reg_addr_i;
  assign regs.wdata = reg_wdata_i;
  assign reg_ack_o = regs.ack;
  assign reg_rdata_o = regs.rdata;
  assign reg_error_o = regs.error;

  tj_diag #(
      .N_CLUSTERS(N_CLUSTERS)
  ) u_diag (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid_i(valid_i),
      .mem_i  (mem_i),
      .phase_i(phase_i),
      .addr_i (addr_i),
      .vec_i  (vec_i),
      .regs   (regs.regs)
  );

endmodule
