// Synchronizer model for the handshake proofs in which a bus that changes in several bits arrives mixed.
module tj_sync2 #(
    parameter int               WIDTH       = 1,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0,
    parameter bit               ASYNC_RESET = 1'b0
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [WIDTH-1:0] d_i,
    output logic [WIDTH-1:0] q_o
);

  // When two or more bits have changed since the last edge, any of them but
  // not all may be sampled at the old value, once. The bus then shows any mix
  // of old and new bits for one cycle. A bus held back as a whole would only
  // delay the change by a cycle, which the timing bounds of the proofs leave
  // out.
  logic [WIDTH-1:0] late;  // free at every step
  logic [WIDTH-1:0] d_last_q;  // input at the previous edge
  logic [WIDTH-1:0] changed;
  logic             several;
  logic [WIDTH-1:0] old_bits;
  logic [WIDTH-1:0] sample;
  logic [WIDTH-1:0] meta_q;
  logic [WIDTH-1:0] sync_q;

  always_ff @(posedge clk) begin
    d_last_q <= d_i;
  end

  for (genvar i = 0; i < WIDTH; i++) begin : g_bit
    fv_free u_late (.value(late[i]));
  end

  assign changed  = d_i ^ d_last_q;
  assign several  = (changed & (changed - 1'b1)) != '0;
  assign old_bits = several && (late & changed) != changed ? late & changed : '0;
  assign sample   = d_i & ~old_bits | d_last_q & old_bits;

  if (ASYNC_RESET) begin : g_async
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        meta_q <= RESET_VALUE;
        sync_q <= RESET_VALUE;
      end else begin
        meta_q <= sample;
        sync_q <= meta_q;
      end
    end
  end else begin : g_sync
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        meta_q <= RESET_VALUE;
        sync_q <= RESET_VALUE;
      end else begin
        meta_q <= sample;
        sync_q <= meta_q;
      end
    end
  end

  assign q_o = sync_q;

endmodule
