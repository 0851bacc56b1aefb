// ONE SUB-ANALYZER
class tj_sub_analyzer;
  int number;
  int order;  // ordering string, first decision in the most significant bit, C = 1
  int length;
  bit failed;
  int p;
  bit row_valid[MAX_SPARE_ROWS];
  int row_addr[MAX_SPARE_ROWS];
  bit row_repl[MAX_SPARE_ROWS];
  int row_repl_of[MAX_SPARE_ROWS];  // committed row index it replaces
  bit col_valid[MAX_SPARE_COLS];
  int col_bit[MAX_SPARE_COLS];
  bit col_repl[MAX_SPARE_COLS];

  function new(int number, int order, int length);
    this.number = number;
    this.order = order;
    this.length = length;
    reset();
  endfunction

  function void reset();
    failed = 0;
    p = 0;
    foreach (row_valid[i]) begin
      row_valid[i] = 0;
      row_addr[i] = 0;
      row_repl[i] = 0;
      row_repl_of[i] = 0;
    end
    foreach (col_valid[j]) begin
      col_valid[j] = 0;
      col_bit[j] = 0;
      col_repl[j] = 0;
    end
  endfunction

  function bit decision_is_col();
    return order[length-1-p];
  endfunction

  function string text();
    string s = "";
    for (int k = 0; k < length; k++) s = {s, order[length-1-k] ? "C" : "R"};
    return s;
  endfunction

  function int rows_used();
    int n = 0;
    foreach (row_valid[i]) n += row_valid[i];
    return n;
  endfunction

  function int cols_used();
    int n = 0;
    foreach (col_valid[j]) n += col_valid[j];
    return n;
  endfunction

  function bit has_row(int r);
    foreach (row_valid[i]) if (row_valid[i] && row_addr[i] == r) return 1;
    return 0;
  endfunction

  function void add_row(int r, bit repl, int repl_of);
    foreach (row_valid[i])
      if (!row_valid[i]) begin
        row_valid[i] = 1;
        row_addr[i] = r;
        row_repl[i] = repl;
        row_repl_of[i] = repl_of;
        return;
      end
    $fatal(1, "sub-analyzer %0d has no free row slot", number);
  endfunction

  function void add_col(int b, bit repl);
    foreach (col_valid[j])
      if (!col_valid[j]) begin
        col_valid[j] = 1;
        col_bit[j] = b;
        col_repl[j] = repl;
        return;
      end
    $fatal(1, "sub-analyzer %0d has no free column slot", number);
  endfunction
endclass

