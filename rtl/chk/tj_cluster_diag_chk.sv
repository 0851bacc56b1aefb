// Bound assertions of the diagnosis buffer: no overflow, order kept, hold only in diagnosis.
module tj_cluster_diag_chk
  import tj_pkg::*;
#(
    parameter int DEPTH = 16
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       flush_i,
    input logic                       push_i,
    input up_diag_t                   word_i,
    input logic                       pop_i,
    input up_diag_t                   head_o,
    input logic                       empty_o,
    input logic                       diag_on_i,
    input logic                       hold_o,
    input logic     [$clog2(DEPTH):0] count_q
);

  // REFERENCE QUEUE
  up_diag_t expected_q[$];

  always_ff @(posedge clk) begin
    if (!rst_n || flush_i) begin
      expected_q.delete();
    end else begin
      if (pop_i && expected_q.size() != 0) begin
        assert (head_o == expected_q[0])
        else $error("tj_cluster_diag_chk: word left out of order");
        void'(expected_q.pop_front());
      end
      if (push_i) begin
        expected_q.push_back(word_i);
      end
    end
  end

  // never full when a word arrives, never popped empty
  assert property (@(posedge clk) disable iff (!rst_n) push_i && !flush_i |-> int'(count_q) < DEPTH || pop_i);
  assert property (@(posedge clk) disable iff (!rst_n) pop_i |-> !empty_o);
  assert property (@(posedge clk) disable iff (!rst_n) empty_o == (count_q == '0));
  assert property (@(posedge clk) disable iff (!rst_n) int'(count_q) <= DEPTH);

  // the march engine is held only in a diagnosis run
  assert property (@(posedge clk) disable iff (!rst_n) hold_o |-> $past(diag_on_i));

endmodule

bind tj_cluster_diag tj_cluster_diag_chk #(
    .DEPTH(DEPTH)
) u_cluster_diag_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .flush_i  (flush_i),
    .push_i   (push_i),
    .word_i   (word_i),
    .pop_i    (pop_i),
    .head_o   (head_o),
    .empty_o  (empty_o),
    .diag_on_i(diag_on_i),
    .hold_o   (hold_o),
    .count_q  (count_q)
);
