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
    input logic [PASSES-1:0]                   keyed_q,
    input logic [PASSES-1:0]                   popped,
    input logic                                emit,
    input logic                                push_ready_i,
    input logic [ KEY_W-1:0]                   last_key_q,
    input logic                                pushed_any_q,
    input logic [ KEY_W-1:0]                   emit_key,
    input logic                                pending_q,
    input logic                                rd_req_o
);

  // STAGING
  for (genvar k = 0; k < PASSES; k++) begin : g_window
    a_window_fits :
    assert property (@(posedge clk) disable iff (!rst_n) count_q[k] <= WINDOW_CNT_W'(WINDOW_BYTES));
  end

  // MERGE
  a_pop_keyed :
  assert property (@(posedge clk) disable iff (!rst_n) (popped & ~keyed_q) == '0);

  a_pop_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(popped));

  a_keyed_head :
  assert property (@(posedge clk) disable iff (!rst_n) (keyed_q & ~head) == '0);

  a_keyed_live :
  assert property (@(posedge clk) disable iff (!rst_n) (keyed_q & ~live) == '0);

  a_emit_ready :
  assert property (@(posedge clk) disable iff (!rst_n) emit |-> push_ready_i);

  // Keys leave the merge strictly rising, so each spare is pushed once.
  a_emit_rising :
  assert property (@(posedge clk) disable iff (!rst_n) emit && pushed_any_q |-> emit_key > last_key_q);

  // READS
  a_read_single :
  assert property (@(posedge clk) disable iff (!rst_n) rd_req_o |-> !pending_q);

endmodule

bind tj_boot_stream tj_boot_stream_chk u_boot_stream_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .count_q     (count_q),
    .head        (head),
    .live        (live),
    .keyed_q     (keyed_q),
    .popped      (popped),
    .emit        (emit),
    .push_ready_i(push_ready_i),
    .last_key_q  (last_key_q),
    .pushed_any_q(pushed_any_q),
    .emit_key    (key_q[pick]),
    .pending_q   (pending_q),
    .rd_req_o    (rd_req_o)
);
