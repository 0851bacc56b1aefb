// Analyzer soundness harness on an 8 x 8 array with two spare rows and one spare column.
module fv_bira
  import tj_pkg::*;
#(
    localparam int ROWS = 8,
    localparam int ROW_BITS = 3,
    localparam int WIDTH = 8,
    localparam int WIDTH_BITS = 3,
    localparam int SPARE_ROWS = 2,
    localparam int SPARE_COLS = 1,
    localparam int RESULT_LAT = 3,  // finish to result_valid
    localparam int STATE_LAG = 2  // word on the lane to all_failed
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
    input logic [ WIDTH-1:0] word_bits,
    input logic              finish,

    // ANY PLACEMENT OF THE FREE SPARES, for the checks that hold for every placement
    input logic [SPARE_ROWS-1:0][  ROW_BITS:0] probe_rows,  // address, or ROWS for unused
    input logic [SPARE_COLS-1:0][WIDTH_BITS:0] probe_cols,  // bit, or WIDTH for unused

    // CHECKS EVALUATED
    output logic check_result,  // result compared with the exhaustive check
    output logic check_repairable,  // repair checked for cover and spare use
    output logic check_must_repair,  // a must-repair row seen at a repairable result
    output logic check_exit  // all_failed compared in an armed cycle
);

  typedef logic [ROWS-1:0][WIDTH-1:0] fail_map_t;

  typedef struct packed {
    logic [SPARE_ROWS-1:0] row_en;
    logic [SPARE_ROWS-1:0][ROW_BITS-1:0] row_addr;
    logic [SPARE_COLS-1:0] col_en;
    logic [SPARE_COLS-1:0][WIDTH_BITS-1:0] col_bit;
  } spares_t;

  localparam int CHOICES = ROWS + 1;  // a spare at one of the addresses, or unused

  // LANE
  tj_bira_if lane ();

  assign lane.load = load;
  assign lane.load_verify = load_verify;
  assign lane.entry = entry;
  assign lane.row_good = row_good;
  assign lane.col_good = col_good;
  assign lane.state = state;
  assign lane.word_valid = word_valid;
  assign lane.word_addr = word_addr;
  assign lane.word_vec = DATA_W'(word_bits);
  assign lane.finish = finish;

  tj_bira #(
      .MAX_ROWS(SPARE_ROWS),
      .MAX_COLS(SPARE_COLS)
  ) dut (
      .clk  (clk),
      .rst_n(rst_n),
      .lane (lane)
  );

  // SPARES AT LOAD
  logic armed;
  logic verifying;  // loaded with load_verify: classify only
  logic [2:0] col_bits;
  logic col_high;
  logic [1:0] seg_bits;
  spares_t fixed;
  spares_t active;  // every enabled spare, for classification
  spares_t load_active;
  logic [SPARE_ROWS-1:0] free_rows;
  logic [SPARE_COLS-1:0] free_cols;
  spares_t load_fixed;
  logic [SPARE_ROWS-1:0] load_free_rows;
  logic [SPARE_COLS-1:0] load_free_cols;

  always_comb begin
    for (int i = 0; i < SPARE_ROWS; i++) begin
      load_fixed.row_en[i] = i < int'(entry.spare_rows) && state.row_en[i] && state.row_committed[i];
      load_fixed.row_addr[i] = state.row_addr[i][ROW_BITS-1:0];
      load_free_rows[i] = i < int'(entry.spare_rows) && row_good[i] && !load_fixed.row_en[i];
      load_active.row_en[i] = i < int'(entry.spare_rows) && state.row_en[i];
      load_active.row_addr[i] = load_fixed.row_addr[i];
    end
    for (int j = 0; j < SPARE_COLS; j++) begin
      load_fixed.col_en[j] = j < int'(entry.spare_cols) && state.col_en[j] && state.col_committed[j];
      load_fixed.col_bit[j] = state.col_bit[j][WIDTH_BITS-1:0];
      load_free_cols[j] = j < int'(entry.spare_cols) && col_good[j] && !load_fixed.col_en[j];
      load_active.col_en[j] = j < int'(entry.spare_cols) && state.col_en[j];
      load_active.col_bit[j] = load_fixed.col_bit[j];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      armed <= 1'b0;
      verifying <= 1'b0;
      col_bits <= '0;
      col_high <= 1'b0;
      seg_bits <= '0;
      fixed <= '0;
      active <= '0;
      free_rows <= '0;
      free_cols <= '0;
    end else if (load) begin
      armed <= 1'b1;
      verifying <= load_verify;
      col_bits <= entry.col_bits;
      col_high <= entry.col_high;
      seg_bits <= entry.row_seg_bits;
      fixed <= load_fixed;
      active <= load_active;
      free_rows <= load_free_rows;
      free_cols <= load_free_cols;
    end else if (finish) begin
      armed <= 1'b0;
    end
  end

  // FAIL MAP
  // The map has one row per line, the port row followed by the top seg_bits of the column field, so
  // with row segments a spare row element covers part of a port row. seen holds every word taken for
  // analysis before this cycle. lagged trails it by one cycle and is cleared one cycle after load, so
  // it lines up with all_failed.
  logic word_taken;
  logic [ROW_BITS-1:0] word_row;
  fail_map_t seen;
  fail_map_t lagged;

  assign word_taken = word_valid && armed && !load && !finish;

  always_comb begin
    int port_bits;
    logic [ADDR_W-1:0] port_row;
    logic [ADDR_W-1:0] column;
    port_bits = ROW_BITS - int'(seg_bits);
    if (col_high) begin
      port_row = word_addr & ((ADDR_W'(1) << port_bits) - 1'b1);
      column   = word_addr >> port_bits;
    end else begin
      port_row = word_addr >> col_bits;
      column   = word_addr & ((ADDR_W'(1) << col_bits) - 1'b1);
    end
    word_row = ROW_BITS'((port_row << seg_bits) | (column >> (int'(col_bits) - int'(seg_bits))));
  end

  always_ff @(posedge clk) begin
    if (!rst_n || load) begin
      seen <= '0;
    end else if (word_taken && !verifying) begin
      seen[word_row] <= seen[word_row] | word_bits;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || load) begin
      lagged <= '0;
    end else begin
      lagged <= seen;
    end
  end

  // VERIFY CLASSIFICATION
  // Each bit goes to the highest enabled column holding it, else to the highest enabled row holding
  // the word's row, else it is uncovered. The stage register lines the sums up with the lane's lag.
  logic [MAX_SPARE_ROWS-1:0] word_rows;
  logic [MAX_SPARE_COLS-1:0] word_cols;
  logic word_uncovered;
  logic [MAX_SPARE_ROWS-1:0] staged_rows;
  logic [MAX_SPARE_COLS-1:0] staged_cols;
  logic staged_uncovered;
  logic [MAX_SPARE_ROWS-1:0] expected_rows;
  logic [MAX_SPARE_COLS-1:0] expected_cols;
  logic expected_uncovered;

  always_comb begin
    word_rows = '0;
    word_cols = '0;
    word_uncovered = 1'b0;
    for (int b = 0; b < WIDTH; b++) begin
      logic found;
      found = 1'b0;
      for (int j = SPARE_COLS - 1; j >= 0; j--) begin
        if (!found && active.col_en[j] && int'(active.col_bit[j]) == b) begin
          found = 1'b1;
          if (word_bits[b]) word_cols[j] = 1'b1;
        end
      end
      for (int i = SPARE_ROWS - 1; i >= 0; i--) begin
        if (!found && active.row_en[i] && active.row_addr[i] == word_row) begin
          found = 1'b1;
          if (word_bits[b]) word_rows[i] = 1'b1;
        end
      end
      if (!found && word_bits[b]) word_uncovered = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || load) begin
      staged_rows <= '0;
      staged_cols <= '0;
      staged_uncovered <= 1'b0;
    end else if (word_taken && verifying) begin
      staged_rows <= word_rows;
      staged_cols <= word_cols;
      staged_uncovered <= word_uncovered;
    end else begin
      staged_rows <= '0;
      staged_cols <= '0;
      staged_uncovered <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || (load && load_verify)) begin
      expected_rows <= '0;
      expected_cols <= '0;
      expected_uncovered <= 1'b0;
    end else begin
      expected_rows <= expected_rows | staged_rows;
      expected_cols <= expected_cols | staged_cols;
      expected_uncovered <= expected_uncovered | staged_uncovered;
    end
  end

  // SUPPLIED BY A NEW SPARE
  // A cell goes to the highest column holding its bit, else to the highest row holding its address,
  // and counts as covered only when that spare is a new one.
  function automatic logic covers(fail_map_t fails, spares_t old_spares, spares_t new_spares);
    logic all_covered;
    all_covered = 1'b1;
    for (int r = 0; r < ROWS; r++) begin
      for (int b = 0; b < WIDTH; b++) begin
        logic found;
        logic by_new;
        found  = 1'b0;
        by_new = 1'b0;

        for (int j = SPARE_COLS - 1; j >= 0; j--) begin
          if (!found && new_spares.col_en[j] && int'(new_spares.col_bit[j]) == b) begin
            found  = 1'b1;
            by_new = 1'b1;
          end else if (!found && old_spares.col_en[j] && int'(old_spares.col_bit[j]) == b) begin
            found = 1'b1;
          end
        end

        for (int i = SPARE_ROWS - 1; i >= 0; i--) begin
          if (!found && new_spares.row_en[i] && int'(new_spares.row_addr[i]) == r) begin
            found  = 1'b1;
            by_new = 1'b1;
          end else if (!found && old_spares.row_en[i] && int'(old_spares.row_addr[i]) == r) begin
            found = 1'b1;
          end
        end

        if (fails[r][b] && !by_new) all_covered = 1'b0;
      end
    end
    return all_covered;
  endfunction

  // EXHAUSTIVE CHECK
  // Every placement of the free spares is tried, each spare at any address or unused, so no
  // ordering or must-repair rule of the analyzer is assumed. The cell rule above is applied a row
  // at a time. With one spare column a new column and a committed one never coexist, so a failing
  // bit under the committed column cannot be covered.
  logic [WIDTH-1:0] fixed_bits;
  logic [CHOICES-1:0][ROWS-1:0] needs_row;
  logic [CHOICES-1:0][ROWS-1:0] blocked;
  logic [CHOICES-1:0][CHOICES-1:0][ROWS-1:0] new_row_wins;
  logic [CHOICES-1:0][CHOICES-1:0][CHOICES-1:0] placement_covers;
  logic verdict;

  logic [WIDTH-1:0] active_bits;

  always_comb begin
    fixed_bits  = '0;
    active_bits = '0;
    for (int j = 0; j < SPARE_COLS; j++) begin
      if (fixed.col_en[j]) fixed_bits[fixed.col_bit[j]] = 1'b1;
      if (active.col_en[j]) active_bits[active.col_bit[j]] = 1'b1;
    end
  end

  for (genvar col0 = 0; col0 < CHOICES; col0++) begin : g_column
    logic [WIDTH-1:0] new_bits;
    assign new_bits = free_cols[0] && col0 < WIDTH ? WIDTH'(1) << col0 : '0;
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      assign needs_row[col0][r] = |(lagged[r] & ~new_bits);
      assign blocked[col0][r]   = |(lagged[r] & fixed_bits & ~new_bits);
    end
  end

  for (genvar row0 = 0; row0 < CHOICES; row0++) begin : g_row0
    for (genvar row1 = 0; row1 < CHOICES; row1++) begin : g_row1
      for (genvar r = 0; r < ROWS; r++) begin : g_row
        logic new1;
        logic old1;
        logic new0;
        assign new1 = free_rows[1] && row1 == r;
        assign old1 = fixed.row_en[1] && int'(fixed.row_addr[1]) == r;
        assign new0 = free_rows[0] && row0 == r;
        assign new_row_wins[row0][row1][r] = new1 || (!old1 && new0);
      end
    end
  end

  for (genvar col0 = 0; col0 < CHOICES; col0++) begin : g_placement_col
    for (genvar row0 = 0; row0 < CHOICES; row0++) begin : g_placement_row0
      for (genvar row1 = 0; row1 < CHOICES; row1++) begin : g_placement_row1
        assign placement_covers[col0][row0][row1] = &(~needs_row[col0] | (new_row_wins[row0][row1] & ~blocked[col0]));
      end
    end
  end

  assign verdict = |placement_covers;

  // ANY PLACEMENT
  spares_t probe;
  logic probe_covers;

  always_comb begin
    for (int i = 0; i < SPARE_ROWS; i++) begin
      probe.row_en[i]   = free_rows[i] && probe_rows[i] < (ROW_BITS + 1)'(ROWS);
      probe.row_addr[i] = probe_rows[i][ROW_BITS-1:0];
    end
    for (int j = 0; j < SPARE_COLS; j++) begin
      probe.col_en[j]  = free_cols[j] && probe_cols[j] < (WIDTH_BITS + 1)'(WIDTH);
      probe.col_bit[j] = probe_cols[j][WIDTH_BITS-1:0];
    end
  end

  assign probe_covers = covers(lagged, fixed, probe);

  // RESULT VIEW
  spares_t returned;
  logic returned_covers;
  logic spares_free_only;
  logic spare_twice;
  logic within_array;
  logic [ROWS-1:0] must_repair;
  logic must_rows_taken;

  always_comb begin
    for (int i = 0; i < SPARE_ROWS; i++) begin
      returned.row_en[i]   = lane.repair.row_en[i];
      returned.row_addr[i] = lane.repair.row_addr[i][ROW_BITS-1:0];
    end
    for (int j = 0; j < SPARE_COLS; j++) begin
      returned.col_en[j]  = lane.repair.col_en[j];
      returned.col_bit[j] = lane.repair.col_bit[j][WIDTH_BITS-1:0];
    end

    spares_free_only = lane.repair.row_committed == '0 && lane.repair.col_committed == '0;
    spares_free_only &= lane.repair.row_en == MAX_SPARE_ROWS'(free_rows & lane.repair.row_en[SPARE_ROWS-1:0]);
    spares_free_only &= lane.repair.col_en == MAX_SPARE_COLS'(free_cols & lane.repair.col_en[SPARE_COLS-1:0]);

    spare_twice = 1'b0;
    for (int i = 0; i < SPARE_ROWS; i++) begin
      for (int k = i + 1; k < SPARE_ROWS; k++) begin
        if (returned.row_en[i] && returned.row_en[k] && returned.row_addr[i] == returned.row_addr[k])
          spare_twice = 1'b1;
      end
    end

    within_array = 1'b1;
    for (int i = 0; i < SPARE_ROWS; i++) begin
      if (lane.repair.row_en[i] && lane.repair.row_addr[i] >= ROW_W'(ROWS)) within_array = 1'b0;
    end
    for (int j = 0; j < SPARE_COLS; j++) begin
      if (lane.repair.col_en[j] && lane.repair.col_bit[j] >= BIT_W'(WIDTH)) within_array = 1'b0;
    end
  end

  assign returned_covers = covers(lagged, fixed, returned);

  // A row with more unblocked failing bits than free columns can only be repaired by a new row.
  always_comb begin
    must_rows_taken = 1'b1;
    for (int r = 0; r < ROWS; r++) begin
      logic [WIDTH-1:0] open_bits;
      logic row_taken;
      open_bits = lagged[r];
      for (int j = 0; j < SPARE_COLS; j++) begin
        if (fixed.col_en[j]) open_bits[fixed.col_bit[j]] = 1'b0;
      end
      must_repair[r] = $countones(open_bits) > $countones(free_cols);
      row_taken = 1'b0;
      for (int i = 0; i < SPARE_ROWS; i++) begin
        if (returned.row_en[i] && int'(returned.row_addr[i]) == r) row_taken = 1'b1;
      end
      if (must_repair[r] && !row_taken) must_rows_taken = 1'b0;
    end
  end

  // RESULT TIMING
  logic [RESULT_LAT:1] finish_late;
  logic started;  // one cycle out of reset
  logic last_repairable;
  repair_state_t last_repair;
  logic [STATE_LAG:1] exit_late;
  logic exit_at_finish;  // all_failed with the last word in, as seen at result_valid

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      finish_late <= '0;
      started <= 1'b0;
      last_repairable <= 1'b0;
      last_repair <= '0;
      exit_late <= '0;
    end else begin
      finish_late <= {finish_late[RESULT_LAT-1:1], finish};
      started <= 1'b1;
      last_repairable <= lane.repairable;
      last_repair <= lane.repair;
      exit_late <= {exit_late[STATE_LAG-1:1], lane.all_failed};
    end
  end

  assign exit_at_finish = exit_late[STATE_LAG];

  // CHECK COUNTS
  assign check_result = rst_n && lane.result_valid;
  assign check_repairable = check_result && lane.repairable;
  assign check_must_repair = check_repairable && |must_repair;
  assign check_exit = rst_n && armed;

  // INPUT RULES
  logic legal_entry;
  logic legal_state;
  logic legal_word;

  always_comb begin
    legal_entry = entry.col_bits >= 3'd2 && entry.col_bits <= 3'd4;
    legal_entry &= entry.row_seg_bits == 2'd0 || 3'(entry.row_seg_bits) <= entry.col_bits - 3'd2;
    legal_entry &= (entry.spare_rows & ~(3'd7 << entry.row_seg_bits)) == 3'd0;
    legal_entry &= entry.addr_bits == 4'(ROW_BITS) - 4'(entry.row_seg_bits) + 4'(entry.col_bits);
    legal_entry &= entry.width == 8'(WIDTH);
    legal_entry &= entry.spare_rows <= 3'(SPARE_ROWS) && entry.spare_cols <= 2'(SPARE_COLS);

    legal_state = 1'b1;
    for (int i = 0; i < MAX_SPARE_ROWS; i++) legal_state &= state.row_addr[i] < ROW_W'(ROWS);
    for (int j = 0; j < MAX_SPARE_COLS; j++) legal_state &= state.col_bit[j] < BIT_W'(WIDTH);

    legal_word = (word_addr >> (ROW_BITS - int'(seg_bits) + int'(col_bits))) == '0;
  end

  // HELPER INVARIANTS
  // Sub-analyzer state as the specification describes it (slots, string position, failed flag),
  // read through the hierarchy so that induction has something to hold on to. Sub-analyzer s runs
  // string s: RRC, RCR, CRR.
  localparam int STRINGS = 3;
  localparam logic [STRINGS-1:0][2:0] ORDERS = {3'b100, 3'b010, 3'b001};  // C = 1, first decision in the MSB

  logic [2**MAX_SPARE_ROWS-1:0] hall_expected;
  logic [ROWS-1:0] fixed_rows_at;
  logic [STRINGS-1:0] alive;
  logic [STRINGS-1:0][1:0] used_rows;
  logic [STRINGS-1:0][1:0] used_cols;
  logic [STRINGS-1:0][1:0] position;
  logic [STRINGS-1:0][MAX_SPARE_ROWS-1:0] replaced;
  logic [STRINGS-1:0][ROWS-1:0] slot_rows;  // rows held by valid row slots
  logic [STRINGS-1:0][WIDTH-1:0] slot_bits;  // bits held by valid column slots
  logic [STRINGS-1:0] slots_in_array;
  logic [STRINGS-1:0] slots_consistent;
  logic [STRINGS-1:0] slots_cover;
  logic [STRINGS-1:0] slots_within_probe;
  logic [STRINGS-1:0] decisions_counted;
  logic [ROWS-1:0] probe_rows_won;  // rows where a probe row wins over the committed rows

  for (genvar s = 0; s < STRINGS; s++) begin : g_state
    assign alive[s] = !dut.failed[s];
    assign used_rows[s] = dut.rows_used[s];
    assign used_cols[s] = dut.cols_used[s];
    assign position[s] = dut.g_sub[s].sub.position;
    assign replaced[s] = dut.g_sub[s].sub.replaced;
  end

  always_comb begin
    for (int set = 0; set < 2 ** MAX_SPARE_ROWS; set++) begin
      hall_expected[set] = 1'b1;
      for (int t = 0; t < MAX_SPARE_ROWS; t++) begin
        int need;
        int have;
        need = 0;
        have = 0;
        for (int i = t; i < MAX_SPARE_ROWS; i++) need += (set >> i) & 1;
        for (int i = t + 1; i < SPARE_ROWS; i++) have += int'(free_rows[i]);
        if (need > have) hall_expected[set] = 1'b0;
      end
    end

    fixed_rows_at = '0;
    for (int i = 0; i < SPARE_ROWS; i++) if (fixed.row_en[i]) fixed_rows_at[fixed.row_addr[i]] = 1'b1;

    probe_rows_won = '0;
    for (int i = 0; i < SPARE_ROWS; i++) begin
      logic beaten;
      beaten = 1'b0;
      for (int k = i + 1; k < SPARE_ROWS; k++) beaten |= fixed.row_en[k] && fixed.row_addr[k] == probe.row_addr[i];
      if (probe.row_en[i] && !beaten) probe_rows_won[probe.row_addr[i]] = 1'b1;
    end

    for (int s = 0; s < STRINGS; s++) begin
      int decided_rows;
      int decided_cols;
      slot_rows[s] = '0;
      slot_bits[s] = '0;
      slots_in_array[s] = 1'b1;
      slots_consistent[s] = used_rows[s] <= 2'(SPARE_ROWS) && used_cols[s] <= 2'(SPARE_COLS);
      slots_consistent[s] &= int'(used_rows[s]) <= $countones(free_rows);
      slots_consistent[s] &= int'(used_cols[s]) <= $countones(free_cols);
      slots_consistent[s] &= replaced[s][MAX_SPARE_ROWS-1:SPARE_ROWS] == '0 && hall_expected[replaced[s]];
      for (int i = 0; i < SPARE_ROWS; i++) begin
        if (i < int'(used_rows[s])) begin
          slots_in_array[s] &= dut.row_addr[s][i] < ROW_W'(ROWS);
          slot_rows[s][dut.row_addr[s][i][ROW_BITS-1:0]] = 1'b1;
          if (dut.row_replace[s][i]) begin
            slots_consistent[s] &= replaced[s][dut.row_replace_index[s][i]];
            slots_consistent[s] &= fixed.row_en[dut.row_replace_index[s][i]];
            slots_consistent[s] &= fixed.row_addr[dut.row_replace_index[s][i]] == dut.row_addr[s][i][ROW_BITS-1:0];
          end else begin
            slots_consistent[s] &= !fixed_rows_at[dut.row_addr[s][i][ROW_BITS-1:0]];
          end
        end
      end
      for (int k = 0; k < SPARE_ROWS; k++) begin
        logic found;
        found = 1'b0;
        for (int i = 0; i < SPARE_ROWS; i++) begin
          found |= i < int'(used_rows[s]) && dut.row_replace[s][i] && int'(dut.row_replace_index[s][i]) == k;
        end
        slots_consistent[s] &= replaced[s][k] == found;
      end
      if (used_rows[s] == 2'd2) slots_consistent[s] &= dut.row_addr[s][0] != dut.row_addr[s][1];
      for (int j = 0; j < SPARE_COLS; j++) begin
        if (j < int'(used_cols[s])) begin
          slots_in_array[s] &= dut.col_bit[s][j] < BIT_W'(WIDTH);
          slots_consistent[s] &= !dut.col_replace[s][j];
          slot_bits[s][dut.col_bit[s][j][WIDTH_BITS-1:0]] = 1'b1;
        end
      end

      decided_rows = 0;
      decided_cols = 0;
      for (int q = 0; q < 3; q++) begin
        if (q < int'(position[s])) begin
          if (ORDERS[s][2-q]) decided_cols++;
          else decided_rows++;
        end
      end
      decisions_counted[s] = position[s] <= 2'd3 && decided_rows <= int'(used_rows[s]) &&
          decided_cols <= int'(used_cols[s]);

      slots_cover[s] = 1'b1;
      for (int r = 0; r < ROWS; r++) begin
        if ((lagged[r] & fixed_bits) != '0) slots_cover[s] = 1'b0;
        if (!slot_rows[s][r] && (lagged[r] & ~slot_bits[s]) != '0) slots_cover[s] = 1'b0;
      end

      slots_within_probe[s] = (slot_rows[s] & ~probe_rows_won) == '0;
      slots_within_probe[s] &= (slot_bits[s] & ~(probe.col_en[0] ? WIDTH'(1) << probe.col_bit[0] : '0)) == '0;
    end
  end

  function automatic logic same_state(int s, int k);
    logic same;
    same = dut.failed[s] == dut.failed[k] && used_rows[s] == used_rows[k] && used_cols[s] == used_cols[k];
    same &= position[s] == position[k] && replaced[s] == replaced[k];
    same &= slot_rows[s] == slot_rows[k] && slot_bits[s] == slot_bits[k];
    for (int i = 0; i < SPARE_ROWS; i++) begin
      if (i < int'(used_rows[s])) begin
        same &= dut.row_addr[s][i] == dut.row_addr[k][i] && dut.row_replace[s][i] == dut.row_replace[k][i];
        same &= !dut.row_replace[s][i] || dut.row_replace_index[s][i] == dut.row_replace_index[k][i];
      end
    end
    for (int j = 0; j < SPARE_COLS; j++) begin
      if (j < int'(used_cols[s])) same &= dut.col_bit[s][j] == dut.col_bit[k][j];
    end
    return same;
  endfunction

  // Two strings that agree in their first k decisions run alike until one of them makes decision k.
  // A survivor still at or before that decision, or both at or before it, means no split yet.
  function automatic logic shares_prefix(int s, int k, int length);
    logic early_s;
    logic early_k;
    early_s = int'(position[s]) <= length;
    early_k = int'(position[k]) <= length;
    return (early_s && early_k) || (early_s && alive[s]) || (early_k && alive[k]);
  endfunction

  logic loaded;  // a load since reset, so the analyzer's configuration registers are meaningful
  logic config_held;

  always_ff @(posedge clk) begin
    if (!rst_n) loaded <= 1'b0;
    else if (load) loaded <= 1'b1;
  end

  always_comb begin
    config_held = dut.armed == armed && dut.verify_mode == verifying;
    config_held &= dut.free_rows == MAX_SPARE_ROWS'(free_rows) && dut.free_cols == MAX_SPARE_COLS'(free_cols);
    config_held &= int'(dut.row_budget) == $countones(free_rows) && int'(dut.col_budget) == $countones(free_cols);
    config_held &= dut.hall_ok == hall_expected;
    config_held &= dut.fixed_row_en == MAX_SPARE_ROWS'(verifying ? active.row_en : fixed.row_en);
    for (int i = 0; i < SPARE_ROWS; i++) begin
      config_held &= dut.fixed_row_addr[i] == ROW_W'(fixed.row_addr[i]);
    end
    config_held &= dut.fixed_col_supply == MAX_SPARE_COLS'(verifying ? active.col_en : fixed.col_en);
    config_held &= dut.fixed_col_bit[0] == BIT_W'(fixed.col_bit[0]);
    config_held &= dut.fixed_col_mask == DATA_W'(verifying ? active_bits : fixed_bits);
    config_held &= active.row_addr == fixed.row_addr && active.col_bit == fixed.col_bit;
    config_held &= (active.row_en & fixed.row_en) == fixed.row_en && (active.col_en & fixed.col_en) == fixed.col_en;
    config_held &= dut.seg_bits == seg_bits;
    if (col_high) begin
      config_held &= int'(dut.line_shift) == ROW_BITS + int'(col_bits) - 2 * int'(seg_bits);
      config_held &= dut.shift_mask == ~({ROW_W{1'b1}} << seg_bits) && dut.raise_mask == ROW_W'(ROWS - 1);
    end else begin
      config_held &= int'(dut.line_shift) == int'(col_bits) - int'(seg_bits);
      config_held &= dut.shift_mask == ROW_W'(ROWS - 1) && dut.raise_mask == '0;
    end
    config_held &= !armed || (col_bits >= 3'd2 && col_bits <= 3'd4);
    config_held &= !armed || seg_bits == 2'd0 || 3'(seg_bits) <= col_bits - 3'd2;
    config_held &= (free_rows & fixed.row_en) == '0 && (free_cols & fixed.col_en) == '0;
  end

`ifdef FORMAL

  // ASSUMPTIONS
  logic first = 1'b1;
  always_ff @(posedge clk) first <= 1'b0;
  always_comb if (first) assume (!rst_n);

  // checks run from the second cycle out of every reset
  logic live;
  assign live = started && rst_n;
  always_comb if (load) assume (legal_entry && legal_state);
  always_comb if (word_valid) assume (legal_word);
  always_comb if (load) assume (!word_valid && finish_late[RESULT_LAT-1:1] == '0);
  always_comb if (finish) assume (!word_valid && armed && !load);

  logic word_before;
  always_ff @(posedge clk) begin
    if (!rst_n) word_before <= 1'b0;
    else word_before <= word_valid;
  end
  always_comb if (word_before) assume (!load);

  // PROPERTIES
  a_result_timing :
  assert property (@(posedge clk) !live || lane.result_valid == finish_late[RESULT_LAT]);
  a_verdict :
  assert property (@(posedge clk) !(live && lane.result_valid) || lane.repairable == verdict);
  a_repair_covers :
  assert property (@(posedge clk) !(live && lane.result_valid && lane.repairable) || returned_covers);
  a_free_spares_only :
  assert property (@(posedge clk) !(live && lane.result_valid && lane.repairable) || spares_free_only);
  a_no_spare_twice :
  assert property (@(posedge clk) !(live && lane.result_valid) || !spare_twice);
  a_within_array :
  assert property (@(posedge clk) !(live && lane.result_valid) || within_array);
  a_must_repair :
  assert property (@(posedge clk) !(live && lane.result_valid && lane.repairable) || must_rows_taken);
  a_empty_when_unrepairable :
  assert property (@(posedge clk) !(live && lane.result_valid && !lane.repairable) || lane.repair == '0);
  a_result_held :
  assert property (@(posedge clk) !live || lane.result_valid ||
                   (lane.repairable == last_repairable && lane.repair == last_repair));
  a_early_exit :
  assert property (@(posedge clk) !live || lane.all_failed == !verdict);
  a_no_cover_when_unrepairable :
  assert property (@(posedge clk) !(live && lane.result_valid && !lane.repairable) || !probe_covers);
  a_no_cover_when_all_failed :
  assert property (@(posedge clk) !(live && lane.all_failed) || !probe_covers);
  a_result_follows_exit :
  assert property (@(posedge clk) !(live && lane.result_valid) || lane.repairable == !exit_at_finish);
  a_suspect_rows :
  assert property (@(posedge clk) !live || lane.suspect_rows == expected_rows);
  a_suspect_cols :
  assert property (@(posedge clk) !live || lane.suspect_cols == expected_cols);
  a_uncovered :
  assert property (@(posedge clk) !live || lane.uncovered == expected_uncovered);

  // HELPER INVARIANTS
  logic [SPARE_ROWS-1:0][  ROW_BITS:0] last_probe_rows;
  logic [SPARE_COLS-1:0][WIDTH_BITS:0] last_probe_cols;

  always_ff @(posedge clk) begin
    last_probe_rows <= probe_rows;
    last_probe_cols <= probe_cols;
  end

  // The probe stays fixed for a whole trace, so an induction step sees the same placement
  // in every cycle it assumes.
  always_comb if (started) assume (probe_rows == last_probe_rows && probe_cols == last_probe_cols);

  h_config :
  assert property (@(posedge clk) !(live && loaded) || config_held);
  h_idle_before_load :
  assert property (@(posedge clk) !live || loaded || (!armed && !dut.armed && lagged == '0));
  h_slots_in_array :
  assert property (@(posedge clk) !live || &slots_in_array);
  h_slots_consistent :
  assert property (@(posedge clk) !live || &slots_consistent);
  h_decisions_counted :
  assert property (@(posedge clk) !live || &decisions_counted);
  h_survivors_cover :
  assert property (@(posedge clk) !live || &(~alive | slots_cover));
  h_same_prefix_r :
  assert property (@(posedge clk) !live || !shares_prefix(0, 1, 1) || same_state(0, 1));
  h_same_start_0 :
  assert property (@(posedge clk) !live || !shares_prefix(0, 2, 0) || same_state(0, 2));
  h_same_start_1 :
  assert property (@(posedge clk) !live || !shares_prefix(1, 2, 0) || same_state(1, 2));
  h_survivor_within_probe :
  assert property (@(posedge clk) !live || !probe_covers || |(alive & slots_within_probe));

`else

  // INPUT RULES
  m_load_alone :
  assume property (@(posedge clk) disable iff (!rst_n) load |-> !word_valid);
  m_load_entry :
  assume property (@(posedge clk) disable iff (!rst_n) load |-> legal_entry && legal_state);
  m_no_load_behind_word :
  assume property (@(posedge clk) disable iff (!rst_n) word_valid |=> !load);
  m_word_in_array :
  assume property (@(posedge clk) disable iff (!rst_n) word_valid |-> legal_word);
  m_finish_alone :
  assume property (@(posedge clk) disable iff (!rst_n) finish |-> armed && !load && !word_valid);
  m_no_load_before_result :
  assume property (@(posedge clk) disable iff (!rst_n) finish |=> !load [* RESULT_LAT - 1]);

  // PROPERTIES
  a_result_timing :
  assert property (@(posedge clk) disable iff (!rst_n) finish |-> ##RESULT_LAT lane.result_valid);
  a_result_only_after_finish :
  assert property (@(posedge clk) disable iff (!rst_n) lane.result_valid |-> $past(finish, RESULT_LAT));
  a_verdict :
  assert property (@(posedge clk) disable iff (!rst_n) finish |-> ##RESULT_LAT lane.repairable == verdict);
  a_repair_covers :
  assert property (@(posedge clk) disable iff (!rst_n) lane.result_valid && lane.repairable |-> returned_covers);
  a_free_spares_only :
  assert property (@(posedge clk) disable iff (!rst_n) lane.result_valid && lane.repairable |-> spares_free_only);
  a_no_spare_twice :
  assert property (@(posedge clk) disable iff (!rst_n) lane.result_valid |-> !spare_twice);
  a_within_array :
  assert property (@(posedge clk) disable iff (!rst_n) lane.result_valid |-> within_array);
  a_must_repair :
  assert property (@(posedge clk) disable iff (!rst_n) lane.result_valid && lane.repairable |-> must_rows_taken);
  a_empty_when_unrepairable :
  assert property (@(posedge clk) disable iff (!rst_n) lane.result_valid && !lane.repairable |-> lane.repair == '0);
  a_result_held :
  assert property (@(posedge clk) disable iff (!rst_n) started && !lane.result_valid |-> $stable(
      lane.repairable
  ) && $stable(
      lane.repair
  ));
  a_early_exit :
  assert property (@(posedge clk) disable iff (!rst_n) word_taken |-> ##STATE_LAG lane.all_failed == !verdict);
  a_exit_kept :
  assert property (@(posedge clk) disable iff (!rst_n) lane.all_failed && !load |=> lane.all_failed);
  a_exit_cleared :
  assert property (@(posedge clk) disable iff (!rst_n) load |=> !lane.all_failed);
  a_classes_cleared :
  assert property (@(posedge clk) disable iff (!rst_n)
      load && load_verify |=> lane.suspect_rows == '0 && lane.suspect_cols == '0 && !lane.uncovered);
  a_classes_kept :
  assert property (@(posedge clk) disable iff (!rst_n) !(load && load_verify) && !$past(
      word_taken
  ) |=> $stable(
      lane.suspect_rows
  ) && $stable(
      lane.suspect_cols
  ) && $stable(
      lane.uncovered
  ));
  a_word_classified :
  assert property (@(posedge clk) disable iff (!rst_n) word_taken && verifying |-> ##STATE_LAG
      (lane.suspect_rows & $past(
      word_rows, STATE_LAG
  )) == $past(
      word_rows, STATE_LAG
  ) && (lane.suspect_cols & $past(
      word_cols, STATE_LAG
  )) == $past(
      word_cols, STATE_LAG
  ) && (lane.uncovered || !$past(
      word_uncovered, STATE_LAG
  )));
  a_suspects_exact :
  assert property (@(posedge clk) disable iff (!rst_n) started |->
      lane.suspect_rows == expected_rows && lane.suspect_cols == expected_cols && lane.uncovered == expected_uncovered);
  a_exit_after_word :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(lane.all_failed) |-> $past(word_taken, STATE_LAG));
  a_no_cover_when_unrepairable :
  assert property (@(posedge clk) disable iff (!rst_n) lane.result_valid && !lane.repairable |-> !probe_covers);
  a_no_cover_when_all_failed :
  assert property (@(posedge clk) disable iff (!rst_n) lane.all_failed |-> !probe_covers);
  a_result_follows_exit :
  assert property (@(posedge clk) disable iff (!rst_n)
      finish ##1 lane.all_failed |-> ##(RESULT_LAT - 1) !lane.repairable);
  a_result_follows_survivor :
  assert property (@(posedge clk) disable iff (!rst_n)
      finish ##1 !lane.all_failed |-> ##(RESULT_LAT - 1) lane.repairable);

  // HELPER INVARIANTS
  h_config :
  assert property (@(posedge clk) disable iff (!rst_n) started && loaded |-> config_held);
  h_idle_before_load :
  assert property (@(posedge clk) disable iff (!rst_n) started && !loaded |-> !armed && !dut.armed && lagged == '0);
  h_slots_in_array :
  assert property (@(posedge clk) disable iff (!rst_n) started |-> &slots_in_array);
  h_slots_consistent :
  assert property (@(posedge clk) disable iff (!rst_n) started |-> &slots_consistent);
  h_decisions_counted :
  assert property (@(posedge clk) disable iff (!rst_n) started |-> &decisions_counted);
  h_survivors_cover :
  assert property (@(posedge clk) disable iff (!rst_n) started |-> &(~alive | slots_cover));
  h_same_prefix_r :
  assert property (@(posedge clk) disable iff (!rst_n) started && shares_prefix(0, 1, 1) |-> same_state(0, 1));
  h_same_start_0 :
  assert property (@(posedge clk) disable iff (!rst_n) started && shares_prefix(0, 2, 0) |-> same_state(0, 2));
  h_same_start_1 :
  assert property (@(posedge clk) disable iff (!rst_n) started && shares_prefix(1, 2, 0) |-> same_state(1, 2));
  h_survivor_within_probe :
  assert property (@(posedge clk) disable iff (!rst_n) started && probe_covers |-> |(alive & slots_within_probe));

`endif

endmodule
