// Bound assertions of the loader's field registers and paced shifts.
module tj_boot_chains_chk
  import tj_pkg::*;
  import tj_boot_pkg::*;
#(
    parameter int N_CLUSTERS = 2
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               restart_i,
    input logic                               pause_ok_i,
    input logic [          DISPATCH-1:0]      head_valid_i,
    input logic [        DISPATCH_W-1:0]      pop_o,
    input logic [        N_CLUSTERS-1:0][1:0] count_q,
    input logic [        N_CLUSTERS-1:0]      match,
    input logic [        N_CLUSTERS-1:0]      stale,
    input logic [        N_CLUSTERS-1:0]      done_q,
    input logic [        N_CLUSTERS-1:0]      open_i,
    input logic [        N_CLUSTERS-1:0]      shift_q,
    input logic                               started_q,
    input logic [$clog2(MARKER_W+1)-1:0]      marker_q,
    input logic                               data_step,
    input logic [          OFFSET_W-1:0]      position_q,
    input logic                               frontier_open_i,
    input logic [          OFFSET_W-1:0]      frontier_i
);

  // DISPATCH
  for (genvar k = 0; k < DISPATCH; k++) begin : g_pop
    a_pop_held :
    assert property (@(posedge clk) disable iff (!rst_n) int'(pop_o) > k |-> head_valid_i[k]);
  end

  for (genvar c = 0; c < N_CLUSTERS; c++) begin : g_cluster
    a_armed_bound :
    assert property (@(posedge clk) disable iff (!rst_n) int'(count_q[c]) <= ARMED);

    a_take_one :
    assert property (@(posedge clk) disable iff (!rst_n) !(match[c] && stale[c]));

    a_take_held :
    assert property (@(posedge clk) disable iff (!rst_n) match[c] || stale[c] |-> count_q[c] != '0);

    // A paced load shifts every open chain exactly two cycles after the
    // last shift, from its first marker bit to its last data bit.
    a_paced_steady :
    assert property (@(posedge clk) disable iff (!rst_n || restart_i)
        !pause_ok_i && shift_q[c] |-> ##2 (shift_q[c] || done_q[c] || !open_i[c] || restart_i));
  end

  // FRONTIER
  // A second load shifts a data bit only when every record at or below it has
  // reached its cluster.
  a_frontier_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      pause_ok_i && data_step |-> frontier_open_i || position_q < frontier_i);

  a_marker_before_data :
  assert property (@(posedge clk) disable iff (!rst_n) data_step |-> started_q && marker_q == '0);

endmodule

bind tj_boot_chains tj_boot_chains_chk #(
    .N_CLUSTERS(N_CLUSTERS)
) u_boot_chains_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .restart_i      (restart_i),
    .pause_ok_i     (pause_ok_i),
    .head_valid_i   (head_valid_i),
    .pop_o          (pop_o),
    .count_q        (count_q),
    .match          (match),
    .stale          (stale),
    .done_q         (done_q),
    .open_i         (open_i),
    .shift_q        (shift_q),
    .started_q      (started_q),
    .marker_q       (marker_q),
    .data_step      (data_step),
    .position_q     (position_q),
    .frontier_open_i(frontier_open_i),
    .frontier_i     (frontier_i)
);
