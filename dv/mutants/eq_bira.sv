// Analyzer lane with flat ports, for equivalence runs against a mutant copy.
module eq_bira
  import tj_pkg::*;
#(
    parameter int MAX_ROWS = 4,
    parameter int MAX_COLS = 2
) (
    input logic clk,
    input logic rst_n,

    // LOAD
    input logic                               load,
    input logic                               load_verify,
    input type_entry_t                        entry,
    input logic          [MAX_SPARE_ROWS-1:0] row_good,
    input logic          [MAX_SPARE_COLS-1:0] col_good,
    input repair_state_t                      state,

    // FAILING WORDS
    input logic              word_valid,
    input logic [ADDR_W-1:0] word_addr,
    input logic [DATA_W-1:0] word_vec,
    input logic              finish,

    // RESULTS
    output logic                               all_failed,
    output logic                               result_valid,
    output logic                               repairable,
    output repair_state_t                      repair,
    output logic          [MAX_SPARE_ROWS-1:0] suspect_rows,
    output logic          [MAX_SPARE_COLS-1:0] suspect_cols,
    output logic                               uncovered
);

  tj_bira_if lane ();

  assign lane.load = load;
  assign lane.load_verify = load_verify;
  assign lane.entry = entry;
  assign lane.row_good = row_good;
  assign lane.col_good = col_good;
  assign lane.state = state;
  assign lane.word_valid = word_valid;
  assign lane.word_addr = word_addr;
  assign lane.word_vec = word_vec;
  assign lane.finish = finish;

  assign all_failed = lane.all_failed;
  assign result_valid = lane.result_valid;
  assign repairable = lane.repairable;
  assign repair = lane.repair;
  assign suspect_rows = lane.suspect_rows;
  assign suspect_cols = lane.suspect_cols;
  assign uncovered = lane.uncovered;

  tj_bira #(
      .MAX_ROWS(MAX_ROWS),
      .MAX_COLS(MAX_COLS)
  ) dut (
      .clk  (clk),
      .rst_n(rst_n),
      .lane (lane)
  );

endmodule
