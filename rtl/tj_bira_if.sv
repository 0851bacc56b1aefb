// One analyzer lane: group configuration, failing words and results.
interface tj_bira_if;
  import tj_pkg::*;

  // CONFIGURATION, sampled on load
  logic                      load;  // one cycle
  logic                      load_verify;  // with load: state is the active repair to classify against
  type_entry_t               entry;
  logic [MAX_SPARE_ROWS-1:0] row_good;
  logic [MAX_SPARE_COLS-1:0] col_good;
  repair_state_t             state;

  // FAILING WORDS, one per cycle, no backpressure
  logic                      word_valid;
  logic [ADDR_W-1:0]         word_addr;
  logic [DATA_W-1:0]         word_vec;
  logic                      finish;  // one cycle, after the last word of the array phase

  // ANALYSIS RESULT
  logic                      all_failed;
  logic                      result_valid;  // one cycle, BIRA_RESULT_LAT after finish
  logic                      repairable;
  repair_state_t             repair;  // new spares only, committed flags zero

  // VERIFY CLASSIFICATION, accumulated since the last load_verify
  logic [MAX_SPARE_ROWS-1:0] suspect_rows;
  logic [MAX_SPARE_COLS-1:0] suspect_cols;
  logic                      uncovered;

  modport seq(
      output load, output load_verify, output entry, output row_good, output col_good, output state,
      output word_valid, output word_addr, output word_vec, output finish,
      input all_failed, input result_valid, input repairable, input repair,
      input suspect_rows, input suspect_cols, input uncovered
  );
  modport bira(
      input load, input load_verify, input entry, input row_good, input col_good, input state,
      input word_valid, input word_addr, input word_vec, input finish,
      output all_failed, output result_valid, output repairable, output repair,
      output suspect_rows, output suspect_cols, output uncovered
  );
endinterface
