// Result read of one memory through the link port of its cluster.
module tj_sched_result
  import tj_pkg::*;
#(
    parameter int N_CLUSTERS = 2
) (
    input  logic                         clk,
    input  logic                         rst_n,
    // request from the registers
    input  logic                         req_i,
    input  logic        [ CLUSTER_W-1:0] cluster_i,
    input  logic        [ MEM_IDX_W-1:0] mem_i,
    output logic                         ack_o,
    output logic                         refused_o,
    output mem_result_t                  data_o,
    // link ports
    output logic        [N_CLUSTERS-1:0] req_o,
    output logic        [ MEM_IDX_W-1:0] mem_o,
    input  logic        [N_CLUSTERS-1:0] ack_i,
    input  logic        [N_CLUSTERS-1:0] refused_i,
    input  mem_result_t [N_CLUSTERS-1:0] result_i
);

  logic                        issue_q;
  logic                        ack_q;
  logic                        refused_q;
  logic        [CLUSTER_W-1:0] cluster_q;
  logic        [MEM_IDX_W-1:0] mem_q;
  mem_result_t                 data_q;

  // The request goes to the link port of the cluster and waits for its
  // answer, or for a refusal when the link is not ready.
  always_comb begin
    req_o = '0;
    for (int c = 0; c < N_CLUSTERS; c++) begin
      req_o[c] = issue_q && cluster_q == CLUSTER_W'(c);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mem_q     <= '0;
      cluster_q <= '0;
      issue_q   <= 1'b0;
      ack_q     <= 1'b0;
      refused_q <= 1'b0;
      data_q    <= '0;
    end else begin
      issue_q   <= req_i;
      ack_q     <= 1'b0;
      refused_q <= 1'b0;
      if (req_i) begin
        mem_q     <= mem_i;
        cluster_q <= cluster_i;
      end
      for (int c = 0; c < N_CLUSTERS; c++) begin
        if (cluster_q == CLUSTER_W'(c) && ack_i[c]) begin
          ack_q     <= 1'b1;
          refused_q <= refused_i[c];
          data_q    <= result_i[c];
        end
      end
    end
  end

  assign mem_o = mem_q;
  assign ack_o = ack_q;
  assign refused_o = refused_q;
  assign data_o = data_q;

endmodule
