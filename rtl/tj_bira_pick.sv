// Winner selection among the sub-analyzers and assignment of its spares to physical spares.
module tj_bira_pick
  import tj_pkg::*;
#(
    parameter int MAX_ROWS = 4,
    parameter int MAX_COLS = 2,
    parameter int STRINGS = 15,
    parameter int LATENCY = 3,  // finish to result_valid, fixed by the stages below
    localparam int ROW_IDX_W = $clog2(MAX_SPARE_ROWS),
    localparam int ROW_CNT_W = $clog2(MAX_ROWS + MAX_COLS + 1),  // one width for every spare count
    localparam int COL_CNT_W = ROW_CNT_W
) (
    input logic clk,
    input logic rst_n,
    input logic finish,

    // CONFIGURATION HELD SINCE LOAD
    input logic [MAX_SPARE_ROWS-1:0] free_rows,
    input logic [MAX_SPARE_COLS-1:0] free_cols,

    // SUB-ANALYZER STATE
    input logic [STRINGS-1:0] failed,
    input logic [STRINGS-1:0][ROW_CNT_W-1:0] rows_used,
    input logic [STRINGS-1:0][MAX_ROWS-1:0][ROW_W-1:0] row_addr,
    input logic [STRINGS-1:0][MAX_ROWS-1:0] row_replace,
    input logic [STRINGS-1:0][MAX_ROWS-1:0][ROW_IDX_W-1:0] row_replace_index,
    input logic [STRINGS-1:0][COL_CNT_W-1:0] cols_used,
    input logic [STRINGS-1:0][MAX_COLS-1:0][BIT_W-1:0] col_bit,
    input logic [STRINGS-1:0][MAX_COLS-1:0] col_replace,

    // RESULT
    output logic result_valid,
    output logic repairable,
    output repair_state_t repair
);

  localparam int INDEX_W = $clog2(STRINGS);
  localparam int LEAVES = 2 ** INDEX_W;
  localparam int LEVELS = INDEX_W;

  typedef struct packed {
    logic dead;
    logic [ROW_CNT_W-1:0] spares;
    logic [INDEX_W-1:0] index;
  } rank_t;

  rank_t node[LEVELS+1][LEAVES];

  if (LATENCY != 3) begin : g_latency_check
    $error("tj_bira_pick has three stages from finish to result_valid");
  end

  logic finish_seen;
  logic winner_valid;
  logic winner_alive;
  logic [INDEX_W-1:0] winner;

  logic [ROW_CNT_W-1:0] win_rows_used;
  logic [MAX_ROWS-1:0][ROW_W-1:0] win_row_addr;
  logic [MAX_ROWS-1:0] win_row_replace;
  logic [MAX_ROWS-1:0][ROW_IDX_W-1:0] win_row_replace_index;
  logic [COL_CNT_W-1:0] win_cols_used;
  logic [MAX_COLS-1:0][BIT_W-1:0] win_col_bit;
  logic [MAX_COLS-1:0] win_col_replace;

  logic [MAX_SPARE_ROWS-1:0] rows_taken;
  logic [MAX_SPARE_COLS-1:0] cols_taken;
  logic row_found;
  logic col_found;
  repair_state_t assigned;

  // COMPARISON TREE
  // Ties keep the left entry, so the lowest string number wins among equals.
  always_comb begin
    node = '{default: '0};
    for (int leaf = 0; leaf < LEAVES; leaf++) begin
      node[0][leaf].dead  = 1'b1;
      node[0][leaf].index = INDEX_W'(unsigned'(leaf));
      if (leaf < STRINGS) begin
        node[0][leaf].dead   = failed[leaf];
        node[0][leaf].spares = rows_used[leaf] + cols_used[leaf];
      end
    end
    for (int level = 1; level <= LEVELS; level++) begin
      for (int pair = 0; pair < (LEAVES >> level); pair++) begin
        if ({node[level-1][2*pair+1].dead, node[level-1][2*pair+1].spares} <
            {node[level-1][2*pair].dead, node[level-1][2*pair].spares}) begin
          node[level][pair] = node[level-1][2*pair+1];
        end else begin
          node[level][pair] = node[level-1][2*pair];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      finish_seen  <= 1'b0;
      winner_valid <= 1'b0;
      result_valid <= 1'b0;
    end else begin
      finish_seen  <= finish;
      winner_valid <= finish_seen;
      result_valid <= winner_valid;
    end
  end

  always_ff @(posedge clk) begin
    winner_alive <= !node[LEVELS][0].dead;
    winner <= node[LEVELS][0].index;
  end

  // WINNER STATE
  always_comb begin
    win_rows_used = rows_used[0];
    win_row_addr = row_addr[0];
    win_row_replace = row_replace[0];
    win_row_replace_index = row_replace_index[0];
    win_cols_used = cols_used[0];
    win_col_bit = col_bit[0];
    win_col_replace = col_replace[0];
    for (int s = 1; s < STRINGS; s++) begin
      if (winner == INDEX_W'(unsigned'(s))) begin
        win_rows_used = rows_used[s];
        win_row_addr = row_addr[s];
        win_row_replace = row_replace[s];
        win_row_replace_index = row_replace_index[s];
        win_cols_used = cols_used[s];
        win_col_bit = col_bit[s];
        win_col_replace = col_replace[s];
      end
    end
  end

  // SPARE ASSIGNMENT
  // Replacement rows go first, highest committed index first, each to the lowest free row above the
  // row it replaces. Normal rows then take the remaining free rows in allocation order.
  always_comb begin
    assigned   = '0;
    rows_taken = '0;
    cols_taken = '0;
    row_found  = 1'b0;
    col_found  = 1'b0;

    for (int committed = MAX_SPARE_ROWS - 1; committed >= 0; committed--) begin
      for (int slot = 0; slot < MAX_ROWS; slot++) begin
        if (ROW_CNT_W'(unsigned'(slot)) < win_rows_used && win_row_replace[slot] &&
            win_row_replace_index[slot] == ROW_IDX_W'(unsigned'(committed))) begin
          row_found = 1'b0;
          for (int i = committed + 1; i < MAX_SPARE_ROWS; i++) begin
            if (!row_found && free_rows[i] && !rows_taken[i]) begin
              row_found = 1'b1;
              rows_taken[i] = 1'b1;
              assigned.row_en[i] = 1'b1;
              assigned.row_addr[i] = win_row_addr[slot];
            end
          end
        end
      end
    end

    for (int slot = 0; slot < MAX_ROWS; slot++) begin
      if (ROW_CNT_W'(unsigned'(slot)) < win_rows_used && !win_row_replace[slot]) begin
        row_found = 1'b0;
        for (int i = 0; i < MAX_SPARE_ROWS; i++) begin
          if (!row_found && free_rows[i] && !rows_taken[i]) begin
            row_found = 1'b1;
            rows_taken[i] = 1'b1;
            assigned.row_en[i] = 1'b1;
            assigned.row_addr[i] = win_row_addr[slot];
          end
        end
      end
    end

    for (int slot = 0; slot < MAX_COLS; slot++) begin
      if (COL_CNT_W'(unsigned'(slot)) < win_cols_used && win_col_replace[slot]) begin
        cols_taken[MAX_SPARE_COLS-1] = 1'b1;
        assigned.col_en[MAX_SPARE_COLS-1] = 1'b1;
        assigned.col_bit[MAX_SPARE_COLS-1] = win_col_bit[slot];
      end
    end
    for (int slot = 0; slot < MAX_COLS; slot++) begin
      if (COL_CNT_W'(unsigned'(slot)) < win_cols_used && !win_col_replace[slot]) begin
        col_found = 1'b0;
        for (int j = 0; j < MAX_SPARE_COLS; j++) begin
          if (!col_found && free_cols[j] && !cols_taken[j]) begin
            col_found = 1'b1;
            cols_taken[j] = 1'b1;
            assigned.col_en[j] = 1'b1;
            assigned.col_bit[j] = win_col_bit[slot];
          end
        end
      end
    end
  end

  // RESULT REGISTER
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      repairable <= 1'b0;
      repair <= '0;
    end else if (winner_valid) begin
      repairable <= winner_alive;
      repair <= winner_alive ? assigned : '0;
    end
  end

endmodule
