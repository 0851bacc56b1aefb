// Port view of the laid-out analyzer, which the cluster's flow keeps as a black box.
module tj_bira_syn
  import tj_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // CONFIGURATION
    input logic load,
    input logic load_verify,
    input type_entry_t entry,
    input logic [MAX_SPARE_ROWS-1:0] row_good,
    input logic [MAX_SPARE_COLS-1:0] col_good,
    input repair_state_t state,

    // FAILING WORDS
    input logic word_valid,
    input logic [ADDR_W-1:0] word_addr,
    input logic [DATA_W-1:0] word_vec,
    input logic finish,

    // RESULTS
    output logic all_failed,
    output logic result_valid,
    output logic repairable,
    output repair_state_t repair,
    output logic [MAX_SPARE_ROWS-1:0] suspect_rows,
    output logic [MAX_SPARE_COLS-1:0] suspect_cols,
    output logic uncovered
);

endmodule
