// Bound assertions of the loader's stream windows and merge.
module tj_boot_stream_chk
  import tj_pkg::*;
  import tj_boot_pkg::*;
(
    input logic                                clk,
    input logic                                rst_n,
    input logic [PASSES-1:0][WINDOW_CNT_W-1:0] count_q,
    input logic [PASSES-1:0]                   head,
    input logic [PASSES-1:0]                   live,
    input logic                                pop,
    input logic [       1:0]                   pick,
    input logic                                rec_valid_o,
    input logic                                rec_take_i,
    input logic                                pending_q,
    input logic                                rd_req_o
);

  // STAGING
  for (genvar k = 0; k < PASSES; k++) begin : g_window
    a_window_fits :
    assert property (@(posedge clk) disable iff (!rst_n) count_q[k] <= WINDOW_CNT_W'(WINDOW_BYTES));
  end

  // MERGE
  a_pop_head :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> head[pick]);

  a_pop_all_heads :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> (live & ~head) == '0);

  a_take_valid :
  assert property (@(posedge clk) disable iff (!rst_n) rec_take_i |-> rec_valid_o);

  // READS
  a_read_single :
  assert property (@(posedge clk) disable iff (!rst_n) rd_req_o |-> !pending_q);

endmodule

bind tj_boot_stream tj_boot_stream_chk u_boot_stream_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .count_q    (count_q),
    .head       (head),
    .live       (live),
    .pop        (pop),
    .pick       (pick),
    .rec_valid_o(rec_valid_o),
    .rec_take_i (rec_take_i),
    .pending_q  (pending_q),
    .rd_req_o   (rd_req_o)
);
