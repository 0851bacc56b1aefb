// One sub-analyzer: allocates spares for failing words in the order of its R/C string.
module tj_bira_sub
  import tj_pkg::*;
#(
    parameter int MAX_ROWS = 4,
    parameter int MAX_COLS = 2,
    parameter logic [MAX_ROWS+MAX_COLS-1:0] ORDER = '0,  // first decision in the MSB, C = 1
    localparam int ROW_IDX_W = $clog2(MAX_SPARE_ROWS),
    localparam int ROW_CNT_W = $clog2(MAX_ROWS + MAX_COLS + 1),  // one width for every spare count
    localparam int COL_CNT_W = ROW_CNT_W,
    localparam int COUNT_W = 3,
    localparam int FIRST_BITS = 4
) (
    input logic clk,
    input logic rst_n,

    // CONTROL
    input logic clear,
    input logic enable,

    // CONFIGURATION HELD SINCE LOAD
    input logic [ROW_CNT_W-1:0] row_budget,
    input logic [COL_CNT_W-1:0] col_budget,
    input logic col_replace_free,  // spare column 1 is good and uncommitted
    input logic [BIT_W-1:0] col_replace_bit,  // bit of committed column 0
    input logic [2**MAX_SPARE_ROWS-1:0] hall_ok,

    // STAGE 1 WORD
    input logic [ROW_W-1:0] s1_row,
    input logic s1_row_hit,
    input logic [ROW_IDX_W-1:0] s1_row_index,
    input logic [MAX_SPARE_COLS-1:0] s1_col_hit,
    input logic [COUNT_W-1:0] s1_count,
    input logic [FIRST_BITS-1:0][BIT_W-1:0] s1_first,

    // STATE
    output logic failed,
    output logic [ROW_CNT_W-1:0] rows_used,
    output logic [MAX_ROWS-1:0][ROW_W-1:0] row_addr,
    output logic [MAX_ROWS-1:0] row_replace,
    output logic [MAX_ROWS-1:0][ROW_IDX_W-1:0] row_replace_index,
    output logic [COL_CNT_W-1:0] cols_used,
    output logic [MAX_COLS-1:0][BIT_W-1:0] col_bit,
    output logic [MAX_COLS-1:0] col_replace
);

  localparam int LENGTH = MAX_ROWS + MAX_COLS;
  localparam int POS_W = $clog2(LENGTH + 1);
  localparam logic [COUNT_W-1:0] COUNT_SAT = 3'd5;
  localparam logic [2**POS_W-1:0] DECISIONS = decisions_of(ORDER);

  logic [POS_W-1:0] position;
  logic [MAX_SPARE_ROWS-1:0] replaced;  // committed rows that already have a replacement

  logic has_replace_col;
  logic [COL_CNT_W-1:0] cols_left;
  logic [ROW_CNT_W-1:0] rows_left;
  logic need_replace_col;
  logic add_replace_col;
  logic column_fail;
  logic [COL_CNT_W-1:0] cols_after;
  logic [COL_CNT_W-1:0] cols_left_after;
  logic row_covered;
  logic [FIRST_BITS-1:0] open_bits;
  logic [COUNT_W-1:0] open_count;
  logic must_repair;
  logic word_covered;
  logic [MAX_SPARE_ROWS-1:0] replaced_next;
  logic row_ok;
  logic take_row;
  logic take_cols;
  logic [BIT_W-1:0] first_open;
  logic [BIT_W-1:0] second_open;
  logic two_cols;
  logic accept;
  logic [COL_CNT_W-1:0] cols_next;
  logic [MAX_ROWS-1:0] row_slot;
  logic [MAX_COLS-1:0] replace_col_slot;
  logic [MAX_COLS-1:0] first_col_slot;
  logic [MAX_COLS-1:0] second_col_slot;

  // COMMITTED COLUMNS
  always_comb begin
    has_replace_col = 1'b0;
    for (int j = 0; j < MAX_COLS; j++) begin
      if (COL_CNT_W'(unsigned'(j)) < cols_used && col_replace[j]) has_replace_col = 1'b1;
    end
    cols_left = col_budget - cols_used;
    rows_left = row_budget - rows_used;
    need_replace_col = s1_col_hit[0] && !has_replace_col;
    add_replace_col = need_replace_col && col_replace_free && cols_left != '0;
    column_fail = s1_col_hit[MAX_SPARE_COLS-1] || (need_replace_col && !add_replace_col);
    cols_after = cols_used + COL_CNT_W'(add_replace_col);
    cols_left_after = cols_left - COL_CNT_W'(add_replace_col);
  end

  // ROW AND COLUMN SLOTS
  always_comb begin
    row_covered = 1'b0;
    for (int i = 0; i < MAX_ROWS; i++) begin
      if (ROW_CNT_W'(unsigned'(i)) < rows_used && row_addr[i] == s1_row) row_covered = 1'b1;
    end

    // A count of five means at least five bits, so at least three stay open whatever the two
    // column slots hold, and every failing bit is among the first four otherwise.
    for (int m = 0; m < FIRST_BITS; m++) begin
      open_bits[m] = COUNT_W'(unsigned'(m)) < s1_count;
      for (int j = 0; j < MAX_COLS; j++) begin
        if (COL_CNT_W'(unsigned'(j)) < cols_used && col_bit[j] == s1_first[m]) open_bits[m] = 1'b0;
      end
    end
    open_count = COUNT_W'(open_bits[0]) + COUNT_W'(open_bits[1]) + COUNT_W'(open_bits[2]) + COUNT_W'(open_bits[3]);
    must_repair = s1_count == COUNT_SAT || int'(open_count) > int'(cols_left_after);
    word_covered = row_covered || (s1_count != COUNT_SAT && open_count == '0);

    first_open = s1_first[0];
    second_open = s1_first[1];
    two_cols = open_count == COUNT_W'(unsigned'(2));
    for (int m = FIRST_BITS - 1; m >= 0; m--) begin
      if (open_bits[m]) begin
        second_open = first_open;
        first_open  = s1_first[m];
      end
    end
  end

  // DECISION
  always_comb begin
    replaced_next = replaced;
    replaced_next[s1_row_index] = 1'b1;
    row_ok = rows_left != '0 && (!s1_row_hit || hall_ok[replaced_next]);
    take_row = !word_covered && (must_repair || !DECISIONS[position]);
    take_cols = !word_covered && !must_repair && DECISIONS[position];
  end

  // SLOT UPDATE
  always_comb begin
    accept = enable && !failed && !column_fail && !(take_row && !row_ok);
    cols_next = cols_after + (take_cols ? (two_cols ? COL_CNT_W'(2) : COL_CNT_W'(1)) : '0);
    for (int j = 0; j < MAX_COLS; j++) begin
      replace_col_slot[j] = add_replace_col && COL_CNT_W'(unsigned'(j)) == cols_used;
      first_col_slot[j]   = take_cols && COL_CNT_W'(unsigned'(j)) == cols_after;
      second_col_slot[j]  = take_cols && two_cols && COL_CNT_W'(unsigned'(j)) == cols_after + 1'b1;
    end
    for (int i = 0; i < MAX_ROWS; i++) begin
      row_slot[i] = take_row && ROW_CNT_W'(unsigned'(i)) == rows_used;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      failed <= 1'b0;
      rows_used <= '0;
      cols_used <= '0;
      position <= '0;
      replaced <= '0;
    end else if (enable && !failed) begin
      if (!accept) begin
        failed <= 1'b1;
      end else begin
        if (take_row) rows_used <= rows_used + 1'b1;
        if (take_row && s1_row_hit) replaced <= replaced_next;
        cols_used <= cols_next;
        if (!word_covered && !must_repair) position <= position + 1'b1;
      end
    end
  end

  // Slot contents are only read below the used counts, so they need no reset.
  always_ff @(posedge clk) begin
    if (accept) begin
      for (int i = 0; i < MAX_ROWS; i++) begin
        if (row_slot[i]) begin
          row_addr[i] <= s1_row;
          row_replace[i] <= s1_row_hit;
          row_replace_index[i] <= s1_row_index;
        end
      end
      for (int j = 0; j < MAX_COLS; j++) begin
        if (replace_col_slot[j]) begin
          col_bit[j] <= col_replace_bit;
          col_replace[j] <= 1'b1;
        end
        if (first_col_slot[j]) begin
          col_bit[j] <= first_open;
          col_replace[j] <= 1'b0;
        end
        if (second_col_slot[j]) begin
          col_bit[j] <= second_open;
          col_replace[j] <= 1'b0;
        end
      end
    end
  end

  function automatic logic [2**POS_W-1:0] decisions_of(logic [LENGTH-1:0] order);
    logic [2**POS_W-1:0] result;
    result = '0;
    for (int p = 0; p < LENGTH; p++) result[p] = order[LENGTH-1-p];
    return result;
  endfunction

endmodule
