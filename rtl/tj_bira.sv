// Word-level redundancy analyzer for one lane, with one sub-analyzer per R/C ordering.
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

  localparam int BIRA_RESULT_LAT = 3;  // finish to result_valid
  localparam int LENGTH = MAX_ROWS + MAX_COLS;
  localparam int STRINGS = string_count();
  localparam logic [STRINGS-1:0][LENGTH-1:0] ORDERS = string_table();
  localparam int ROW_IDX_W = $clog2(MAX_SPARE_ROWS);
  localparam int CNT_W = $clog2(MAX_ROWS + MAX_COLS + 1);
  localparam int COUNT_W = 3;
  localparam int SHIFT_W = 4;  // up to type_entry_t.addr_bits
  localparam int FIRST_BITS = 4;
  localparam int HALL_SETS = 2 ** MAX_SPARE_ROWS;

  if (MAX_ROWS < 1 || MAX_ROWS > MAX_SPARE_ROWS || MAX_COLS < 1 || MAX_COLS > MAX_SPARE_COLS) begin : g_size_check
    $error("tj_bira takes 1 to %0d spare rows and 1 to %0d spare columns", MAX_SPARE_ROWS, MAX_SPARE_COLS);
  end

  // LANE
  logic load;
  logic load_verify;
  type_entry_t entry;
  logic [MAX_SPARE_ROWS-1:0] row_good;
  logic [MAX_SPARE_COLS-1:0] col_good;
  repair_state_t state;
  logic word_valid;
  logic [ADDR_W-1:0] word_addr;
  logic [DATA_W-1:0] word_vec;
  logic finish;

  assign load = lane.load;
  assign load_verify = lane.load_verify;
  assign entry = lane.entry;
  assign row_good = lane.row_good;
  assign col_good = lane.col_good;
  assign state = lane.state;
  assign word_valid = lane.word_valid;
  assign word_addr = lane.word_addr;
  assign word_vec = lane.word_vec;
  assign finish = lane.finish;

  // CONFIGURATION
  logic armed;  // between load and finish
  logic verify_mode;
  logic [SHIFT_W-1:0] line_shift;
  logic [ROW_W-1:0] shift_mask;
  logic [ROW_W-1:0] raise_mask;
  logic [1:0] seg_bits;
  logic [MAX_SPARE_ROWS-1:0] fixed_row_en;
  logic [MAX_SPARE_ROWS-1:0][ROW_W-1:0] fixed_row_addr;
  logic [MAX_SPARE_COLS-1:0] fixed_col_supply;
  logic [MAX_SPARE_COLS-1:0][BIT_W-1:0] fixed_col_bit;
  logic [DATA_W-1:0] fixed_col_mask;
  logic [MAX_SPARE_ROWS-1:0] free_rows;
  logic [MAX_SPARE_COLS-1:0] free_cols;
  logic [CNT_W-1:0] row_budget;
  logic [CNT_W-1:0] col_budget;
  logic [HALL_SETS-1:0] hall_ok;

  logic [MAX_SPARE_ROWS-1:0] row_exists;
  logic [MAX_SPARE_ROWS-1:0] row_committed;
  logic [MAX_SPARE_COLS-1:0] col_exists;
  logic [MAX_SPARE_COLS-1:0] col_committed;
  logic [MAX_SPARE_ROWS-1:0] next_fixed_row_en;
  logic [MAX_SPARE_COLS-1:0] next_fixed_col_en;
  logic [MAX_SPARE_COLS-1:0] next_fixed_col_supply;
  logic [DATA_W-1:0] next_fixed_col_mask;
  logic [MAX_SPARE_ROWS-1:0] next_free_rows;
  logic [MAX_SPARE_COLS-1:0] next_free_cols;
  logic [CNT_W-1:0] next_row_budget;
  logic [CNT_W-1:0] next_col_budget;
  logic [HALL_SETS-1:0] next_hall_ok;
  logic [ROW_W-1:0] next_line_mask;
  logic [ROW_W-1:0] next_seg_mask;
  logic [SHIFT_W-1:0] next_line_shift;
  logic [ROW_W-1:0] next_shift_mask;
  logic [ROW_W-1:0] next_raise_mask;

  // STAGE 1
  logic word_accept;
  logic s1_valid;
  logic [ROW_W-1:0] s1_row;
  logic s1_row_hit;
  logic [ROW_IDX_W-1:0] s1_row_index;
  logic [MAX_SPARE_COLS-1:0] s1_col_hit;
  logic [COUNT_W-1:0] s1_count;
  logic [FIRST_BITS-1:0][BIT_W-1:0] s1_first;

  // SUB-ANALYZERS
  logic analyze;
  logic [STRINGS-1:0] failed;
  logic [STRINGS-1:0][CNT_W-1:0] rows_used;
  logic [STRINGS-1:0][MAX_ROWS-1:0][ROW_W-1:0] row_addr;
  logic [STRINGS-1:0][MAX_ROWS-1:0] row_replace;
  logic [STRINGS-1:0][MAX_ROWS-1:0][ROW_IDX_W-1:0] row_replace_index;
  logic [STRINGS-1:0][CNT_W-1:0] cols_used;
  logic [STRINGS-1:0][MAX_COLS-1:0][BIT_W-1:0] col_bit;
  logic [STRINGS-1:0][MAX_COLS-1:0] col_replace;

  // VERIFY
  logic [MAX_SPARE_ROWS-1:0] suspect_rows;
  logic [MAX_SPARE_COLS-1:0] suspect_cols;
  logic uncovered;

  // LOAD DECODE
  // Committed spares are fixed during analysis, and every enabled spare is fixed in verify. Fixed spares
  // are never judged by the good flags.
  always_comb begin
    for (int i = 0; i < MAX_SPARE_ROWS; i++) begin
      row_exists[i] = i < MAX_ROWS && i < int'(entry.spare_rows);
      row_committed[i] = row_exists[i] && state.row_committed[i] && state.row_en[i];
      next_fixed_row_en[i] = load_verify ? row_exists[i] && state.row_en[i] : row_committed[i];
      next_free_rows[i] = row_exists[i] && !row_committed[i] && row_good[i];
    end
    for (int j = 0; j < MAX_SPARE_COLS; j++) begin
      col_exists[j] = j < MAX_COLS && j < int'(entry.spare_cols);
      col_committed[j] = col_exists[j] && state.col_committed[j] && state.col_en[j];
      next_fixed_col_en[j] = load_verify ? col_exists[j] && state.col_en[j] : col_committed[j];
      next_free_cols[j] = col_exists[j] && !col_committed[j] && col_good[j];
    end

    // the higher column supplies a bit that both fixed columns hold
    next_fixed_col_supply[1] = next_fixed_col_en[1];
    next_fixed_col_supply[0] = next_fixed_col_en[0] && !(next_fixed_col_en[1] && state.col_bit[1] == state.col_bit[0]);
    next_fixed_col_mask = '0;
    for (int b = 0; b < DATA_W; b++) begin
      for (int j = 0; j < MAX_SPARE_COLS; j++) begin
        if (next_fixed_col_en[j] && state.col_bit[j] == BIT_W'(unsigned'(b))) next_fixed_col_mask[b] = 1'b1;
      end
    end

    next_row_budget = '0;
    for (int i = 0; i < MAX_SPARE_ROWS; i++) next_row_budget += CNT_W'(next_free_rows[i]);
    next_col_budget = '0;
    for (int j = 0; j < MAX_SPARE_COLS; j++) next_col_budget += CNT_W'(next_free_cols[j]);
  end

  // LINE FORMAT
  // Stage 1 ORs the address shifted right under shift_mask with the address shifted left by the
  // segment bits under raise_mask, which keeps its depth at one shifter. With col_high the right shift
  // brings down only the top column bits, and the row bits move up past them.
  always_comb begin
    next_line_mask = ~({ROW_W{1'b1}} << line_bits_of(entry));
    next_seg_mask  = ~({ROW_W{1'b1}} << entry.row_seg_bits);
    if (entry.col_high) begin
      next_line_shift = entry.addr_bits - SHIFT_W'(entry.row_seg_bits);
      next_shift_mask = next_seg_mask;
      next_raise_mask = next_line_mask;
    end else begin
      next_line_shift = SHIFT_W'(entry.col_bits) - SHIFT_W'(entry.row_seg_bits);
      next_shift_mask = next_line_mask;
      next_raise_mask = '0;
    end
  end

  // HALL TABLE
  // Entry m is set when the committed rows in m can each get a distinct free row of higher index. That
  // holds when, for every t, the members of m at t or above do not outnumber the free rows above t.
  always_comb begin
    for (int set = 0; set < HALL_SETS; set++) begin
      next_hall_ok[set] = 1'b1;
      for (int t = 0; t < MAX_SPARE_ROWS; t++) begin
        logic [MAX_SPARE_ROWS-1:0] members;
        int need;
        int have;
        members = MAX_SPARE_ROWS'(unsigned'(set));
        need = 0;
        have = 0;
        for (int i = t; i < MAX_SPARE_ROWS; i++) need += int'(members[i]);
        for (int i = t + 1; i < MAX_SPARE_ROWS; i++) have += int'(next_free_rows[i]);
        if (need > have) next_hall_ok[set] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      armed <= 1'b0;
      verify_mode <= 1'b0;
      line_shift <= '0;
      shift_mask <= '0;
      raise_mask <= '0;
      seg_bits <= '0;
      fixed_row_en <= '0;
      fixed_row_addr <= '0;
      fixed_col_supply <= '0;
      fixed_col_bit <= '0;
      fixed_col_mask <= '0;
      free_rows <= '0;
      free_cols <= '0;
      row_budget <= '0;
      col_budget <= '0;
      hall_ok <= '0;
    end else if (load) begin
      armed <= 1'b1;
      verify_mode <= load_verify;
      line_shift <= next_line_shift;
      shift_mask <= next_shift_mask;
      raise_mask <= next_raise_mask;
      seg_bits <= entry.row_seg_bits;
      fixed_row_en <= next_fixed_row_en;
      fixed_row_addr <= state.row_addr;
      fixed_col_supply <= next_fixed_col_supply;
      fixed_col_bit <= state.col_bit;
      fixed_col_mask <= next_fixed_col_mask;
      free_rows <= next_free_rows;
      free_cols <= next_free_cols;
      row_budget <= next_row_budget;
      col_budget <= next_col_budget;
      hall_ok <= next_hall_ok;
    end else if (finish) begin
      armed <= 1'b0;
    end
  end

  // STAGE 1
  // A word in the load or finish cycle is dropped, and so is a word that is still in stage 1 when
  // load clears the sub-analyzers. The checker flags both.
  assign word_accept = word_valid && armed && !load && !finish;

  tj_bira_stage1 stage1 (
      .clk             (clk),
      .rst_n           (rst_n),
      .line_shift      (line_shift),
      .shift_mask      (shift_mask),
      .raise_mask      (raise_mask),
      .seg_bits        (seg_bits),
      .fixed_row_en    (fixed_row_en),
      .fixed_row_addr  (fixed_row_addr),
      .fixed_col_supply(fixed_col_supply),
      .fixed_col_bit   (fixed_col_bit),
      .fixed_col_mask  (fixed_col_mask),
      .word_accept     (word_accept),
      .word_addr       (word_addr),
      .word_vec        (word_vec),
      .s1_valid        (s1_valid),
      .s1_row          (s1_row),
      .s1_row_hit      (s1_row_hit),
      .s1_row_index    (s1_row_index),
      .s1_col_hit      (s1_col_hit),
      .s1_count        (s1_count),
      .s1_first        (s1_first)
  );

  // STAGE 2
  assign analyze = s1_valid && !verify_mode;

  for (genvar s = 0; s < STRINGS; s++) begin : g_sub
    tj_bira_sub #(
        .MAX_ROWS(MAX_ROWS),
        .MAX_COLS(MAX_COLS),
        .ORDER   (ORDERS[s])
    ) sub (
        .clk              (clk),
        .rst_n            (rst_n),
        .clear            (load),
        .enable           (analyze),
        .row_budget       (row_budget),
        .col_budget       (col_budget),
        .col_replace_free (free_cols[MAX_SPARE_COLS-1]),
        .col_replace_bit  (fixed_col_bit[0]),
        .hall_ok          (hall_ok),
        .s1_row           (s1_row),
        .s1_row_hit       (s1_row_hit),
        .s1_row_index     (s1_row_index),
        .s1_col_hit       (s1_col_hit),
        .s1_count         (s1_count),
        .s1_first         (s1_first),
        .failed           (failed[s]),
        .rows_used        (rows_used[s]),
        .row_addr         (row_addr[s]),
        .row_replace      (row_replace[s]),
        .row_replace_index(row_replace_index[s]),
        .cols_used        (cols_used[s]),
        .col_bit          (col_bit[s]),
        .col_replace      (col_replace[s])
    );
  end

  // VERIFY CLASSIFICATION
  always_ff @(posedge clk) begin
    if (!rst_n || (load && load_verify)) begin
      suspect_rows <= '0;
      suspect_cols <= '0;
      uncovered <= 1'b0;
    end else if (s1_valid && verify_mode) begin
      suspect_cols <= suspect_cols | s1_col_hit;
      if (s1_count != '0) begin
        if (s1_row_hit) suspect_rows[s1_row_index] <= 1'b1;
        else uncovered <= 1'b1;
      end
    end
  end

  // RESULT
  tj_bira_pick #(
      .MAX_ROWS(MAX_ROWS),
      .MAX_COLS(MAX_COLS),
      .STRINGS (STRINGS),
      .LATENCY (BIRA_RESULT_LAT)
  ) pick (
      .clk              (clk),
      .rst_n            (rst_n),
      .finish           (finish),
      .free_rows        (free_rows),
      .free_cols        (free_cols),
      .failed           (failed),
      .rows_used        (rows_used),
      .row_addr         (row_addr),
      .row_replace      (row_replace),
      .row_replace_index(row_replace_index),
      .cols_used        (cols_used),
      .col_bit          (col_bit),
      .col_replace      (col_replace),
      .result_valid     (lane.result_valid),
      .repairable       (lane.repairable),
      .repair           (lane.repair)
  );

  assign lane.all_failed = &failed;
  assign lane.suspect_rows = suspect_rows;
  assign lane.suspect_cols = suspect_cols;
  assign lane.uncovered = uncovered;

  // STRING SET
  // Every ordering of MAX_ROWS R and MAX_COLS C, ascending as binary numbers with C = 1 and the
  // first decision in the MSB (RRRRCC is string 0).
  function automatic int string_count();
    int count;
    count = 0;
    for (int code = 0; code < 2 ** LENGTH; code++) begin
      if ($countones(code) == MAX_COLS) count++;
    end
    return count;
  endfunction

  function automatic logic [STRINGS-1:0][LENGTH-1:0] string_table();
    logic [STRINGS-1:0][LENGTH-1:0] orders;
    int next;
    orders = '0;
    next   = 0;
    for (int code = 0; code < 2 ** LENGTH; code++) begin
      if ($countones(code) == MAX_COLS) begin
        orders[next] = LENGTH'(unsigned'(code));
        next++;
      end
    end
    return orders;
  endfunction

endmodule
