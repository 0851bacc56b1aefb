// Bound assertions of the loader's shared record store.
module tj_boot_store_chk
  import tj_pkg::*;
  import tj_boot_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   clear_i,
    input logic                   push_i,
    input logic                   full,
    input logic [STORE_CNT_W-1:0] count_q,
    input logic [ DISPATCH_W-1:0] pop_i
);

  // FIFO
  a_no_push_full :
  assert property (@(posedge clk) disable iff (!rst_n) push_i |-> !full);

  a_pop_held :
  assert property (@(posedge clk) disable iff (!rst_n) int'(pop_i) <= int'(count_q));

  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(count_q) <= STORE_DEPTH);

  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) !clear_i |=> int'(count_q) == int'($past(
      count_q
  )) + int'($past(
      push_i
  )) - int'($past(
      pop_i
  )));

endmodule

bind tj_boot_store tj_boot_store_chk u_boot_store_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .clear_i(clear_i),
    .push_i (push_i),
    .full   (full),
    .count_q(count_q),
    .pop_i  (pop_i)
);