// WORD-LEVEL REDUNDANCY ANALYZER OF ONE LANE
class tj_bira_model;
  int max_rows;
  int max_cols;
  tj_sub_analyzer sub[$];

  // loaded case
  type_entry_t entry;
  bit [DATA_W-1:0] width_mask;
  int spare_rows;
  int spare_cols;
  bit committed_row[MAX_SPARE_ROWS];
  int committed_row_addr[MAX_SPARE_ROWS];  // line
  bit committed_col[MAX_SPARE_COLS];
  int committed_col_bit[MAX_SPARE_COLS];
  bit free_row[MAX_SPARE_ROWS];
  bit free_col[MAX_SPARE_COLS];
  int row_budget;
  int col_budget;
  int words;  // failing words seen since load

  // verify classification
  repair_state_t active;
  bit [MAX_SPARE_ROWS-1:0] suspect_rows;
  bit [MAX_SPARE_COLS-1:0] suspect_cols;
  bit uncovered;

  // Strings hold max_rows R and max_cols C, numbered in ascending order of their value.
  function new(int max_rows = MAX_SPARE_ROWS, int max_cols = MAX_SPARE_COLS);
    int length = max_rows + max_cols;
    this.max_rows = max_rows;
    this.max_cols = max_cols;
    for (int order = 0; order < (1 << length); order++)
      if ($countones(order) == max_cols) begin
        tj_sub_analyzer s = new(sub.size(), order, length);
        sub.push_back(s);
      end
  endfunction

  // LOAD
  function void load(type_entry_t e, bit [3:0] row_good, bit [1:0] col_good, repair_state_t st);
    entry = e;
    width_mask = width_mask_of(e);
    spare_rows = int'(e.spare_rows);
    spare_cols = int'(e.spare_cols);
    row_budget = 0;
    col_budget = 0;
    words = 0;
    for (int i = 0; i < MAX_SPARE_ROWS; i++) begin
      committed_row[i] = i < spare_rows && st.row_committed[i] && st.row_en[i];
      committed_row_addr[i] = int'(st.row_addr[i]);
      free_row[i] = i < spare_rows && !committed_row[i] && row_good[i];
      row_budget += free_row[i];
    end
    for (int j = 0; j < MAX_SPARE_COLS; j++) begin
      committed_col[j] = j < spare_cols && st.col_committed[j] && st.col_en[j];
      committed_col_bit[j] = int'(st.col_bit[j]);
      free_col[j] = j < spare_cols && !committed_col[j] && col_good[j];
      col_budget += free_col[j];
    end
    foreach (sub[n]) sub[n].reset();
  endfunction

  // ANALYSIS
  // Rows and spare rows below are lines and elements, which are port rows and spare rows for a
  // type without row segments.
  function void word(bit [12:0] addr, bit [143:0] vec);
    int r = line_of(entry, int'(addr));
    bit [DATA_W-1:0] fail = vec & width_mask;
    if (fail == '0) return;
    words++;
    foreach (sub[n]) if (!sub[n].failed) step(sub[n], r, fail);
  endfunction

  // Highest-index committed row on row r, or -1.
  protected function int committed_row_at(int r);
    for (int i = spare_rows - 1; i >= 0; i--) if (committed_row[i] && committed_row_addr[i] == r) return i;
    return -1;
  endfunction

  // A replacement row for committed row c needs a free spare row above c, for it and for every
  // earlier replacement of c or of a row above c.
  protected function bit replacement_fits(tj_sub_analyzer s, int c);
    for (int t = 0; t < MAX_SPARE_ROWS; t++) begin
      int need = c >= t;
      int have = 0;
      foreach (s.row_valid[i]) if (s.row_valid[i] && s.row_repl[i] && s.row_repl_of[i] >= t) need++;
      for (int i = t + 1; i < MAX_SPARE_ROWS; i++) have += free_row[i];
      if (need > have) return 0;
    end
    return 1;
  endfunction

  protected function void row_option(tj_sub_analyzer s, int r, int c);
    if (s.rows_used() < row_budget && replacement_fits(s, c)) s.add_row(r, 1, c);
    else s.failed = 1;
  endfunction

  protected function void normal_row(tj_sub_analyzer s, int r);
    if (s.rows_used() < row_budget) s.add_row(r, 0, 0);
    else s.failed = 1;
  endfunction

  protected function void take_columns(tj_sub_analyzer s, bit [DATA_W-1:0] bits);
    for (int b = 0; b < DATA_W; b++) if (bits[b]) s.add_col(b, 0);
  endfunction

  protected function void step(tj_sub_analyzer s, int r, bit [DATA_W-1:0] fail);
    bit [DATA_W-1:0] rest = fail;
    bit [DATA_W-1:0] open;
    int k;
    int cr;
    int c;

    // committed columns
    if (committed_col[1] && fail[committed_col_bit[1]]) begin
      s.failed = 1;
      return;
    end
    if (committed_col[0] && fail[committed_col_bit[0]]) begin
      bit held = 0;
      foreach (s.col_valid[j]) held |= s.col_valid[j] && s.col_repl[j] && s.col_bit[j] == committed_col_bit[0];
      if (!held) begin
        if (free_col[1] && s.cols_used() < col_budget) s.add_col(committed_col_bit[0], 1);
        else begin
          s.failed = 1;
          return;
        end
      end
    end
    foreach (committed_col[j]) if (committed_col[j]) rest[committed_col_bit[j]] = 1'b0;
    if (rest == '0) return;

    // covered by allocated spares
    if (s.has_row(r)) return;
    open = rest;
    foreach (s.col_valid[j]) if (s.col_valid[j]) open[s.col_bit[j]] = 1'b0;
    if (open == '0) return;
    k = $countones(open);
    cr = col_budget - s.cols_used();

    // decision
    c = committed_row_at(r);
    if (k > cr) begin
      if (c >= 0) row_option(s, r, c);
      else normal_row(s, r);
      return;
    end
    if (s.p >= s.length) begin
      s.failed = 1;
      return;
    end
    if (s.decision_is_col()) take_columns(s, open);
    else if (c >= 0) row_option(s, r, c);
    else normal_row(s, r);
    s.p++;
  endfunction

  function bit all_failed();
    foreach (sub[n]) if (!sub[n].failed) return 0;
    return 1;
  endfunction

  // Survivor with the fewest new spares, lowest number among equals, or -1.
  function int winner();
    int best = -1;
    int best_count = 0;
    foreach (sub[n])
      if (!sub[n].failed) begin
        int count = sub[n].rows_used() + sub[n].cols_used();
        if (best < 0 || count < best_count) begin
          best = n;
          best_count = count;
        end
      end
    return best;
  endfunction

  // RESULT
  function void finish(output bit repairable, output repair_state_t repair);
    int w = winner();
    bit taken_row[MAX_SPARE_ROWS];
    bit taken_col[MAX_SPARE_COLS];
    tj_sub_analyzer s;

    repair = '0;
    repairable = w >= 0;
    if (!repairable) return;
    s = sub[w];
    foreach (taken_row[i]) taken_row[i] = 0;
    foreach (taken_col[j]) taken_col[j] = 0;

    // replacement rows, highest committed index first
    for (int c = MAX_SPARE_ROWS - 1; c >= 0; c--)
      foreach (s.row_valid[n])
        if (s.row_valid[n] && s.row_repl[n] && s.row_repl_of[n] == c) begin
          int target = -1;
          for (int i = c + 1; i < MAX_SPARE_ROWS && target < 0; i++) if (free_row[i] && !taken_row[i]) target = i;
          if (target < 0) $fatal(1, "analyzer model: no spare row above committed row %0d", c);
          assign_row(repair, target, s.row_addr[n]);
          taken_row[target] = 1;
        end

    // normal rows in allocation order
    foreach (s.row_valid[n])
      if (s.row_valid[n] && !s.row_repl[n]) begin
        int target = -1;
        for (int i = 0; i < MAX_SPARE_ROWS && target < 0; i++) if (free_row[i] && !taken_row[i]) target = i;
        if (target < 0) $fatal(1, "analyzer model: no free spare row");
        assign_row(repair, target, s.row_addr[n]);
        taken_row[target] = 1;
      end

    // columns
    foreach (s.col_valid[n])
      if (s.col_valid[n] && s.col_repl[n]) begin
        assign_col(repair, 1, s.col_bit[n]);
        taken_col[1] = 1;
      end
    foreach (s.col_valid[n])
      if (s.col_valid[n] && !s.col_repl[n]) begin
        int target = -1;
        for (int j = 0; j < MAX_SPARE_COLS && target < 0; j++) if (free_col[j] && !taken_col[j]) target = j;
        if (target < 0) $fatal(1, "analyzer model: no free spare column");
        assign_col(repair, target, s.col_bit[n]);
        taken_col[target] = 1;
      end
  endfunction

  protected function void assign_row(ref repair_state_t repair, input int i, int r);
    repair.row_en[i] = 1'b1;
    repair.row_addr[i] = ROW_W'(r);
  endfunction

  protected function void assign_col(ref repair_state_t repair, input int j, int b);
    repair.col_en[j] = 1'b1;
    repair.col_bit[j] = BIT_W'(b);
  endfunction

  // VERIFY CLASSIFICATION
  function void load_verify(type_entry_t e, repair_state_t active);
    entry = e;
    width_mask = width_mask_of(e);
    spare_rows = int'(e.spare_rows);
    spare_cols = int'(e.spare_cols);
    this.active = state_clean(e, active);
    suspect_rows = '0;
    suspect_cols = '0;
    uncovered = 0;
  endfunction

  function void verify_word(bit [12:0] addr, bit [143:0] vec);
    int r = line_of(entry, int'(addr));
    int row_spare = -1;
    bit [DATA_W-1:0] fail = vec & width_mask;

    for (int i = spare_rows - 1; i >= 0 && row_spare < 0; i--)
      if (active.row_en[i] && int'(active.row_addr[i]) == r) row_spare = i;
    for (int b = 0; b < DATA_W; b++) begin
      int col_spare = -1;
      if (!fail[b]) continue;
      for (int j = spare_cols - 1; j >= 0 && col_spare < 0; j--)
        if (active.col_en[j] && int'(active.col_bit[j]) == b) col_spare = j;
      if (col_spare >= 0) suspect_cols[col_spare] = 1'b1;
      else if (row_spare >= 0) suspect_rows[row_spare] = 1'b1;
      else uncovered = 1'b1;
    end
  endfunction

  function void suspects(output bit [3:0] rows, output bit [1:0] cols, output bit uncovered);
    rows = suspect_rows;
    cols = suspect_cols;
    uncovered = this.uncovered;
  endfunction

  function void print_state(string prefix = "");
    foreach (sub[n]) begin
      string slots = "";
      foreach (sub[n].row_valid[i])
        if (sub[n].row_valid[i])
          slots = {slots, $sformatf(" R%0d%s", sub[n].row_addr[i], sub[n].row_repl[i] ? $sformatf("/%0d", sub[n].row_repl_of[i]) : "")};
      foreach (sub[n].col_valid[j])
        if (sub[n].col_valid[j]) slots = {slots, $sformatf(" C%0d%s", sub[n].col_bit[j], sub[n].col_repl[j] ? "/r" : "")};
      $display("%s%2d %s p=%0d %s%s", prefix, n, sub[n].text(), sub[n].p, sub[n].failed ? "failed" : "alive ", slots);
    end
  endfunction
endclass
