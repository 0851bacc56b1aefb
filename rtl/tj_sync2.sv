// Two-flop synchronizer for level signals entering a clock domain.
module tj_sync2 #(
    parameter int               WIDTH       = 1,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0,
    parameter bit               ASYNC_RESET = 1'b0  // rst_n acts without a clock edge
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [WIDTH-1:0] d_i,
    output logic [WIDTH-1:0] q_o
);

  // Bits are synchronized independently. A bus whose bits change together
  // can be sampled as a mix of old and new bits for a cycle, so every such mix
  // must be harmless to the logic that reads it.
  (* async_reg = "true" *)logic [WIDTH-1:0] meta_q;
  (* async_reg = "true" *)logic [WIDTH-1:0] sync_q;

  if (ASYNC_RESET) begin : g_async
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        meta_q <= RESET_VALUE;
        sync_q <= RESET_VALUE;
      end else begin
        meta_q <= d_i;
        sync_q <= meta_q;
      end
    end
  end else begin : g_sync
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        meta_q <= RESET_VALUE;
        sync_q <= RESET_VALUE;
      end else begin
        meta_q <= d_i;
        sync_q <= meta_q;
      end
    end
  end

  assign q_o = sync_q;

endmodule
