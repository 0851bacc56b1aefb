// Register stages of one link direction, placed along the route by the integrator.
module tj_link_pipe #(
    parameter int STAGES  = 0,
    parameter int VALID_W = 2,
    parameter int DATA_W  = 41
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic [VALID_W-1:0] valid_i,
    input  logic [ DATA_W-1:0] data_i,
    output logic [VALID_W-1:0] valid_o,
    output logic [ DATA_W-1:0] data_o
);

  if (STAGES < 0 || STAGES > 4) begin : g_bad_stages
    $error("tj_link_pipe: STAGES %0d out of range", STAGES);
  end

  if (STAGES == 0) begin : g_wire
    assign valid_o = valid_i;
    assign data_o  = data_i;
  end else begin : g_stages
    logic [STAGES-1:0][VALID_W-1:0] valid_q;
    logic [STAGES-1:0][ DATA_W-1:0] data_q;

    // Only the valid bits are reset, so the data flops need no reset routing.
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        valid_q <= '0;
      end else begin
        valid_q[0] <= valid_i;
        for (int s = 1; s < STAGES; s++) begin
          valid_q[s] <= valid_q[s-1];
        end
      end
    end

    always_ff @(posedge clk) begin
      data_q[0] <= data_i;
      for (int s = 1; s < STAGES; s++) begin
        data_q[s] <= data_q[s-1];
      end
    end

    assign valid_o = valid_q[STAGES-1];
    assign data_o  = data_q[STAGES-1];
  end

endmodule
