// Stand-in for tj_bira that places the laid-out analyzer (tj_bira_syn) as a macro inside the cluster.
module tj_bira
  import tj_pkg::*;
#(
    parameter int MAX_ROWS = 4,
    parameter int MAX_COLS = 2
) (
    input logic clk,
    input logic rst_n,
    tj_bira_if.bira lane
);

  // The macro was laid out at the largest spare set only.
  if (MAX_ROWS != MAX_SPARE_ROWS || MAX_COLS != MAX_SPARE_COLS) begin : g_size_check
    $error(
        "tj_bira macro is laid out for %0d spare rows and %0d spare columns",
        MAX_SPARE_ROWS,
        MAX_SPARE_COLS
    );
  end

  tj_bira_syn u_macro (
      .clk         (clk),
      .rst_n       (rst_n),
      .load        (lane.load),
      .load_verify (lane.load_verify),
      .entry       (lane.entry),
      .row_good    (lane.row_good),
      .col_good    (lane.col_good),
      .state       (lane.state),
      .word_valid  (lane.word_valid),
      .word_addr   (lane.word_addr),
      .word_vec    (lane.word_vec),
      .finish      (lane.finish),
      .all_failed  (lane.all_failed),
      .result_valid(lane.result_valid),
      .repairable  (lane.repairable),
      .repair      (lane.repair),
      .suspect_rows(lane.suspect_rows),
      .suspect_cols(lane.suspect_cols),
      .uncovered   (lane.uncovered)
  );

endmodule
