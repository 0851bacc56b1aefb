// Lane protocol and result checks for the redundancy analyzer.
module tj_bira_chk
  import tj_pkg::*;
#(
    parameter int RESULT_LAT = 3,
    parameter int MAX_ROWS   = 4,
    parameter int MAX_COLS   = 2
) (
    input logic clk,
    input logic rst_n,
    input logic load,
    input logic [2:0] spare_rows,
    input logic [1:0] spare_cols,
    input logic [3:0] line_bits,
    input logic [MAX_SPARE_ROWS-1:0] row_good,
    input logic [MAX_SPARE_COLS-1:0] col_good,
    input logic [MAX_SPARE_ROWS-1:0] row_committed,
    input logic [MAX_SPARE_ROWS-1:0] row_en,
    input logic [MAX_SPARE_COLS-1:0] col_committed,
    input logic [MAX_SPARE_COLS-1:0] col_en,
    input logic word_valid,
    input logic finish,
    input logic result_valid,
    input logic repairable,
    input repair_state_t repair
);

  logic [MAX_SPARE_ROWS-1:0] free_rows;
  logic [MAX_SPARE_COLS-1:0] free_cols;
  logic [MAX_SPARE_ROWS-1:0] load_free_rows;
  logic [MAX_SPARE_COLS-1:0] load_free_cols;
  logic [3:0] line_bits_q;
  logic spare_reused;
  logic line_out_of_range;

  // SPARES FREE AT LOAD
  always_comb begin
    for (int i = 0; i < MAX_SPARE_ROWS; i++) begin
      load_free_rows[i] = i < MAX_ROWS && i < int'(spare_rows) && row_good[i] && !(row_committed[i] && row_en[i]);
    end
    for (int j = 0; j < MAX_SPARE_COLS; j++) begin
      load_free_cols[j] = j < MAX_COLS && j < int'(spare_cols) && col_good[j] && !(col_committed[j] && col_en[j]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_rows   <= '0;
      free_cols   <= '0;
      line_bits_q <= '0;
    end else if (load) begin
      free_rows   <= load_free_rows;
      free_cols   <= load_free_cols;
      line_bits_q <= line_bits;
    end
  end

  // DUPLICATE SPARES
  always_comb begin
    spare_reused = 1'b0;
    for (int i = 0; i < MAX_SPARE_ROWS; i++) begin
      for (int k = i + 1; k < MAX_SPARE_ROWS; k++) begin
        if (repair.row_en[i] && repair.row_en[k] && repair.row_addr[i] == repair.row_addr[k]) spare_reused = 1'b1;
      end
    end
    if (&repair.col_en && repair.col_bit[0] == repair.col_bit[1]) spare_reused = 1'b1;
  end

  // LINES OF THE GROUP'S TYPE
  always_comb begin
    line_out_of_range = 1'b0;
    for (int i = 0; i < MAX_SPARE_ROWS; i++) begin
      if (repair.row_en[i] && (repair.row_addr[i] >> line_bits_q) != '0) line_out_of_range = 1'b1;
    end
  end

  // LANE PROTOCOL
  a_no_word_at_load :
  assert property (@(posedge clk) disable iff (!rst_n) load |-> !word_valid);
  a_no_load_behind_word :
  assert property (@(posedge clk) disable iff (!rst_n) word_valid |=> !load);
  a_no_word_at_finish :
  assert property (@(posedge clk) disable iff (!rst_n) finish |-> !word_valid);

  // A load from finish until result_valid would clear the sub-analyzers under the result.
  logic [RESULT_LAT-1:1] finish_age_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      finish_age_q <= '0;
    end else begin
      finish_age_q <= {finish_age_q[RESULT_LAT-2:1], finish};
    end
  end

  a_no_load_before_result :
  assert property (@(posedge clk) disable iff (!rst_n) load |-> !finish && finish_age_q == '0);

  // RESULT TIMING
  a_result_after_finish :
  assert property (@(posedge clk) disable iff (!rst_n) finish |-> ##RESULT_LAT result_valid);
  a_result_only_after_finish :
  assert property (@(posedge clk) disable iff (!rst_n) result_valid |-> $past(finish, RESULT_LAT));

  // RESULT CONTENTS
  a_no_committed_flag :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_valid |-> repair.row_committed == '0 && repair.col_committed == '0);
  a_empty_when_unrepairable :
  assert property (@(posedge clk) disable iff (!rst_n) result_valid && !repairable |-> repair == '0);
  a_free_spares_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_valid |-> (repair.row_en & ~free_rows) == '0 && (repair.col_en & ~free_cols) == '0);
  a_within_budget :
  assert property (@(posedge clk) disable iff (!rst_n) result_valid |-> $countones(
      repair.row_en
  ) <= $countones(
      free_rows
  ) && $countones(
      repair.col_en
  ) <= $countones(
      free_cols
  ));
  a_no_spare_twice :
  assert property (@(posedge clk) disable iff (!rst_n) result_valid |-> !spare_reused);
  a_lines_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) result_valid |-> !line_out_of_range);

endmodule

bind tj_bira tj_bira_chk #(
    .RESULT_LAT(BIRA_RESULT_LAT),
    .MAX_ROWS  (MAX_ROWS),
    .MAX_COLS  (MAX_COLS)
) bira_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .load         (load),
    .spare_rows   (entry.spare_rows),
    .spare_cols   (entry.spare_cols),
    .line_bits    (tj_pkg::line_bits_of(entry)),
    .row_good     (row_good),
    .col_good     (col_good),
    .row_committed(state.row_committed),
    .row_en       (state.row_en),
    .col_committed(state.col_committed),
    .col_en       (state.col_en),
    .word_valid   (word_valid),
    .finish       (finish),
    .result_valid (lane.result_valid),
    .repairable   (lane.repairable),
    .repair       (lane.repair)
);
