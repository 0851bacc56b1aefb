// Hand-worked and brute-force checks of the exhaustive repair solver.
module tb_solver;
  import tj_pkg::*;
  import tj_solver_pkg::*;

  localparam int RANDOM_CASES = 3000;
  localparam int LARGE_CASES = 400;
  localparam int SEGMENT_CASES = 2000;

  tj_solver solver;
  int unsigned rows[$];
  bit [143:0] vecs[$];
  int checks;
  int failures;
  string first_failure;

  // HELPERS
  function automatic type_entry_t small_type(int unsigned spare_rows, int unsigned spare_cols);
    type_entry_t e;

    e = '0;
    e.addr_bits = 4'd8;  // 64 rows of 16 bits, mux 4
    e.col_bits = 3'd2;
    e.width = 8'd16;
    e.latency = 2'd1;
    e.spare_rows = 3'(spare_rows);
    e.spare_cols = 2'(spare_cols);
    return e;
  endfunction

  // 256 words of 16 bits at mux 8 (32 rows) or mux 16 (16 rows), with S row segments
  function automatic type_entry_t segment_type(int unsigned col_bits, int unsigned row_seg_bits,
                                               int unsigned spare_rows, int unsigned spare_cols);
    type_entry_t e;

    e = small_type(spare_rows, spare_cols);
    e.col_bits = 3'(col_bits);
    e.row_seg_bits = 2'(row_seg_bits);
    return e;
  endfunction

  function automatic bit [143:0] at(int unsigned b);
    return 144'(1) << b;
  endfunction

  function automatic repair_state_t no_state();
    return '0;
  endfunction

  function void note(string name, string what);
    failures++;
    $display("solver case %s: %s", name, what);
    if (first_failure == "") first_failure = {name, ": ", what};
  endfunction

  function void clear_map();
    rows.delete();
    vecs.delete();
  endfunction

  function void add(int unsigned row, bit [143:0] vec);
    rows.push_back(row);
    vecs.push_back(vec);
  endfunction

  function bit expect_solve(string name, bit expected, type_entry_t e, bit [3:0] row_good, bit [1:0] col_good,
                            repair_state_t st);
    bit got;

    checks++;
    got = solver.solve_map(e, row_good, col_good, st, rows, vecs);
    if (got != expected) begin
      note(name, $sformatf("solve gave %0d, expected %0d", got, expected));
      return 0;
    end
    if (got && !solver.check_repair(e, row_good, col_good, st, rows, vecs, solver.repair)) begin
      note(name, {"own repair refused: ", solver.reason});
      return 0;
    end
    return 1;
  endfunction

  function void expect_check(string name, bit expected, type_entry_t e, bit [3:0] row_good, bit [1:0] col_good,
                             repair_state_t st, repair_state_t repair);
    bit got;

    checks++;
    got = solver.check_repair(e, row_good, col_good, st, rows, vecs, repair);
    if (got != expected) note(name, $sformatf("check_repair gave %0d (%s), expected %0d", got, solver.reason, expected));
  endfunction

  function void expect_repair(string name, bit [3:0] row_en, bit [1:0] col_en);
    checks++;
    if (solver.repair.row_en != row_en || solver.repair.col_en != col_en)
      note(name, $sformatf("repair uses rows %b columns %b, expected rows %b columns %b",
                           solver.repair.row_en, solver.repair.col_en, row_en, col_en));
  endfunction

  // HAND-WORKED CASES
  task automatic hand_cases();
    type_entry_t e;
    repair_state_t st;
    repair_state_t r;

    // rows only: four failing rows, one of them with several words and bits
    e = small_type(4, 0);
    clear_map();
    add(3, at(0) | at(5));
    add(7, at(2));
    add(9, 144'hFFFE);
    add(12, at(4));
    add(3, at(8));
    void'(expect_solve("rows_only", 1, e, 4'hF, 2'b00, no_state()));
    r = '0;
    r.row_en = 4'hF;
    r.row_addr[0] = 3;
    r.row_addr[1] = 7;
    r.row_addr[2] = 9;
    r.row_addr[3] = 12;
    expect_check("rows_only_hand", 1, e, 4'hF, 2'b00, no_state(), r);
    add(20, at(0));
    void'(expect_solve("rows_only_fifth_row", 0, e, 4'hF, 2'b00, no_state()));

    // columns only
    e = small_type(0, 2);
    clear_map();
    add(1, at(3));
    add(2, at(3));
    add(40, at(3));
    add(5, at(11));
    if (expect_solve("cols_only", 1, e, 4'h0, 2'b11, no_state())) expect_repair("cols_only", 4'b0000, 2'b11);
    add(7, at(6));
    void'(expect_solve("cols_only_third_bit", 0, e, 4'h0, 2'b11, no_state()));

    // mixed: column on bit 0, rows 1 and 4
    e = small_type(2, 1);
    clear_map();
    add(1, at(0) | at(7));
    add(2, at(0));
    add(3, at(0));
    add(4, at(9));
    if (expect_solve("mixed", 1, e, 4'h3, 2'b01, no_state())) expect_repair("mixed", 4'b0011, 2'b01);
    r = '0;
    r.col_en = 2'b01;
    r.col_bit[0] = 0;
    r.row_en = 4'b0001;
    r.row_addr[0] = 1;
    expect_check("mixed_row_4_missing", 0, e, 4'h3, 2'b01, no_state(), r);
    r.row_en = 4'b0011;
    r.row_addr[1] = 4;
    expect_check("mixed_hand", 1, e, 4'h3, 2'b01, no_state(), r);
    add(5, at(10));
    void'(expect_solve("mixed_third_row", 0, e, 4'h3, 2'b01, no_state()));

    // must-repair: row 6 has more failing bits than there are columns
    e = small_type(1, 2);
    clear_map();
    add(6, at(1) | at(2) | at(3));
    add(10, at(8));
    add(11, at(8));
    add(12, at(9));
    if (expect_solve("must_repair", 1, e, 4'h1, 2'b11, no_state())) begin
      expect_repair("must_repair", 4'b0001, 2'b11);
      if (solver.repair.row_addr[0] != 6) note("must_repair", "row not on row 6");
      if (!(solver.repair.col_bit[0] == 8 && solver.repair.col_bit[1] == 9) &&
          !(solver.repair.col_bit[0] == 9 && solver.repair.col_bit[1] == 8))
        note("must_repair", "columns not on bits 8 and 9");
    end
    add(13, at(10));
    void'(expect_solve("must_repair_over", 0, e, 4'h1, 2'b11, no_state()));

    // more failing bits in one word than spare columns
    e = small_type(0, 2);
    clear_map();
    add(30, at(0) | at(2) | at(4) | at(6) | at(8));
    void'(expect_solve("wide_word_cols", 0, e, 4'h0, 2'b11, no_state()));
    e = small_type(1, 2);
    if (expect_solve("wide_word_row", 1, e, 4'h1, 2'b11, no_state())) expect_repair("wide_word_row", 4'b0001, 2'b00);
    e.addr_bits = 4'd13;  // 2,048 rows of 144 bits
    e.col_bits = 3'd2;
    e.width = 8'd144;
    e.spare_rows = 3'd0;
    clear_map();
    add(2047, at(0) | at(71) | at(143));
    void'(expect_solve("wide_word_144", 0, e, 4'h0, 2'b11, no_state()));
    e.spare_rows = 3'd1;
    void'(expect_solve("wide_word_144_row", 1, e, 4'h1, 2'b11, no_state()));
    e.spare_rows = 3'd0;
    e.spare_cols = 2'd1;
    clear_map();
    add(0, at(143));
    add(1500, at(143));
    if (expect_solve("bit_143", 1, e, 4'h0, 2'b01, no_state()) && solver.repair.col_bit[0] != 143)
      note("bit_143", "column not on bit 143");

    // bad spares
    e = small_type(4, 0);
    clear_map();
    add(1, at(0));
    add(2, at(0));
    add(3, at(0));
    add(4, at(0));
    void'(expect_solve("bad_row_all_needed", 0, e, 4'b1110, 2'b00, no_state()));
    void'(expect_solve("all_rows_good", 1, e, 4'b1111, 2'b00, no_state()));
    clear_map();
    add(1, at(0));
    add(2, at(0));
    add(3, at(0));
    if (expect_solve("bad_row_skipped", 1, e, 4'b1101, 2'b00, no_state()))
      expect_repair("bad_row_skipped", 4'b1101, 2'b00);
    r = '0;
    r.row_en = 4'b0111;
    r.row_addr[0] = 1;
    r.row_addr[1] = 2;
    r.row_addr[2] = 3;
    expect_check("bad_row_used", 0, e, 4'b1101, 2'b00, no_state(), r);
    e = small_type(2, 0);
    r.row_en = 4'b1000;
    r.row_addr[3] = 1;
    expect_check("row_not_present", 0, e, 4'b1111, 2'b00, no_state(), r);
    e = small_type(0, 2);
    clear_map();
    add(1, at(3));
    add(2, at(4));
    void'(expect_solve("bad_col", 0, e, 4'h0, 2'b01, no_state()));
    clear_map();
    add(1, at(3));
    if (expect_solve("bad_col_skipped", 1, e, 4'h0, 2'b01, no_state())) expect_repair("bad_col_skipped", 4'b0000, 2'b01);
    r = '0;
    r.col_en = 2'b10;
    r.col_bit[1] = 3;
    expect_check("bad_col_used", 0, e, 4'h0, 2'b01, no_state(), r);
    r.col_bit[1] = 16;
    expect_check("col_bit_out_of_range", 0, e, 4'h0, 2'b11, no_state(), r);

    // committed row 1 on row 20 goes bad: only rows 2 and 3 outrank it
    e = small_type(4, 0);
    st = '0;
    st.row_en[1] = 1'b1;
    st.row_committed[1] = 1'b1;
    st.row_addr[1] = 20;
    clear_map();
    add(20, at(5));
    if (expect_solve("committed_row_replaced", 1, e, 4'hF, 2'b00, st)) begin
      if (solver.repair.row_en[1] || solver.repair.row_en[0]) note("committed_row_replaced", "replacement below index 2");
      if (solver.repair.row_en[3:2] == 2'b00) note("committed_row_replaced", "no replacement row");
    end
    void'(expect_solve("committed_row_no_higher", 0, e, 4'b0011, 2'b00, st));
    r = '0;
    r.row_en[0] = 1'b1;
    r.row_addr[0] = 20;
    expect_check("committed_row_lower_index", 0, e, 4'hF, 2'b00, st, r);
    r = '0;
    r.row_en[1] = 1'b1;
    r.row_addr[1] = 20;
    expect_check("committed_row_reused", 0, e, 4'hF, 2'b00, st, r);
    r = '0;
    r.row_en[3] = 1'b1;
    r.row_addr[3] = 20;
    expect_check("committed_row_index_3", 1, e, 4'hF, 2'b00, st, r);
    e = small_type(4, 1);
    if (expect_solve("committed_row_by_column", 1, e, 4'b0011, 2'b01, st))
      expect_repair("committed_row_by_column", 4'b0000, 2'b01);

    // leftover uncommitted spare row 0 on row 33 is free again
    e = small_type(4, 0);
    st.row_en[0] = 1'b1;
    st.row_addr[0] = 33;
    clear_map();
    add(33, at(1));
    add(20, at(5));
    void'(expect_solve("leftover_row_free", 1, e, 4'hF, 2'b00, st));

    // two committed rows go bad and compete for the rows above them
    st = '0;
    st.row_en = 4'b0110;
    st.row_committed = 4'b0110;
    st.row_addr[1] = 20;
    st.row_addr[2] = 21;
    clear_map();
    add(20, at(5));
    add(21, at(6));
    void'(expect_solve("two_committed_rows", 0, e, 4'hF, 2'b00, st));
    e = small_type(4, 1);
    void'(expect_solve("two_committed_rows_column", 1, e, 4'hF, 2'b01, st));
    e = small_type(4, 0);
    st.row_en = 4'b0101;
    st.row_committed = 4'b0101;
    st.row_addr[0] = 20;
    st.row_addr[2] = 21;
    if (expect_solve("two_committed_rows_hall", 1, e, 4'hF, 2'b00, st)) begin
      expect_repair("two_committed_rows_hall", 4'b1010, 2'b00);
      if (solver.repair.row_addr[3] != 21 || solver.repair.row_addr[1] != 20)
        note("two_committed_rows_hall", "rows not 1 on 20 and 3 on 21");
    end

    // committed row on row 50 goes bad and a column covers it
    e = small_type(1, 1);
    st = '0;
    st.row_en[0] = 1'b1;
    st.row_committed[0] = 1'b1;
    st.row_addr[0] = 50;
    clear_map();
    add(50, at(9));
    if (expect_solve("committed_row_column_only", 1, e, 4'h1, 2'b01, st) && solver.repair.col_bit[0] != 9)
      note("committed_row_column_only", "column not on bit 9");

    // committed column 0 on bit 7 goes bad: only column 1 outranks it, rows never do
    e = small_type(2, 2);
    st = '0;
    st.col_en[0] = 1'b1;
    st.col_committed[0] = 1'b1;
    st.col_bit[0] = 7;
    clear_map();
    add(3, at(7));
    add(9, at(7));
    if (expect_solve("committed_col0_replaced", 1, e, 4'h3, 2'b11, st)) begin
      expect_repair("committed_col0_replaced", 4'b0000, 2'b10);
      if (solver.repair.col_bit[1] != 7) note("committed_col0_replaced", "column 1 not on bit 7");
    end
    void'(expect_solve("committed_col0_col1_bad", 0, e, 4'h3, 2'b01, st));
    r = '0;
    r.row_en = 4'b0011;
    r.row_addr[0] = 3;
    r.row_addr[1] = 9;
    expect_check("committed_col0_rows", 0, e, 4'h3, 2'b11, st, r);

    // committed row and committed column 0 meet on one failing cell
    st.row_en[0] = 1'b1;
    st.row_committed[0] = 1'b1;
    st.row_addr[0] = 20;
    st.col_bit[0] = 5;
    clear_map();
    add(20, at(5));
    void'(expect_solve("committed_row_and_col", 1, e, 4'h3, 2'b11, st));
    void'(expect_solve("committed_row_and_col_bad", 0, e, 4'h3, 2'b01, st));

    // committed column 1 goes bad
    e = small_type(4, 2);
    st = '0;
    st.col_en[1] = 1'b1;
    st.col_committed[1] = 1'b1;
    st.col_bit[1] = 2;
    clear_map();
    add(5, at(2));
    void'(expect_solve("committed_col1", 0, e, 4'hF, 2'b11, st));
    clear_map();
    add(5, at(3));
    void'(expect_solve("committed_col1_other_bit", 1, e, 4'hF, 2'b11, st));

    // no spares, and empty maps
    e = small_type(0, 0);
    clear_map();
    if (expect_solve("no_spares_no_fail", 1, e, 4'h0, 2'b00, no_state())) expect_repair("no_spares_no_fail", 4'h0, 2'b00);
    add(0, at(0));
    void'(expect_solve("no_spares", 0, e, 4'h0, 2'b00, no_state()));
    e = small_type(4, 2);
    clear_map();
    if (expect_solve("empty_map", 1, e, 4'hF, 2'b11, no_state())) expect_repair("empty_map", 4'h0, 2'b00);

    // malformed repairs
    clear_map();
    add(1, at(1));
    r = '0;
    r.row_en[0] = 1'b1;
    r.row_addr[0] = 1;
    r.row_committed[0] = 1'b1;
    expect_check("repair_with_committed_flag", 0, e, 4'hF, 2'b11, no_state(), r);
    r.row_committed = '0;
    expect_check("repair_plain", 1, e, 4'hF, 2'b11, no_state(), r);
    r.row_addr[0] = 64;
    expect_check("row_out_of_range", 0, e, 4'hF, 2'b11, no_state(), r);
  endtask

  // ROW SEGMENTS
  // Lines are worked out by hand: at mux 8 with S = 2 a port row r has lines 2r (columns 0 to
  // 3) and 2r + 1 (columns 4 to 7), at mux 16 with S = 4 lines 4r to 4r + 3.
  task automatic segment_cases();
    type_entry_t e;
    repair_state_t st;
    repair_state_t r;

    // line formation, both column placements
    e = segment_type(3, 1, 2, 0);
    checks++;
    if (tj_solver::line_of(e, 13'h5B) != 22 || tj_solver::line_of(e, 13'h5E) != 23 || tj_solver::lines_of(e) != 64)
      note("lines_s2", "port 0x5B is row 11 column 3, line 22, and 0x5E line 23 of 64");
    e.col_high = 1'b1;
    checks++;
    if (tj_solver::line_of(e, 13'h5B) != 54 || tj_solver::line_of(e, 13'hFB) != 55)
      note("lines_s2_high", "port 0x5B is row 27 column 2, line 54, and 0xFB column 7, line 55");
    e = segment_type(4, 2, 4, 0);
    checks++;
    if (tj_solver::line_of(e, 13'h5B) != 22 || tj_solver::lines_of(e) != 64)
      note("lines_s4", "port 0x5B is row 5 column 11, line 22 of 64");
    e.col_high = 1'b1;
    checks++;
    if (tj_solver::line_of(e, 13'h5B) != 45) note("lines_s4_high", "port 0x5B is row 11 column 5, line 45");
    e = small_type(2, 0);
    checks++;
    if (tj_solver::line_of(e, 13'h5B) != 22 || tj_solver::lines_of(e) != 64)
      note("lines_s1", "without row segments the line is the port row");

    // a defect along columns 0 to 3 of row 7 is line 14 alone and takes one element
    e = segment_type(3, 1, 2, 0);
    clear_map();
    for (int col = 0; col < 4; col++) add(14, at(2) | at(col + 8));
    if (expect_solve("s2_part_of_row", 1, e, 4'h3, 2'b00, no_state())) begin
      checks++;
      if ($countones(solver.repair.row_en) != 1 ||
          solver.repair.row_addr[solver.repair.row_en[1] ? 1 : 0] != 14)
        note("s2_part_of_row", "not one element on line 14");
    end
    void'(expect_solve("s2_part_of_row_one_good", 1, e, 4'h2, 2'b00, no_state()));

    // two defects in the two segments of row 7 take both elements of the one spare row
    clear_map();
    add(14, at(1));
    add(15, at(9));
    if (expect_solve("s2_two_segments", 1, e, 4'h3, 2'b00, no_state())) begin
      expect_repair("s2_two_segments", 4'b0011, 2'b00);
      checks++;
      if (!(solver.repair.row_addr[0] == 14 && solver.repair.row_addr[1] == 15) &&
          !(solver.repair.row_addr[0] == 15 && solver.repair.row_addr[1] == 14))
        note("s2_two_segments", "elements not on lines 14 and 15");
    end
    r = '0;
    r.row_en = 4'b0011;
    r.row_addr[0] = 15;
    r.row_addr[1] = 14;
    expect_check("s2_two_segments_hand", 1, e, 4'h3, 2'b00, no_state(), r);
    r.row_addr[0] = 14;
    expect_check("s2_one_line_twice", 0, e, 4'h3, 2'b00, no_state(), r);

    // a third line is one too many for two elements, and one bad element leaves one line only
    add(18, at(0));
    void'(expect_solve("s2_three_lines", 0, e, 4'h3, 2'b00, no_state()));
    clear_map();
    add(14, at(1));
    add(15, at(9));
    void'(expect_solve("s2_two_segments_one_bad", 0, e, 4'h1, 2'b00, no_state()));

    // a spare column on the shared bit still covers both segments
    e = segment_type(3, 1, 2, 1);
    clear_map();
    add(14, at(5));
    add(15, at(5));
    add(18, at(5));
    void'(expect_solve("s2_column_over_segments", 1, e, 4'h3, 2'b01, no_state()));
    if (expect_solve("s2_column_only", 1, e, 4'h0, 2'b01, no_state()))
      expect_repair("s2_column_only", 4'b0000, 2'b01);
    void'(expect_solve("s2_three_lines_no_column", 0, e, 4'h3, 2'b00, no_state()));

    // a defect across the segment boundary (columns 3 and 4 of row 9) is lines 18 and 19
    e = segment_type(3, 1, 2, 0);
    clear_map();
    add(18, at(0) | at(1));
    add(19, at(0) | at(1));
    if (expect_solve("s2_across_boundary", 1, e, 4'h3, 2'b00, no_state()))
      expect_repair("s2_across_boundary", 4'b0011, 2'b00);
    void'(expect_solve("s2_across_boundary_one_bad", 0, e, 4'h2, 2'b00, no_state()));

    // S = 4: four lines of one port row take the four elements of the one spare row, and a
    // bad element from the spare test leaves three
    e = segment_type(4, 2, 4, 0);
    clear_map();
    for (int j = 0; j < 4; j++) add(20 + j, at(j));
    if (expect_solve("s4_whole_row", 1, e, 4'hF, 2'b00, no_state())) expect_repair("s4_whole_row", 4'b1111, 2'b00);
    void'(expect_solve("s4_whole_row_one_bad", 0, e, 4'b1011, 2'b00, no_state()));
    clear_map();
    add(20, at(0));
    add(27, at(3));
    add(63, at(15));
    if (expect_solve("s4_three_rows_one_bad", 1, e, 4'b1011, 2'b00, no_state()))
      expect_repair("s4_three_rows_one_bad", 4'b1011, 2'b00);

    // committed element 1 on line 21: a fail on line 20 beside it takes any free element, a
    // fail on line 21 only an element above 1
    e = segment_type(3, 1, 4, 0);
    st = '0;
    st.row_en[1] = 1'b1;
    st.row_committed[1] = 1'b1;
    st.row_addr[1] = 21;
    clear_map();
    add(20, at(4));
    if (expect_solve("s2_committed_neighbour", 1, e, 4'b0011, 2'b00, st))
      expect_repair("s2_committed_neighbour", 4'b0001, 2'b00);
    add(21, at(4));
    void'(expect_solve("s2_committed_line_low_only", 0, e, 4'b0011, 2'b00, st));
    if (expect_solve("s2_committed_line_replaced", 1, e, 4'b0111, 2'b00, st))
      expect_repair("s2_committed_line_replaced", 4'b0101, 2'b00);
    r = '0;
    r.row_en = 4'b0101;
    r.row_addr[0] = 21;
    r.row_addr[2] = 20;
    expect_check("s2_committed_line_under", 0, e, 4'b0111, 2'b00, st, r);
    r.row_addr[0] = 20;
    r.row_addr[2] = 21;
    expect_check("s2_committed_line_over", 1, e, 4'b0111, 2'b00, st, r);
    r.row_addr[2] = 64;
    expect_check("s2_line_out_of_range", 0, e, 4'b0111, 2'b00, st, r);
  endtask

  // BRUTE FORCE
  // Tries every assignment of the present spares to the failing rows and bits, or off. A spare
  // placed anywhere else fixes no failing cell, so these candidates are enough.
  function automatic bit brute_force(type_entry_t e, bit [3:0] row_good, bit [1:0] col_good, repair_state_t st,
                                     int unsigned row_pool[$], int unsigned bit_pool[$]);
    int unsigned total;
    repair_state_t r;

    total = 1;
    for (int i = 0; i < int'(e.spare_rows); i++) total *= row_pool.size() + 1;
    for (int j = 0; j < int'(e.spare_cols); j++) total *= bit_pool.size() + 1;
    for (int unsigned code = 0; code < total; code++) begin
      int unsigned rest;

      rest = code;
      r = '0;
      for (int i = 0; i < int'(e.spare_rows); i++) begin
        int unsigned pick;

        pick = rest % (row_pool.size() + 1);
        rest = rest / (row_pool.size() + 1);
        if (pick != 0) begin
          r.row_en[i] = 1'b1;
          r.row_addr[i] = ROW_W'(row_pool[pick-1]);
        end
      end
      for (int j = 0; j < int'(e.spare_cols); j++) begin
        int unsigned pick;

        pick = rest % (bit_pool.size() + 1);
        rest = rest / (bit_pool.size() + 1);
        if (pick != 0) begin
          r.col_en[j] = 1'b1;
          r.col_bit[j] = BIT_W'(bit_pool[pick-1]);
        end
      end
      if (solver.check_repair(e, row_good, col_good, st, rows, vecs, r)) return 1;
    end
    return 0;
  endfunction

  // RANDOM CROSS-CHECK
  // Cases from RANDOM_CASES on take S = 2 at mux 8 or S = 4 at mux 16, where lines 2r and
  // 2r + 1 (or 4r to 4r + 3) of one port row are drawn together often. They run after the
  // large maps, so the earlier runs keep the draws they had without row segments.
  function automatic type_entry_t random_type(int n);
    int unsigned row_seg_bits;

    if (n < RANDOM_CASES) return small_type($urandom_range(4, 0), $urandom_range(2, 0));
    row_seg_bits = $urandom_range(2, 1);
    return segment_type(row_seg_bits + 2, row_seg_bits, row_seg_bits == 1 ? 2 * $urandom_range(2, 0) :
                        4 * $urandom_range(1, 0), $urandom_range(2, 0));
  endfunction

  function automatic int unsigned random_line(type_entry_t e);
    int unsigned lines;

    lines = tj_solver::lines_of(e);
    if (e.row_seg_bits == 0) return $urandom_range(lines - 1, 0);
    return $urandom_range(1, 0) ? $urandom_range(lines - 1, 0) : $urandom_range(7, 0) + 8;
  endfunction

  task automatic random_cases(int first, int count, string label);
    int repairable;
    int unrepairable;
    int unsigned row_pool[$];
    int unsigned bit_pool[$];

    repairable = 0;
    unrepairable = 0;
    for (int n = first; n < first + count; n++) begin
      type_entry_t e;
      repair_state_t st;
      bit [3:0] row_good;
      bit [1:0] col_good;
      bit solved;
      bit brute;
      int words;

      e = random_type(n);
      row_good = 4'($urandom);
      if ($urandom_range(3, 0) != 0) row_good = 4'hF;
      col_good = 2'($urandom);
      if ($urandom_range(3, 0) != 0) col_good = 2'b11;

      row_pool.delete();
      bit_pool.delete();
      for (int k = $urandom_range(4, 1); k > 0; k--) row_pool.push_back(random_line(e));
      for (int k = $urandom_range(3, 1); k > 0; k--) bit_pool.push_back($urandom_range(15, 0));

      // committed spares and leftovers, mostly on the pools
      st = '0;
      for (int i = 0; i < MAX_SPARE_ROWS; i++) begin
        if ($urandom_range(2, 0) != 0) continue;
        st.row_en[i] = 1'b1;
        st.row_committed[i] = $urandom_range(3, 0) != 0;
        st.row_addr[i] = $urandom_range(1, 0) ? ROW_W'(row_pool[$urandom_range(row_pool.size() - 1, 0)])
                                              : ROW_W'(random_line(e));
      end
      for (int j = 0; j < MAX_SPARE_COLS; j++) begin
        if ($urandom_range(2, 0) != 0) continue;
        st.col_en[j] = 1'b1;
        st.col_committed[j] = $urandom_range(3, 0) != 0;
        st.col_bit[j] = $urandom_range(1, 0) ? BIT_W'(bit_pool[$urandom_range(bit_pool.size() - 1, 0)])
                                             : BIT_W'($urandom_range(15, 0));
      end

      clear_map();
      words = $urandom_range(6, 0);
      for (int w = 0; w < words; w++) begin
        bit [143:0] vec;

        vec = '0;
        foreach (bit_pool[b]) if ($urandom_range(1, 0) != 0) vec[bit_pool[b]] = 1'b1;
        if (vec == '0) vec[bit_pool[0]] = 1'b1;
        add(row_pool[$urandom_range(row_pool.size() - 1, 0)], vec);
      end

      checks++;
      solved = solver.solve_map(e, row_good, col_good, st, rows, vecs);
      brute = brute_force(e, row_good, col_good, st, row_pool, bit_pool);
      if (solved != brute) begin
        note($sformatf("random_%0d", n), $sformatf("solve %0d, brute force %0d (rows %0d cols %0d, %0d words)",
                                                   solved, brute, e.spare_rows, e.spare_cols, words));
      end else if (solved && !solver.check_repair(e, row_good, col_good, st, rows, vecs, solver.repair)) begin
        note($sformatf("random_%0d", n), {"own repair refused: ", solver.reason});
      end
      if (solved) repairable++;
      else unrepairable++;
    end

    // both answers must be common, or the cross-check proves little
    if (repairable < count / 10 || unrepairable < count / 10)
      note({label, "_balance"}, $sformatf("%0d repairable, %0d unrepairable", repairable, unrepairable));
    $display("solver %s cross-check: %0d repairable, %0d unrepairable", label, repairable, unrepairable);
  endtask

  // LARGE MAPS
  // Row, column, cluster and scattered faults on a 1,024 x 72 type. Only a positive answer can be
  // checked here, through the repair the solver returns.
  task automatic large_cases();
    int repairable;

    repairable = 0;
    for (int n = 0; n < LARGE_CASES; n++) begin
      type_entry_t e;
      repair_state_t st;
      int faults;

      e = '0;
      e.addr_bits = 4'd10;
      e.col_bits = 3'd3;
      e.width = 8'd72;
      e.latency = 2'd2;
      e.spare_rows = 3'($urandom_range(4, 0));
      e.spare_cols = 2'($urandom_range(2, 0));
      st = '0;
      if ($urandom_range(1, 0) != 0) begin
        st.row_en[0] = 1'b1;
        st.row_committed[0] = 1'b1;
        st.row_addr[0] = ROW_W'($urandom_range(127, 0));
      end

      clear_map();
      faults = $urandom_range(4, 1);
      for (int f = 0; f < faults; f++) begin
        int unsigned row;
        int unsigned b;

        row = $urandom_range(127, 0);
        b = $urandom_range(71, 0);
        case ($urandom_range(3, 0))
          0: add(row, at(b));
          1: for (int k = 0; k < 8; k++) add(row, at($urandom_range(71, 0)));
          2: for (int k = 0; k < 128; k += $urandom_range(9, 1)) add(k, at(b));
          default: for (int k = 0; k < 3; k++) add((row + k) % 128, at(b) | at((b + 1) % 72));
        endcase
      end

      checks++;
      if (solver.solve_map(e, 4'hF, 2'b11, st, rows, vecs)) begin
        repairable++;
        if (!solver.check_repair(e, 4'hF, 2'b11, st, rows, vecs, solver.repair))
          note($sformatf("large_%0d", n), {"own repair refused: ", solver.reason});
      end
    end
    if (repairable == 0) note("large_balance", "no large map was repairable");
    $display("solver large maps: %0d of %0d repairable", repairable, LARGE_CASES);
  endtask

  // MAIN
  initial begin
    solver = new();
    failures = 0;
    checks = 0;
    first_failure = "";

    hand_cases();
    segment_cases();
    random_cases(0, RANDOM_CASES, "random");
    large_cases();
    random_cases(RANDOM_CASES, SEGMENT_CASES, "segmented");

    if (checks == 0) note("main", "no check ran");
    if (failures == 0) begin
      $display("TEST PASSED: solver");
      $finish;
    end else begin
      $display("TEST FAILED: solver (%0d of %0d checks, first %s)", failures, checks, first_failure);
      $fatal(1);
    end
  end

endmodule
