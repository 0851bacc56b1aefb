// Rotating XOR register that stands in for a unit in a layout.
module tj_fold #(
    parameter int IN_BITS  = 8,
    parameter int OUT_BITS = 8
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic [ IN_BITS-1:0] in_i,
    output logic [OUT_BITS-1:0] out_o
);

  // Every input ends in a flop and every output starts at one. The inputs are
  // folded into a rotating register as wide as the outputs, so synthesis keeps
  // all of the logic that drives them.
  logic [OUT_BITS-1:0] fold;
  logic [OUT_BITS-1:0] fold_q;

  always_comb begin
    fold = '0;
    for (int i = 0; i < IN_BITS; i++) begin
      fold[i%OUT_BITS] ^= in_i[i];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fold_q <= '0;
    end else begin
      fold_q <= {fold_q[OUT_BITS-2:0], fold_q[OUT_BITS-1]} ^ fold;
    end
  end

  assign out_o = fold_q;

endmodule
