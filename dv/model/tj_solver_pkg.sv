// Exhaustive repair solver, written from the definition of repairability.
package tj_solver_pkg;
  import tj_pkg::*;

  class tj_solver;

    // RESULTS
    repair_state_t repair;  // new spares of the last successful solve
    int unsigned nodes;  // search nodes of the last solve
    string reason;  // why the last check_repair refused

    // CASE UNDER ANALYSIS
    local int unsigned spare_rows;
    local int unsigned spare_cols;
    local int unsigned line_count;
    local bit [DATA_W-1:0] width_mask;
    local bit [MAX_SPARE_ROWS-1:0] committed_row;
    local bit [ROW_W-1:0] committed_row_addr[MAX_SPARE_ROWS];
    local bit [MAX_SPARE_COLS-1:0] committed_col;
    local bit [BIT_W-1:0] committed_col_bit[MAX_SPARE_COLS];
    local bit [MAX_SPARE_ROWS-1:0] free_row;
    local bit [MAX_SPARE_COLS-1:0] free_col;
    local int unsigned fail_line[$];  // distinct failing lines
    local bit [DATA_W-1:0] fail_bits[$];  // failing bits of each, all words merged

    // PARTIAL REPAIR
    local bit [MAX_SPARE_ROWS-1:0] new_row;
    local bit [ROW_W-1:0] new_row_addr[MAX_SPARE_ROWS];
    local bit [MAX_SPARE_COLS-1:0] new_col;
    local bit [BIT_W-1:0] new_col_bit[MAX_SPARE_COLS];
    local bit [DATA_W-1:0] col_any;  // bits supplied by some enabled column
    local bit [DATA_W-1:0] col_new;  // bits supplied by a new column

    // LINES
    // A failing word is named by its line. Each spare row holds 2^row_seg_bits elements, and an
    // element replaces the cells of one line: the word's port row and the top row_seg_bits bits
    // of its column field. Without row segments the line is the port row.
    static function int unsigned line_of(type_entry_t e, bit [ADDR_W-1:0] addr);
      int unsigned row_bits;
      int unsigned col_bits;
      int unsigned row;
      int unsigned col;

      row_bits = int'(e.addr_bits) - int'(e.col_bits);
      col_bits = e.col_bits;
      if (e.col_high) begin
        row = addr & ((1 << row_bits) - 1);
        col = (addr >> row_bits) & ((1 << col_bits) - 1);
      end else begin
        row = (addr >> col_bits) & ((1 << row_bits) - 1);
        col = addr & ((1 << col_bits) - 1);
      end
      return (row << e.row_seg_bits) | (col >> (col_bits - e.row_seg_bits));
    endfunction

    static function int unsigned lines_of(type_entry_t e);
      return 1 << (int'(e.addr_bits) - int'(e.col_bits) + int'(e.row_seg_bits));
    endfunction

    // SOLVE
    // Named solve_map because solve is a reserved word in SystemVerilog. Word k of the map is
    // lines[k] with failing bits vecs[k].
    function bit solve_map(type_entry_t e, bit [3:0] row_good, bit [1:0] col_good, repair_state_t st,
                           int unsigned lines[$], bit [143:0] vecs[$]);
      bit found;

      repair = '0;
      nodes = 0;
      if (!load_case(e, row_good, col_good, st, lines, vecs)) return 0;
      new_row = '0;
      new_col = '0;
      foreach (new_row_addr[i]) new_row_addr[i] = '0;
      foreach (new_col_bit[j]) new_col_bit[j] = '0;

      found = search();
      if (!found) return 0;

      for (int i = 0; i < MAX_SPARE_ROWS; i++) begin
        repair.row_en[i] = new_row[i];
        repair.row_addr[i] = new_row[i] ? new_row_addr[i] : '0;
      end
      for (int j = 0; j < MAX_SPARE_COLS; j++) begin
        repair.col_en[j] = new_col[j];
        repair.col_bit[j] = new_col[j] ? new_col_bit[j] : '0;
      end
      return 1;
    endfunction

    // CHECK A GIVEN REPAIR
    // This walks every failing cell and every spare by index and shares no code with the search,
    // so the random cross-check does not lean on the search's bit masks.
    function bit check_repair(type_entry_t e, bit [3:0] row_good, bit [1:0] col_good, repair_state_t st,
                              int unsigned lines[$], bit [143:0] vecs[$], repair_state_t repair_in);
      int unsigned rs;
      int unsigned cs;
      int unsigned lines_total;
      int unsigned width;

      reason = "";
      if (!type_entry_valid(e)) return refuse("invalid type entry");
      if (lines.size() != vecs.size()) return refuse("lines and vectors differ in number");
      rs = e.spare_rows;
      cs = e.spare_cols;
      lines_total = lines_of(e);
      width = e.width;

      if (repair_in.row_committed != '0 || repair_in.col_committed != '0)
        return refuse("committed flag set in a repair");

      for (int i = 0; i < MAX_SPARE_ROWS; i++) begin
        if (!repair_in.row_en[i]) continue;
        if (i >= rs) return refuse($sformatf("spare row %0d not present", i));
        if (!row_good[i]) return refuse($sformatf("spare row %0d is bad", i));
        if (st.row_en[i] && st.row_committed[i]) return refuse($sformatf("spare row %0d is committed", i));
        if (repair_in.row_addr[i] >= lines_total) return refuse($sformatf("spare row %0d line out of range", i));
      end
      for (int j = 0; j < MAX_SPARE_COLS; j++) begin
        if (!repair_in.col_en[j]) continue;
        if (j >= cs) return refuse($sformatf("spare column %0d not present", j));
        if (!col_good[j]) return refuse($sformatf("spare column %0d is bad", j));
        if (st.col_en[j] && st.col_committed[j]) return refuse($sformatf("spare column %0d is committed", j));
        if (repair_in.col_bit[j] >= width) return refuse($sformatf("spare column %0d bit out of range", j));
      end

      foreach (lines[k]) begin
        if (lines[k] >= lines_total) return refuse($sformatf("failing line %0d out of range", lines[k]));
        for (int b = 0; b < int'(width); b++) begin
          int supplier;
          bit supplier_new;

          if (!vecs[k][b]) continue;
          supplier = -1;
          supplier_new = 0;

          // columns first, the highest index wins
          for (int j = 0; j < int'(cs); j++) begin
            if (st.col_en[j] && st.col_committed[j] && st.col_bit[j] == b) begin
              supplier = j;
              supplier_new = 0;
            end else if (repair_in.col_en[j] && repair_in.col_bit[j] == b) begin
              supplier = j;
              supplier_new = 1;
            end
          end

          // then rows
          if (supplier < 0) begin
            for (int i = 0; i < int'(rs); i++) begin
              if (st.row_en[i] && st.row_committed[i] && st.row_addr[i] == lines[k]) begin
                supplier = i;
                supplier_new = 0;
              end else if (repair_in.row_en[i] && repair_in.row_addr[i] == lines[k]) begin
                supplier = i;
                supplier_new = 1;
              end
            end
          end

          if (!supplier_new) return refuse($sformatf("cell at line %0d bit %0d not fixed", lines[k], b));
        end
      end
      return 1;
    endfunction

    // CASE SETUP
    local function bit load_case(type_entry_t e, bit [3:0] row_good, bit [1:0] col_good, repair_state_t st,
                                 int unsigned lines[$], bit [143:0] vecs[$]);
      int slot_of_line[int unsigned];

      if (!type_entry_valid(e)) begin
        $error("solver: invalid type entry %h", e);
        return 0;
      end
      if (lines.size() != vecs.size()) begin
        $error("solver: %0d lines against %0d vectors", lines.size(), vecs.size());
        return 0;
      end
      spare_rows = e.spare_rows;
      spare_cols = e.spare_cols;
      line_count = lines_of(e);
      width_mask = '0;
      for (int b = 0; b < int'(e.width); b++) width_mask[b] = 1'b1;

      for (int i = 0; i < MAX_SPARE_ROWS; i++) begin
        committed_row[i] = i < spare_rows && st.row_en[i] && st.row_committed[i];
        committed_row_addr[i] = st.row_addr[i];
        free_row[i] = i < spare_rows && row_good[i] && !committed_row[i];
      end
      for (int j = 0; j < MAX_SPARE_COLS; j++) begin
        committed_col[j] = j < spare_cols && st.col_en[j] && st.col_committed[j];
        committed_col_bit[j] = st.col_bit[j];
        free_col[j] = j < spare_cols && col_good[j] && !committed_col[j];
      end

      // merge words per line
      fail_line.delete();
      fail_bits.delete();
      foreach (lines[k]) begin
        bit [DATA_W-1:0] bits;

        if (lines[k] >= line_count) begin
          $error("solver: failing line %0d out of range", lines[k]);
          return 0;
        end
        bits = vecs[k] & width_mask;
        if (bits == '0) continue;
        if (slot_of_line.exists(lines[k])) begin
          fail_bits[slot_of_line[lines[k]]] |= bits;
        end else begin
          slot_of_line[lines[k]] = fail_line.size();
          fail_line.push_back(lines[k]);
          fail_bits.push_back(bits);
        end
      end
      return 1;
    endfunction

    // SUPPLY
    local function void column_supply();
      col_any = '0;
      col_new = '0;
      for (int j = 0; j < MAX_SPARE_COLS; j++) begin
        int unsigned b;

        if (committed_col[j]) b = committed_col_bit[j];
        else if (new_col[j]) b = new_col_bit[j];
        else continue;
        if (b >= DATA_W) continue;
        col_any[b] = 1'b1;
        col_new[b] = new_col[j];
      end
    endfunction

    local function bit line_supplied_new(int unsigned line);
      bit supplied_new;

      supplied_new = 0;
      for (int i = 0; i < MAX_SPARE_ROWS; i++) begin
        if (committed_row[i] && committed_row_addr[i] == line) supplied_new = 0;
        else if (new_row[i] && new_row_addr[i] == line) supplied_new = 1;
      end
      return supplied_new;
    endfunction

    local function bit [DATA_W-1:0] open_bits(int slot);
      bit [DATA_W-1:0] fixed;

      fixed = col_new;
      if (line_supplied_new(fail_line[slot])) fixed |= ~col_any;
      return fail_bits[slot] & ~fixed;
    endfunction

    // SEARCH
    // Every solution gives the chosen cell a new spare as its supplier, either a column on its
    // bit or a row element on its line. Branching on that spare, and dropping a branch where it
    // does not supply the cell, loses no solution, because adding new spares never unfixes a
    // fixed cell.
    local function bit search();
      int slot;
      int unsigned line;
      int unsigned bit_index;
      bit [DATA_W-1:0] open;

      nodes++;
      column_supply();
      slot = -1;
      foreach (fail_line[s]) begin
        open = open_bits(s);
        if (open != '0) begin
          slot = s;
          break;
        end
      end
      if (slot < 0) return 1;

      line = fail_line[slot];
      bit_index = 0;
      while (!open[bit_index]) bit_index++;

      // new row element on the cell's line
      for (int i = 0; i < int'(spare_rows); i++) begin
        if (!free_row[i] || new_row[i]) continue;
        new_row[i] = 1'b1;
        new_row_addr[i] = ROW_W'(line);
        column_supply();
        open = open_bits(slot);
        if (!open[bit_index] && search()) return 1;
        new_row[i] = 1'b0;
        new_row_addr[i] = '0;
      end

      // new column on the cell's bit
      for (int j = 0; j < int'(spare_cols); j++) begin
        if (!free_col[j] || new_col[j]) continue;
        new_col[j] = 1'b1;
        new_col_bit[j] = BIT_W'(bit_index);
        column_supply();
        open = open_bits(slot);
        if (!open[bit_index] && search()) return 1;
        new_col[j] = 1'b0;
        new_col_bit[j] = '0;
      end
      return 0;
    endfunction

    local function bit refuse(string why);
      reason = why;
      return 0;
    endfunction

  endclass

endpackage
