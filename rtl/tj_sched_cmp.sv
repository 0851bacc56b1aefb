// Pipelined comparison of two products, a*b <= c*d, on 16-bit mantissas.
module tj_sched_cmp #(
    parameter int OP_W  = 44,
    parameter int TAG_W = 1
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             valid_i,
    input  logic [ OP_W-1:0] a_i,
    input  logic [ OP_W-1:0] b_i,
    input  logic [ OP_W-1:0] c_i,
    input  logic [ OP_W-1:0] d_i,
    input  logic [TAG_W-1:0] tag_i,
    output logic             valid_o,
    output logic             le_o,
    output logic [TAG_W-1:0] tag_o
);

  localparam int MANT_W = 16;
  localparam int EXP_W = $clog2(OP_W) + 2;
  localparam int PROD_W = 2 * MANT_W;

  typedef struct packed {
    logic              zero;
    logic [EXP_W-1:0]  exponent;
    logic [MANT_W-1:0] mantissa;
  } norm_t;

  // Truncation keeps the relative error of each product below 2^-14, which is
  // fine for launch decisions and avoids wide multipliers at full clock.
  function automatic norm_t normalize(logic [OP_W-1:0] value);
    norm_t result;
    int lead;
    lead = 0;
    for (int i = 0; i < OP_W; i++) begin
      if (value[i]) begin
        lead = i;
      end
    end
    result.zero = value == '0;
    result.exponent = EXP_W'(lead);
    if (lead >= MANT_W - 1) begin
      result.mantissa = MANT_W'(value >> (lead - (MANT_W - 1)));
    end else begin
      result.mantissa = MANT_W'(value << ((MANT_W - 1) - lead));
    end
    return result;
  endfunction

  // STAGE 1 NORMALIZE
  norm_t norm_a_q, norm_b_q, norm_c_q, norm_d_q;
  logic valid1_q;
  logic [TAG_W-1:0] tag1_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid1_q <= 1'b0;
      tag1_q   <= '0;
      norm_a_q <= '0;
      norm_b_q <= '0;
      norm_c_q <= '0;
      norm_d_q <= '0;
    end else begin
      valid1_q <= valid_i;
      tag1_q   <= tag_i;
      norm_a_q <= normalize(a_i);
      norm_b_q <= normalize(b_i);
      norm_c_q <= normalize(c_i);
      norm_d_q <= normalize(d_i);
    end
  end

  // STAGE 2 MULTIPLY
  logic [PROD_W-1:0] left_prod_q, right_prod_q;
  logic [EXP_W:0] left_exp_q, right_exp_q;
  logic left_zero_q, right_zero_q;
  logic valid2_q;
  logic [TAG_W-1:0] tag2_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid2_q     <= 1'b0;
      tag2_q       <= '0;
      left_prod_q  <= '0;
      right_prod_q <= '0;
      left_exp_q   <= '0;
      right_exp_q  <= '0;
      left_zero_q  <= 1'b0;
      right_zero_q <= 1'b0;
    end else begin
      valid2_q     <= valid1_q;
      tag2_q       <= tag1_q;
      left_prod_q  <= norm_a_q.mantissa * norm_b_q.mantissa;
      right_prod_q <= norm_c_q.mantissa * norm_d_q.mantissa;
      left_exp_q   <= (EXP_W + 1)'(norm_a_q.exponent) + (EXP_W + 1)'(norm_b_q.exponent);
      right_exp_q  <= (EXP_W + 1)'(norm_c_q.exponent) + (EXP_W + 1)'(norm_d_q.exponent);
      left_zero_q  <= norm_a_q.zero || norm_b_q.zero;
      right_zero_q <= norm_c_q.zero || norm_d_q.zero;
    end
  end

  // STAGE 3 COMPARE
  logic [EXP_W+1:0] left_scale, right_scale;
  logic [MANT_W-1:0] left_mant, right_mant;
  logic le;

  always_comb begin
    left_scale  = (EXP_W + 2)'(left_exp_q) + (EXP_W + 2)'(left_prod_q[PROD_W-1]);
    right_scale = (EXP_W + 2)'(right_exp_q) + (EXP_W + 2)'(right_prod_q[PROD_W-1]);
    left_mant   = left_prod_q[PROD_W-1] ? left_prod_q[PROD_W-1-:MANT_W] : left_prod_q[PROD_W-2-:MANT_W];
    right_mant  = right_prod_q[PROD_W-1] ? right_prod_q[PROD_W-1-:MANT_W] : right_prod_q[PROD_W-2-:MANT_W];
    if (left_zero_q) begin
      le = 1'b1;
    end else if (right_zero_q) begin
      le = 1'b0;
    end else begin
      le = left_scale < right_scale || (left_scale == right_scale && left_mant <= right_mant);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_o <= 1'b0;
      le_o    <= 1'b0;
      tag_o   <= '0;
    end else begin
      valid_o <= valid2_q;
      le_o    <= le;
      tag_o   <= tag2_q;
    end
  end

endmodule
