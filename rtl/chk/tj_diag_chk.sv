// Assertions on the diagnosis log: entry count, exact loss counts and the register port.
module tj_diag_chk #(
    parameter int N_CLUSTERS = 2
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic [N_CLUSTERS-1:0] valid_i,
    input logic                  clear,
    input logic [           9:0] count_q,
    input logic [          31:0] overflow_q,
    input logic [          31:0] collide_q,
    input logic                  req,
    input logic                  ack,
    input logic                  error
);

  localparam int ENTRIES = 512;

  // WORD ACCOUNTING
  // Every word that reaches the ports after a clear is stored, counted as
  // overflow or counted as a collision. The log accounts for a word two
  // cycles after it arrives.
  logic [39:0] arrived_q;
  logic [39:0] accounted;
  logic        clear_seen_q;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      arrived_q <= '0;
    end else begin
      arrived_q <= arrived_q + 40'($countones(valid_i));
    end
  end

  always_ff @(posedge clk) begin
    clear_seen_q <= !rst_n || clear;
  end

  assign accounted = 40'(count_q) + 40'(overflow_q) + 40'(collide_q);

  a_count_limit :
  assert property (@(posedge clk) disable iff (!rst_n) count_q <= 10'(ENTRIES))
  else $error("tj_diag_chk: log count %0d above %0d", count_q, ENTRIES);

  a_words_accounted :
  assert property (@(posedge clk) disable iff (!rst_n) !clear_seen_q && overflow_q != '1 && collide_q != '1 |->
                   accounted == $past(
      arrived_q
  ))
  else $error("tj_diag_chk: %0d words accounted, %0d arrived", accounted, $past(arrived_q));

  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) !clear_seen_q |-> count_q == $past(
      count_q
  ) || count_q == $past(
      count_q
  ) + 1'b1)
  else $error("tj_diag_chk: log count moved by more than one entry");

  a_overflow_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) !clear_seen_q && overflow_q != $past(
      overflow_q
  ) |-> $past(
      count_q
  ) == 10'(ENTRIES))
  else $error("tj_diag_chk: overflow counted while the log had room");

  // REGISTER PORT
  a_ack_with_req :
  assert property (@(posedge clk) disable iff (!rst_n) ack |-> req)
  else $error("tj_diag_chk: ack without a request");

  a_ack_single :
  assert property (@(posedge clk) disable iff (!rst_n) ack |=> !ack)
  else $error("tj_diag_chk: ack longer than one cycle");

  a_error_with_ack :
  assert property (@(posedge clk) disable iff (!rst_n) error |-> ack)
  else $error("tj_diag_chk: error without ack");

endmodule

bind tj_diag tj_diag_chk #(
    .N_CLUSTERS(N_CLUSTERS)
) u_diag_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .valid_i   (valid_i),
    .clear     (clear),
    .count_q   (count_q),
    .overflow_q(overflow_q),
    .collide_q (collide_q),
    .req       (regs.req),
    .ack       (regs.ack),
    .error     (regs.error)
);
