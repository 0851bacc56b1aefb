// Unit testbench of tj_bira against the analyzer model and the exhaustive repair solver.
module tb_bira;
  import tj_pkg::*;
  import tj_dv_pkg::*;
  import tj_solver_pkg::*;

  localparam int RESULT_LAT = 3;  // finish to result_valid
  localparam int STATE_LAG = 2;  // word on the lane to all_failed and suspects
  localparam int WATCHDOG_CYCLES = 4_000_000;

  // ONE FAIL MAP
  class bira_case;
    string name;
    type_entry_t entry;
    bit [MAX_SPARE_ROWS-1:0] row_good;
    bit [MAX_SPARE_COLS-1:0] col_good;
    repair_state_t state;
    bit [ADDR_W-1:0] addrs[$];
    bit [DATA_W-1:0] vecs[$];
    int unsigned gaps[$];  // idle cycles before each word
    int unsigned finish_gap;

    function int unsigned row_count();
      return 1 << row_bits_of(entry);
    endfunction

    function int unsigned line_count();
      return 1 << line_bits_of(entry);
    endfunction

    // The line of a word: its port row and the top row_seg_bits bits of its column field.
    function int unsigned row_of(bit [ADDR_W-1:0] addr);
      int unsigned row_bits = row_bits_of(entry);
      int unsigned a = addr;
      int unsigned row = entry.col_high ? a & ((1 << row_bits) - 1) : (a >> entry.col_bits) & ((1 << row_bits) - 1);
      int unsigned col = entry.col_high ? a >> row_bits : a & ((1 << entry.col_bits) - 1);
      return (row << entry.row_seg_bits) | (col >> (entry.col_bits - entry.row_seg_bits));
    endfunction

    function bit [ADDR_W-1:0] addr_at(int unsigned row, int unsigned col);
      if (entry.col_high) return ADDR_W'((col << row_bits_of(entry)) | row);
      return ADDR_W'((row << entry.col_bits) | col);
    endfunction

    // Column position t of a line.
    function bit [ADDR_W-1:0] addr_in_line(int unsigned line, int unsigned t);
      int unsigned low_bits = entry.col_bits - entry.row_seg_bits;
      int unsigned segment = line & ((1 << entry.row_seg_bits) - 1);
      return addr_at(line >> entry.row_seg_bits, (segment << low_bits) | t);
    endfunction

    function void add_word(bit [ADDR_W-1:0] addr, bit [DATA_W-1:0] vec, int unsigned gap = 0);
      addrs.push_back(addr);
      vecs.push_back(vec);
      gaps.push_back(gap);
    endfunction

    function string describe();
      string text;
      text = $sformatf(
          "%s: addr_bits %0d col_bits %0d col_high %0d row_seg_bits %0d width %0d Rs %0d Cs %0d row_good %b col_good %b",
          name,
          entry.addr_bits,
          entry.col_bits,
          entry.col_high,
          entry.row_seg_bits,
          entry.width,
          entry.spare_rows,
          entry.spare_cols,
          row_good,
          col_good
      );
      text = {
        text,
        $sformatf(
            "\n  state: row_en %b row_committed %b col_en %b col_committed %b",
            state.row_en,
            state.row_committed,
            state.col_en,
            state.col_committed
        )
      };
      for (int i = 0; i < MAX_SPARE_ROWS; i++) text = {text, $sformatf(" r%0d=%0d", i, state.row_addr[i])};
      for (int j = 0; j < MAX_SPARE_COLS; j++) text = {text, $sformatf(" c%0d=%0d", j, state.col_bit[j])};
      foreach (addrs[n])
      text = {text, $sformatf("\n  word %0d: addr 0x%0h line %0d vec %0h", n, addrs[n], row_of(addrs[n]), vecs[n])};
      return text;
    endfunction
  endclass

  // FAIL MAP GENERATOR
  class bira_gen;
    int unsigned max_rows;
    int unsigned max_cols;
    bit row_segments;  // random and committed maps draw types with row segments
    int unsigned segmented;  // maps drawn with S > 1

    function new(int unsigned max_rows, int unsigned max_cols);
      this.max_rows = max_rows;
      this.max_cols = max_cols;
    endfunction

    function int unsigned pick(int unsigned low, int unsigned high);
      return $urandom_range(high, low);
    endfunction

    function bit chance(int unsigned percent);
      return $urandom_range(99, 0) < percent;
    endfunction

    function type_entry_t random_entry(int spare_rows, int spare_cols);
      type_entry_t e;
      int unsigned low_addr;
      e = '0;
      e.col_bits = 3'(pick(2, 4));
      low_addr = int'(e.col_bits) + 4 > MIN_ADDR_BITS ? int'(e.col_bits) + 4 : MIN_ADDR_BITS;
      e.addr_bits = 4'(pick(low_addr, MAX_ADDR_BITS));
      e.width = chance(30) ? 8'(DATA_W) : 8'(pick(MIN_WIDTH, DATA_W));
      e.latency = 2'(pick(1, MAX_LATENCY));
      e.spare_rows = 3'(spare_rows < 0 ? pick(0, max_rows) : spare_rows);
      e.spare_cols = 2'(spare_cols < 0 ? pick(0, max_cols) : spare_cols);
      e.col_high = chance(50);
      e.row_key = ROW_W'($urandom);
      e.weight = WEIGHT_W'($urandom);
      return e;
    endfunction

    // The most row segments the column mux allows, fewer where Rs is not a multiple of S.
    function void add_segments(bira_case c);
      int unsigned row_seg_bits;
      if (!row_segments) return;
      row_seg_bits = pick(0, c.entry.col_bits - 2 > MAX_ROW_SEG_BITS ? MAX_ROW_SEG_BITS : c.entry.col_bits - 2);
      while (row_seg_bits > 0 && c.entry.spare_rows % (1 << row_seg_bits) != 0) row_seg_bits--;
      c.entry.row_seg_bits = 2'(row_seg_bits);
      segmented += row_seg_bits != 0;
    endfunction

    // spare flags, committed spares and stray enables as the collar could hold them
    function void random_spares(bira_case c, int unsigned committed_percent, int unsigned bad_percent);
      c.state = '0;
      c.row_good = '1;
      c.col_good = '1;
      for (int i = 0; i < MAX_SPARE_ROWS; i++) begin
        c.row_good[i] = !chance(bad_percent);
        c.state.row_addr[i] = ROW_W'(pick(0, c.line_count() - 1));
        if (chance(committed_percent)) begin
          c.state.row_en[i] = 1'b1;
          c.state.row_committed[i] = 1'b1;
        end else if (chance(5)) begin
          c.state.row_en[i] = 1'b1;
        end else if (chance(5)) begin
          c.state.row_committed[i] = 1'b1;
        end
        if (i > 0 && chance(10)) c.state.row_addr[i] = c.state.row_addr[i-1];
      end
      for (int j = 0; j < MAX_SPARE_COLS; j++) begin
        c.col_good[j] = !chance(bad_percent);
        c.state.col_bit[j] = BIT_W'(pick(0, c.entry.width - 1));
        if (chance(committed_percent)) begin
          c.state.col_en[j] = 1'b1;
          c.state.col_committed[j] = 1'b1;
        end else if (chance(5)) begin
          c.state.col_en[j] = 1'b1;
        end else if (chance(5)) begin
          c.state.col_committed[j] = 1'b1;
        end
      end
      if (chance(10)) c.state.col_bit[1] = c.state.col_bit[0];
    endfunction

    // Rows and bits come from small pools so that row and column fails meet.
    function void random_fails(bira_case c);
      bit [DATA_W-1:0] cells[bit [ADDR_W-1:0]];
      int unsigned row_pool[$];
      int unsigned bit_pool[$];
      int unsigned cols;
      int unsigned width;
      int unsigned kinds;
      bit [ADDR_W-1:0] keys[$];

      cols  = 1 << c.entry.col_bits;
      width = c.entry.width;
      for (int n = 0; n < 8; n++) row_pool.push_back(pick(0, c.row_count() - 1));
      for (int i = 0; i < MAX_SPARE_ROWS; i++)
      if (chance(50)) row_pool.push_back(c.state.row_addr[i] >> c.entry.row_seg_bits);
      for (int n = 0; n < 6; n++) bit_pool.push_back(pick(0, width - 1));
      for (int j = 0; j < MAX_SPARE_COLS; j++)
      if (chance(50) && c.state.col_bit[j] < width) bit_pool.push_back(c.state.col_bit[j]);

      kinds = pick(1, 3);
      for (int k = 0; k < kinds; k++) begin
        unique case (pick(
            0, 4
        ))
          0: begin  // single cells
            repeat (pick(
                1, 6
            )) begin
              bit [ADDR_W-1:0] a = c.addr_at(row_pool[pick(0, row_pool.size()-1)], pick(0, cols - 1));
              cells[a][bit_pool[pick(0, bit_pool.size()-1)]] = 1'b1;
            end
          end
          1: begin  // row fault
            int unsigned row = row_pool[pick(0, row_pool.size()-1)];
            repeat (pick(
                1, cols
            )) begin
              bit [ADDR_W-1:0] a = c.addr_at(row, pick(0, cols - 1));
              repeat (pick(1, 4)) cells[a][pick(0, width-1)] = 1'b1;
            end
          end
          2: begin  // column fault
            int unsigned b = bit_pool[pick(0, bit_pool.size()-1)];
            repeat (pick(2, 8)) cells[c.addr_at(row_pool[pick(0, row_pool.size()-1)], pick(0, cols-1))][b] = 1'b1;
          end
          3: begin  // cluster
            int unsigned row = pick(0, c.row_count() - 3);
            int unsigned b = pick(0, width - 3);
            int unsigned col = pick(0, cols - 1);
            for (int dr = 0; dr < 3; dr++) begin
              for (int db = 0; db < 3; db++) if (chance(60)) cells[c.addr_at(row+dr, col)][b+db] = 1'b1;
            end
          end
          default: begin  // wide word, more failing bits than spare columns
            bit [ADDR_W-1:0] a = c.addr_at(row_pool[pick(0, row_pool.size()-1)], pick(0, cols - 1));
            repeat (pick(3, 20)) cells[a][pick(0, width-1)] = 1'b1;
          end
        endcase
      end

      // march-like order with repeats, often back to back
      foreach (cells[a]) keys.push_back(a);
      if (chance(30)) keys.shuffle();
      else if (chance(50)) keys.reverse();
      foreach (keys[n]) begin
        int unsigned repeats = chance(40) ? pick(2, 3) : 1;
        for (int r = 0; r < repeats; r++) c.add_word(keys[n], cells[keys[n]], chance(75) ? 0 : pick(1, 3));
      end
      if (chance(30)) begin
        foreach (keys[n]) if (chance(50)) c.add_word(keys[n], cells[keys[n]], chance(75) ? 0 : pick(1, 3));
      end
      c.finish_gap = chance(60) ? 0 : pick(1, 3);
    endfunction

    // Committed spares that fail in place, with a few other fails around them.
    function bira_case committed_case(string name);
      bira_case c = new();
      bit [DATA_W-1:0] cells[bit [ADDR_W-1:0]];
      int unsigned cols;
      c.name  = name;
      c.entry = random_entry(pick(1, max_rows), pick(0, max_cols));
      add_segments(c);
      random_spares(c, 60, chance(30) ? 20 : 0);
      cols = 1 << c.entry.col_bits;
      for (int i = 0; i < MAX_SPARE_ROWS; i++) begin
        if (c.state.row_en[i] && c.state.row_committed[i] && chance(60)) begin
          repeat (pick(
              1, 2
          )) begin
            bit [ADDR_W-1:0] a = c.addr_in_line(c.state.row_addr[i], pick(0, (cols >> c.entry.row_seg_bits) - 1));
            repeat (pick(1, 3)) cells[a][pick(0, c.entry.width-1)] = 1'b1;
          end
        end
      end
      for (int j = 0; j < MAX_SPARE_COLS; j++) begin
        if (c.state.col_en[j] && c.state.col_committed[j] && chance(40)) begin
          repeat (pick(1, 3)) cells[c.addr_at(pick(0, c.row_count()-1), pick(0, cols-1))][c.state.col_bit[j]] = 1'b1;
        end
      end
      repeat (pick(0, 3)) cells[c.addr_at(pick(0, c.row_count()-1), pick(0, cols-1))][pick(0, c.entry.width-1)] = 1'b1;
      foreach (cells[a]) c.add_word(a, cells[a], chance(75) ? 0 : pick(1, 3));
      c.finish_gap = chance(60) ? 0 : pick(1, 3);
      return c;
    endfunction

    function bira_case random_case(string name, int spare_rows = -1, int spare_cols = -1);
      bira_case c = new();
      c.name  = name;
      c.entry = random_entry(spare_rows, spare_cols);
      add_segments(c);
      random_spares(c, chance(30) ? 30 : 0, chance(50) ? 20 : 0);
      random_fails(c);
      return c;
    endfunction
  endclass

  // ONE ANALYZER UNDER TEST
  class bira_env;
    string label;
    virtual tj_bira_if lane;
    virtual tb_bira_sys_if sys;
    tj_bira_model model;
    tj_solver solver;
    bira_gen gen;
    int unsigned max_rows;
    int unsigned max_cols;

    int unsigned cases;
    int unsigned repaired;
    int unsigned unrepairable;
    int unsigned early_stops;
    int unsigned with_committed;
    int unsigned replacements;
    int unsigned checks;
    int unsigned errors;
    string first_error;

    // lane timing
    int unsigned sent;
    int unsigned sent_before;
    int unsigned in_state;
    int result_due;  // ticks until result_valid, or -1
    bit expect_failed[$];
    bit [MAX_SPARE_ROWS-1:0] expect_rows[$];
    bit [MAX_SPARE_COLS-1:0] expect_cols[$];
    bit expect_uncovered[$];
    bit verify_phase;

    function new(string label, virtual tj_bira_if lane, virtual tb_bira_sys_if sys, int unsigned max_rows,
                 int unsigned max_cols);
      this.label = label;
      this.lane = lane;
      this.sys = sys;
      this.max_rows = max_rows;
      this.max_cols = max_cols;
      model = new(max_rows, max_cols);
      solver = new();
      gen = new(max_rows, max_cols);
      result_due = -1;
    endfunction

    function void error(bira_case c, string what);
      errors++;
      $display("%s ERROR %s: %s", label, c == null ? "-" : c.name, what);
      if (c != null && errors <= 5) $display("%s", c.describe());
      if (first_error == "") first_error = $sformatf("%s %s: %s", label, c == null ? "-" : c.name, what);
    endfunction

    function void check(bira_case c, bit ok, string what);
      checks++;
      if (!ok) error(c, what);
    endfunction

    // DRIVING
    task idle();
      lane.load = 1'b0;
      lane.load_verify = 1'b0;
      lane.word_valid = 1'b0;
      lane.word_addr = '0;
      lane.word_vec = '0;
      lane.finish = 1'b0;
    endtask

    task reset(int unsigned cycles);
      sys.rst_n = 1'b0;
      idle();
      repeat (cycles) @(negedge sys.clk);
      sys.rst_n = 1'b1;
      sent = 0;
      sent_before = 0;
      in_state = 0;
      result_due = -1;
      expect_failed = {1'b0};
      expect_rows = {'0};
      expect_cols = {'0};
      expect_uncovered = {1'b0};
      verify_phase = 1'b0;
    endtask

    // One cycle. Inputs set before the call are sampled at the coming edge, and the outputs are
    // checked at the next falling edge against the words that have reached stage 2 by then.
    task tick(bira_case c);
      @(negedge sys.clk);
      idle();
      in_state = sent_before;
      sent_before = sent;
      if (result_due > 0) result_due--;
      check(c, lane.result_valid == (result_due == 0), $sformatf(
            "result_valid %0d, due in %0d", lane.result_valid, result_due));
      if (result_due == 0) result_due = -1;
      check(c, lane.all_failed == expect_failed[in_state], $sformatf(
            "all_failed %0d after %0d words, model %0d", lane.all_failed, in_state, expect_failed[in_state]));
      if (verify_phase) begin
        check(c,
              lane.suspect_rows == expect_rows[in_state] && lane.suspect_cols == expect_cols[in_state] &&
              lane.uncovered == expect_uncovered[in_state],
              $sformatf(
              "suspects rows %b cols %b uncovered %0d after %0d words, model rows %b cols %b uncovered %0d",
              lane.suspect_rows,
              lane.suspect_cols,
              lane.uncovered,
              in_state,
              expect_rows[in_state],
              expect_cols[in_state],
              expect_uncovered[in_state]
              ));
      end
    endtask

    task drain(bira_case c);
      repeat (STATE_LAG) tick(c);
    endtask

    task drive_load(bira_case c, bit verify, repair_state_t state);
      lane.load = 1'b1;
      lane.load_verify = verify;
      lane.entry = c.entry;
      lane.row_good = c.row_good;
      lane.col_good = c.col_good;
      lane.state = state;
    endtask

    task drive_word(bit [ADDR_W-1:0] addr, bit [DATA_W-1:0] vec);
      lane.word_valid = 1'b1;
      lane.word_addr  = addr;
      lane.word_vec   = vec;
      sent++;
    endtask

    // ANALYSIS OF ONE FAIL MAP
    // done stays low when a reset cuts the map short. With early_exit the words stop once all_failed is seen.
    task analyze(bira_case c, bit early_exit, int reset_at, output bit done);
      bit model_repairable;
      bit solver_repairable;
      repair_state_t model_repair;
      int unsigned rows[$];
      bit [DATA_W-1:0] vecs[$];
      bit stopped;

      done = 1'b0;
      cases++;
      model.load(c.entry, c.row_good, c.col_good, c.state);
      verify_phase = 1'b0;
      sent = 0;
      sent_before = 0;
      in_state = 0;
      expect_failed = {model.all_failed()};

      drive_load(c, 1'b0, c.state);
      tick(c);

      stopped = 1'b0;
      foreach (c.addrs[n]) begin
        if (n == reset_at) begin
          sys.rst_n = 1'b0;
          repeat (1 + n % 3) begin
            drive_word(c.addrs[n] ^ ADDR_W'(n), c.vecs[n]);
            @(negedge sys.clk);
          end
          return;
        end
        if (early_exit && lane.all_failed) begin
          stopped = 1'b1;
          break;
        end
        repeat (c.gaps[n]) tick(c);
        drive_word(c.addrs[n], c.vecs[n]);
        model.word(c.addrs[n], c.vecs[n]);
        expect_failed.push_back(model.all_failed());
        rows.push_back(c.row_of(c.addrs[n]));
        vecs.push_back(c.vecs[n]);
        tick(c);
      end

      if (!stopped) repeat (c.finish_gap) tick(c);
      lane.finish = 1'b1;
      result_due  = RESULT_LAT;
      tick(c);
      while (result_due > 0) tick(c);
      if (early_exit && stopped) begin
        early_stops++;
        check(c, expect_failed[sent], "early exit before the model failed");
      end
      if (lane.repairable) repaired++;
      else unrepairable++;
      if (lane.repairable && replaces_committed(c, lane.repair)) replacements++;
      if ((c.state.row_en & c.state.row_committed) != '0 || (c.state.col_en & c.state.col_committed) != '0)
        with_committed++;

      model.finish(model_repairable, model_repair);
      solver_repairable = solver.solve_map(c.entry, c.row_good, c.col_good, c.state, rows, vecs);
      check(c, lane.repairable == model_repairable, $sformatf(
            "repairable %0d, model %0d", lane.repairable, model_repairable));
      check(c, lane.repairable == solver_repairable, $sformatf(
            "repairable %0d, solver %0d", lane.repairable, solver_repairable));
      if (model_repairable) begin
        check(c, lane.repair == model_repair, $sformatf(
              "repair\n    dut   %s\n    model %s", text_of(lane.repair), text_of(model_repair)));
      end
      if (lane.repairable) check_cover(c, lane.repair, rows, vecs);
      else check(c, lane.repair == '0, "unrepairable result carries spares");
      done = 1'b1;
    endtask

    function bit replaces_committed(bira_case c, repair_state_t repair);
      for (int i = 0; i < MAX_SPARE_ROWS; i++) begin
        for (int k = 0; k < i; k++) begin
          if (repair.row_en[i] && c.state.row_en[k] && c.state.row_committed[k] && k < c.entry.spare_rows &&
              c.state.row_addr[k] == repair.row_addr[i])
            return 1'b1;
        end
      end
      return repair.col_en[1] && c.state.col_en[0] && c.state.col_committed[0] && c.entry.spare_cols == 2 &&
          c.state.col_bit[0] == repair.col_bit[1];
    endfunction

    // Every failing cell must be supplied by a new spare under the memory's priority, which takes the
    // highest enabled column holding the bit and then the highest enabled row holding the row.
    function void check_cover(bira_case c, repair_state_t repair, int unsigned rows[$], bit [DATA_W-1:0] vecs[$]);
      int unsigned spare_rows = c.entry.spare_rows;
      int unsigned spare_cols = c.entry.spare_cols;
      bit committed_row[MAX_SPARE_ROWS];
      bit committed_col[MAX_SPARE_COLS];

      check(c, repair.row_committed == '0 && repair.col_committed == '0, "committed flag in a repair");
      for (int i = 0; i < MAX_SPARE_ROWS; i++) begin
        committed_row[i] = i < spare_rows && c.state.row_committed[i] && c.state.row_en[i];
        if (repair.row_en[i]) begin
          check(c, i < spare_rows && i < max_rows && c.row_good[i] && !committed_row[i], $sformatf(
                "spare row %0d is not free", i));
          for (int k = i + 1; k < MAX_SPARE_ROWS; k++)
          check(c, !(repair.row_en[k] && repair.row_addr[k] == repair.row_addr[i]), "row repaired twice");
        end
      end
      for (int j = 0; j < MAX_SPARE_COLS; j++) begin
        committed_col[j] = j < spare_cols && c.state.col_committed[j] && c.state.col_en[j];
        if (repair.col_en[j]) begin
          check(c, j < spare_cols && j < max_cols && c.col_good[j] && !committed_col[j], $sformatf(
                "spare column %0d is not free", j));
        end
      end
      check(c, !(&repair.col_en && repair.col_bit[0] == repair.col_bit[1]), "bit repaired twice");

      foreach (rows[n]) begin
        for (int b = 0; b < DATA_W; b++) begin
          int supplier;
          bit by_new;
          if (!vecs[n][b]) continue;
          supplier = -1;
          by_new   = 1'b0;
          for (int j = 0; j < MAX_SPARE_COLS; j++) begin
            if (repair.col_en[j] && repair.col_bit[j] == b) begin
              supplier = j;
              by_new   = 1'b1;
            end else if (committed_col[j] && c.state.col_bit[j] == b) begin
              supplier = j;
              by_new   = 1'b0;
            end
          end
          if (supplier < 0) begin
            for (int i = 0; i < MAX_SPARE_ROWS; i++) begin
              if (repair.row_en[i] && repair.row_addr[i] == rows[n]) begin
                supplier = i;
                by_new   = 1'b1;
              end else if (committed_row[i] && c.state.row_addr[i] == rows[n]) begin
                supplier = i;
                by_new   = 1'b0;
              end
            end
          end
          check(c, by_new, $sformatf("cell row %0d bit %0d not covered by a new spare", rows[n], b));
        end
      end
    endfunction

    // VERIFY CLASSIFICATION OF ONE MAP
    task classify(bira_case c, repair_state_t active);
      bit [MAX_SPARE_ROWS-1:0] rows;
      bit [MAX_SPARE_COLS-1:0] cols;
      bit uncovered;

      cases++;
      model.load_verify(c.entry, active);
      sent = 0;
      sent_before = 0;
      in_state = 0;
      expect_failed = {1'b0};
      expect_rows = {'0};
      expect_cols = {'0};
      expect_uncovered = {1'b0};
      verify_phase = 1'b1;

      drive_load(c, 1'b1, active);
      tick(c);
      foreach (c.addrs[n]) begin
        repeat (c.gaps[n]) tick(c);
        drive_word(c.addrs[n], c.vecs[n]);
        model.verify_word(c.addrs[n], c.vecs[n]);
        model.suspects(rows, cols, uncovered);
        expect_failed.push_back(1'b0);
        expect_rows.push_back(rows);
        expect_cols.push_back(cols);
        expect_uncovered.push_back(uncovered);
        tick(c);
      end
      drain(c);
      lane.finish = 1'b1;
      result_due  = RESULT_LAT;
      tick(c);
      while (result_due > 0) tick(c);
      verify_phase = 1'b0;
    endtask

    function string text_of(repair_state_t r);
      string text = "";
      for (int i = 0; i < MAX_SPARE_ROWS; i++)
      if (r.row_en[i]) text = {text, $sformatf("row%0d=%0d ", i, r.row_addr[i])};
      for (int j = 0; j < MAX_SPARE_COLS; j++)
      if (r.col_en[j]) text = {text, $sformatf("col%0d=%0d ", j, r.col_bit[j])};
      return text == "" ? "none" : text;
    endfunction
  endclass

  // TESTS
  class bira_test;
    bira_env env;

    function new(bira_env env);
      this.env = env;
    endfunction

    task run_case(bira_case c, bit early_exit = 1'b0);
      bit done;
      env.analyze(c, early_exit, -1, done);
    endtask

    // Random maps over every spare count the analyzer supports.
    task random_maps(int unsigned count);
      for (int n = 0; n < count; n++) begin
        int spare_rows = n % (env.max_rows + 1);
        int spare_cols = (n / (env.max_rows + 1)) % (env.max_cols + 1);
        run_case(env.gen.random_case($sformatf("random %0d", n), spare_rows, spare_cols), env.gen.chance(10));
      end
    endtask

    // One map per string that only that string can repair. Decision word i sits on a fresh row and
    // bit, and a follow-up word is covered only by the decision of the string under test.
    task every_string();
      int unsigned length = env.max_rows + env.max_cols;
      int unsigned number = 0;
      for (int code = 0; code < (1 << length); code++) begin
        bira_case c;
        repair_state_t expected;
        int unsigned row_slot;
        int unsigned col_slot;
        int unsigned rows[$];
        int unsigned bits[$];
        if ($countones(code) != env.max_cols) continue;

        c = new();
        c.name = $sformatf("string %0d (%b)", number, code[5:0]);
        c.entry = env.gen.random_entry(env.max_rows, env.max_cols);
        c.entry.width = 8'(DATA_W);
        c.state = '0;
        c.row_good = '1;
        c.col_good = '1;
        while (rows.size() < 2 * length) begin
          int unsigned row = env.gen.pick(0, c.row_count() - 1);
          if (!(row inside {rows})) rows.push_back(row);
        end
        while (bits.size() < 2 * length) begin
          int unsigned b = env.gen.pick(0, DATA_W - 1);
          if (!(b inside {bits})) bits.push_back(b);
        end

        expected = '0;
        row_slot = 0;
        col_slot = 0;
        for (int p = 0; p < length; p++) begin
          c.add_word(c.addr_at(rows[p], env.gen.pick(0, (1 << c.entry.col_bits) - 1)), DATA_W'(1) << bits[p]);
        end
        for (int p = 0; p < length; p++) begin
          if (code[length-1-p]) begin
            c.add_word(c.addr_at(rows[length+p], 0), DATA_W'(1) << bits[p]);
            expected.col_en[col_slot]  = 1'b1;
            expected.col_bit[col_slot] = BIT_W'(bits[p]);
            col_slot++;
          end else begin
            c.add_word(c.addr_at(rows[p], 1), DATA_W'(1) << bits[length+p]);
            expected.row_en[row_slot]   = 1'b1;
            expected.row_addr[row_slot] = ROW_W'(rows[p]);
            row_slot++;
          end
        end
        c.finish_gap = 0;
        run_case(c);
        env.check(c, env.lane.repairable && env.lane.repair == expected, $sformatf(
                  "string %0d: repair %s, expected %s", number, env.text_of(env.lane.repair), env.text_of(expected)));
        number++;
      end
      env.check(null, number == 15 || env.max_rows != 4 || env.max_cols != 2, "string count");
    endtask

    // Committed spares that fail in the array test, with expectations worked by hand.
    task committed();
      bira_case c;
      repair_state_t expected;

      // A fail in committed row 0 costs one spare either way, so string 0 (RRRRCC) wins with a
      // replacement row in spare row 1.
      c = base_case("committed row, one fail", 4, 2);
      commit_row(c, 0, 100);
      c.add_word(c.addr_at(100, 2), DATA_W'(1) << 9);
      run_case(c);
      expected = '0;
      expected.row_en[1] = 1'b1;
      expected.row_addr[1] = 11'd100;
      expect_repair(c, 1'b1, expected);

      // with every higher row bad, only a new column can cover it
      c = base_case("committed row, column repair", 4, 2);
      commit_row(c, 0, 100);
      c.row_good[3:1] = '0;
      c.add_word(c.addr_at(100, 2), DATA_W'(1) << 9);
      run_case(c);
      expected = '0;
      expected.col_en[0] = 1'b1;
      expected.col_bit[0] = 8'd9;
      expect_repair(c, 1'b1, expected);

      // a replacement for committed row 1 goes to the lowest free row above it
      c = base_case("committed row 1 replaced", 4, 0);
      commit_row(c, 1, 37);
      c.row_good[3] = 1'b0;
      c.add_word(c.addr_at(37, 0), DATA_W'(3) << 4);
      run_case(c);
      expected = '0;
      expected.row_en[2] = 1'b1;
      expected.row_addr[2] = 11'd37;
      expect_repair(c, 1'b1, expected);

      // the highest row cannot be replaced
      c = base_case("committed row 3 fails", 4, 0);
      commit_row(c, 3, 12);
      c.add_word(c.addr_at(12, 1), DATA_W'(1) << 20);
      run_case(c);
      expect_repair(c, 1'b0, '0);

      // two committed rows replaced, the higher one first
      c = base_case("committed rows 0 and 1 replaced", 4, 0);
      commit_row(c, 0, 5);
      commit_row(c, 1, 6);
      c.add_word(c.addr_at(5, 0), DATA_W'(1) << 3);
      c.add_word(c.addr_at(6, 0), DATA_W'(1) << 3);
      c.add_word(c.addr_at(5, 1), DATA_W'(1) << 8);
      run_case(c);
      expected = '0;
      expected.row_en[2] = 1'b1;
      expected.row_addr[2] = 11'd6;
      expected.row_en[3] = 1'b1;
      expected.row_addr[3] = 11'd5;
      expect_repair(c, 1'b1, expected);

      // committed rows 1 and 2 fail with only row 3 above them
      c = base_case("replacement rows exceed the rows above", 4, 0);
      commit_row(c, 1, 50);
      commit_row(c, 2, 51);
      c.add_word(c.addr_at(50, 0), DATA_W'(1) << 1);
      c.add_word(c.addr_at(51, 0), DATA_W'(1) << 1);
      run_case(c);
      expect_repair(c, 1'b0, '0);

      // column 1 replaces a failing committed column 0
      c = base_case("committed column 0 replaced", 2, 2);
      commit_col(c, 0, 5);
      c.add_word(c.addr_at(40, 0), DATA_W'(1) << 5);
      c.add_word(c.addr_at(41, 0), DATA_W'(1) << 5);
      c.add_word(c.addr_at(42, 3), DATA_W'(1) << 5);
      run_case(c);
      expected = '0;
      expected.col_en[1] = 1'b1;
      expected.col_bit[1] = 8'd5;
      expect_repair(c, 1'b1, expected);

      // committed column 0 fails and column 1 is bad
      c = base_case("committed column 0, column 1 bad", 4, 2);
      commit_col(c, 0, 5);
      c.col_good[1] = 1'b0;
      c.add_word(c.addr_at(40, 0), DATA_W'(1) << 5);
      run_case(c);
      expect_repair(c, 1'b0, '0);

      // nothing can replace a failing committed column 1
      c = base_case("committed column 1 fails", 4, 2);
      commit_col(c, 1, 77);
      c.add_word(c.addr_at(3, 0), DATA_W'(1) << 77);
      run_case(c);
      expect_repair(c, 1'b0, '0);

      // a bad spare row when every row is needed
      c = base_case("bad spare row, four failing rows", 4, 0);
      c.row_good[2] = 1'b0;
      for (int r = 0; r < 4; r++) c.add_word(c.addr_at(10 + r, 0), DATA_W'(1) << r);
      run_case(c);
      expect_repair(c, 1'b0, '0);

      // no spares: unrepairable on the first fail
      c = base_case("no spares", 0, 0);
      c.add_word(c.addr_at(9, 0), DATA_W'(1) << 0);
      run_case(c);
      expect_repair(c, 1'b0, '0);

      // a word with more failing bits than spare columns is must-repair
      c = base_case("wide word", 1, 2);
      c.add_word(c.addr_at(9, 1), DATA_W'(7) << 60);
      run_case(c);
      expected = '0;
      expected.row_en[0] = 1'b1;
      expected.row_addr[0] = 11'd9;
      expect_repair(c, 1'b1, expected);
    endtask

    function bira_case base_case(string name, int unsigned spare_rows, int unsigned spare_cols);
      bira_case c = new();
      c.name = name;
      c.entry = '0;
      c.entry.addr_bits = 4'd10;
      c.entry.col_bits = 3'd2;
      c.entry.width = 8'd144;
      c.entry.latency = 2'd1;
      c.entry.spare_rows = 3'(spare_rows);
      c.entry.spare_cols = 2'(spare_cols);
      c.row_good = '1;
      c.col_good = '1;
      c.state = '0;
      c.finish_gap = 0;
      return c;
    endfunction

    function void commit_row(bira_case c, int unsigned index, int unsigned row);
      c.state.row_en[index] = 1'b1;
      c.state.row_committed[index] = 1'b1;
      c.state.row_addr[index] = ROW_W'(row);
    endfunction

    function void commit_col(bira_case c, int unsigned index, int unsigned b);
      c.state.col_en[index] = 1'b1;
      c.state.col_committed[index] = 1'b1;
      c.state.col_bit[index] = BIT_W'(b);
    endfunction

    function void expect_repair(bira_case c, bit repairable, repair_state_t expected);
      env.check(c, env.lane.repairable == repairable && env.lane.repair == expected, $sformatf(
                "hand-worked: repairable %0d repair %s, expected %0d %s",
                env.lane.repairable,
                env.text_of(
                    env.lane.repair
                ),
                repairable,
                env.text_of(
                    expected
                )
                ));
    endfunction

    task committed_maps(int unsigned count);
      for (int n = 0; n < count; n++) run_case(env.gen.committed_case($sformatf("committed %0d", n)));
    endtask

    // Early exit: words stop as soon as all_failed is seen.
    task early_exit(int unsigned count);
      for (int n = 0; n < count; n++) begin
        bira_case c = env.gen.random_case($sformatf("early exit %0d", n), env.gen.pick(0, 1), env.gen.pick(0, 1));
        run_case(c, 1'b1);
      end
    endtask

    // Verify classification against an active repair that may hold any enabled spare.
    task verify(int unsigned count);
      for (int n = 0; n < count; n++) begin
        bira_case c = env.gen.random_case($sformatf("verify %0d", n));
        repair_state_t active = c.state;
        for (int i = 0; i < MAX_SPARE_ROWS; i++) active.row_en[i] = env.gen.chance(60);
        for (int j = 0; j < MAX_SPARE_COLS; j++) active.col_en[j] = env.gen.chance(60);
        if (env.gen.chance(20)) active.col_bit[1] = active.col_bit[0];
        if (env.gen.chance(20)) active.row_addr[3] = active.row_addr[1];
        env.classify(c, active);
      end
    endtask

    // Reset in the middle of a map, then a full map loaded in the first cycle after reset.
    task reset_mid_stream(int unsigned count);
      for (int n = 0; n < count; n++) begin
        bira_case c = env.gen.random_case($sformatf("reset %0d", n));
        bit done;
        if (c.addrs.size() < 2) continue;
        env.analyze(c, 1'b0, env.gen.pick(1, c.addrs.size() - 1), done);
        env.reset(env.gen.pick(1, 3));
        env.check(c,
                  !env.lane.all_failed && !env.lane.result_valid && !env.lane.repairable && env.lane.repair == '0 &&
                  env.lane.suspect_rows == '0 && env.lane.suspect_cols == '0 && !env.lane.uncovered,
                  "outputs not idle after reset");
        run_case(env.gen.random_case($sformatf("after reset %0d", n)));
      end
    endtask
  endclass

  // BENCH
  logic clk;
  tb_bira_sys_if sys_full (.clk(clk));
  tb_bira_sys_if sys_formal (.clk(clk));
  tj_bira_if lane_full ();
  tj_bira_if lane_formal ();

  tj_bira dut_full (
      .clk  (clk),
      .rst_n(sys_full.rst_n),
      .lane (lane_full)
  );

  // the spare counts of the formal instance
  tj_bira #(
      .MAX_ROWS(2),
      .MAX_COLS(1)
  ) dut_formal (
      .clk  (clk),
      .rst_n(sys_formal.rst_n),
      .lane (lane_formal)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  initial begin
    int unsigned cycles;
    cycles = 0;
    forever begin
      @(posedge clk);
      cycles++;
      if (cycles > WATCHDOG_CYCLES) begin
        $display("TEST FAILED: bira (watchdog after %0d cycles)", WATCHDOG_CYCLES);
        $fatal(1, "watchdog");
      end
    end
  end

  initial begin
    bira_env full;
    bira_env formal;
    bira_test full_test;
    bira_test formal_test;
    bira_env envs[2];
    string name;
    int unsigned seed;
    int unsigned maps;
    int unsigned errors;
    string first_error;

    if (!$value$plusargs("test=%s", name)) name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("maps=%d", maps)) maps = 1500;
    void'($urandom(seed));

    full = new("full", lane_full, sys_full, MAX_SPARE_ROWS, MAX_SPARE_COLS);
    formal = new("formal", lane_formal, sys_formal, 2, 1);
    full.gen.row_segments = $test$plusargs("row_segments");
    formal.gen.row_segments = full.gen.row_segments;
    full_test = new(full);
    formal_test = new(formal);
    envs = '{full, formal};

    fork
      full.reset(3);
      formal.reset(3);
    join

    case (name)
      "strings": begin
        repeat (4) full_test.every_string();
        repeat (4) formal_test.every_string();
      end
      "committed": begin
        full_test.committed();
        fork
          full_test.committed_maps(maps);
          formal_test.committed_maps(maps / 3);
        join
      end
      "random": begin
        fork
          full_test.random_maps(maps);
          formal_test.random_maps(maps / 3);
        join
      end
      "early_exit": begin
        full_test.early_exit(maps / 3);
        formal_test.early_exit(maps / 6);
      end
      "verify": begin
        fork
          full_test.verify(maps);
          formal_test.verify(maps / 3);
        join
      end
      "reset": begin
        fork
          full_test.reset_mid_stream(maps / 3);
          formal_test.reset_mid_stream(maps / 6);
        join
      end
      default: begin
        $display("TEST FAILED: %s (unknown test)", name);
        $fatal(1, "unknown test");
      end
    endcase

    errors = full.errors + formal.errors;
    first_error = full.first_error != "" ? full.first_error : formal.first_error;
    foreach (envs[k]) begin
      $display("%s %s: %0d maps, %0d repairable (%0d replacing a committed spare), %0d unrepairable", name,
               envs[k].label, envs[k].cases, envs[k].repaired, envs[k].replacements, envs[k].unrepairable);
      $display("%s %s: %0d with committed spares, %0d early exits, %0d checks", name, envs[k].label,
               envs[k].with_committed, envs[k].early_stops, envs[k].checks);
    end
    if (full.gen.row_segments) begin
      $display("%s: %0d and %0d maps with row segments", name, full.gen.segmented, formal.gen.segmented);
      if (full.gen.segmented == 0) begin
        errors++;
        first_error = "no map with row segments";
      end
    end
    $display("%s: %0d errors (seed %0d)", name, errors, seed);
    if (errors == 0 && full.checks > 0) begin
      $display("TEST PASSED: %s", name);
      $finish;
    end else begin
      $display("TEST FAILED: %s (%s)", name, errors == 0 ? "no checks ran" : first_error);
      $fatal(1, "failed");
    end
  end

endmodule
