module tb_model;
  import tj_pkg::*;
  import tj_dv_pkg::*;
  import tj_solver_pkg::*;

  int checks;
  int errors;
  string first_error;

  function automatic void check(bit ok, string what);
    checks++;
    if (ok) return;
    if (errors == 0) first_error = what;
    errors++;
    $display("MISMATCH %s", what);
  endfunction

  function automatic type_entry_t make_type(int addr_bits, int width, int col_bits, int rows, int cols,
                                            bit col_high = 0, int key = 0, int weight = 1, int latency = 1);
    type_entry_t e = '0;
    e.addr_bits = 4'(addr_bits);
    e.width = 8'(width);
    e.col_bits = 3'(col_bits);
    e.latency = 2'(latency);
    e.spare_rows = 3'(rows);
    e.spare_cols = 2'(cols);
    e.col_high = col_high;
    e.row_key = 11'(key);
    e.weight = 8'(weight);
    return e;
  endfunction

  function automatic type_entry_t segment_type(int addr_bits, int width, int col_bits, int row_seg_bits, int rows,
                                               int cols, bit col_high = 0, int key = 0);
    type_entry_t e = make_type(addr_bits, width, col_bits, rows, cols, col_high, key);
    e.row_seg_bits = 2'(row_seg_bits);
    return e;
  endfunction

  function automatic bit [DATA_W-1:0] bits_of(int a, int b = -1, int c = -1);
    bit [DATA_W-1:0] v = '0;
    v[a] = 1'b1;
    if (b >= 0) v[b] = 1'b1;
    if (c >= 0) v[c] = 1'b1;
    return v;
  endfunction

  function automatic march_elem_t pause_element(int count);
    march_elem_t elem = 32'(count);
    elem.pause = 1'b1;
    return elem;
  endfunction

  // ADDRESS MAP
  task automatic test_address_map();
    type_entry_t e = make_type(8, 16, 2, 2, 2, 0, 'h15);
    check(port_row_of(e, 'h5B) == 22 && col_of(e, 'h5B) == 3, "port address 0x5B low column bits");
    check(phys_row_of(e, 22) == 3, "physical row of port row 22 with key 0x15");
    check(port_addr_of(e, 22, 3) == 'h5B, "port address of row 22 column 3");
    e.col_high = 1;
    check(port_row_of(e, 'h5B) == 27 && col_of(e, 'h5B) == 1, "port address 0x5B high column bits");
    check(port_addr_of(e, 27, 1) == 'h5B, "port address of row 27 column 1, high column bits");
  endtask

  // LINES AND ELEMENTS
  // At mux 8 with S = 2 port row r holds lines 2r (columns 0 to 3) and 2r + 1 (columns 4 to 7),
  // at mux 16 with S = 4 lines 4r to 4r + 3.
  task automatic test_lines();
    type_entry_t e = segment_type(8, 16, 3, 1, 4, 0);
    type_entry_t types[$];

    check(line_of(e, 'h5B) == 22 && segment_of(e, 'h5B) == 0, "S = 2: 0x5B is row 11 column 3, line 22");
    check(line_of(e, 'h5E) == 23 && segment_of(e, 'h5E) == 1, "S = 2: 0x5E is row 11 column 6, line 23");
    check(line_count(e) == 64 && seg_positions(e) == 4 && spare_row_count(e) == 2, "S = 2: 64 lines, two spare rows");
    e.col_high = 1;
    check(line_of(e, 'h5B) == 54 && line_of(e, 'hFB) == 55, "S = 2 high column bits: 0x5B line 54, 0xFB line 55");

    e = segment_type(8, 16, 4, 2, 4, 0);
    check(line_of(e, 'h5B) == 22 && segment_of(e, 'h5B) == 2, "S = 4: 0x5B is row 5 column 11, line 22");
    check(spare_row_count(e) == 1 && seg_positions(e) == 4 && seg_count(e) == 4, "S = 4: one spare row");
    e.col_high = 1;
    check(line_of(e, 'h5B) == 45, "S = 4 high column bits: 0x5B is row 11 column 5, line 45");
    e = make_type(8, 16, 2, 2, 0);
    check(line_of(e, 'h5B) == 22 && line_count(e) == 64 && spare_row_count(e) == 2, "S = 1: the line is the port row");

    // the solver forms lines on its own, so the two must agree on every address
    types = '{segment_type(8, 16, 3, 1, 2, 0), segment_type(9, 16, 3, 1, 2, 0, 1), segment_type(10, 8, 4, 2, 4, 0),
              segment_type(10, 8, 4, 2, 4, 0, 1), segment_type(10, 8, 4, 1, 4, 0, 1), make_type(9, 8, 3, 2, 0, 1)};
    foreach (types[k]) begin
      int disagree = 0;
      for (int a = 0; a < (1 << int'(types[k].addr_bits)); a++)
        disagree += line_of(types[k], a) != int'(tj_solver::line_of(types[k], ADDR_W'(a)));
      check(disagree == 0, $sformatf("type %0d: model and solver lines differ on %0d addresses", k, disagree));
    end
  endtask

  // MARCH SEQUENCE
  task automatic test_march();
    tj_march_model march = new();
    type_entry_t e = make_type(8, 16, 4, 2, 0, 0, 'h3);
    march_elem_t elem[32];
    background_t bg[8];
    tj_op_t ops[$];

    foreach (elem[k]) elem[k] = '0;
    foreach (bg[k]) bg[k] = '0;
    bg[1].tile = 32'h0000_FFFF;
    bg[1].invert_odd_row = 1'b1;
    elem[2] = march_element(1'b0, 2, OP_R0, OP_W1);
    elem[2].background = 3'd1;
    elem[3] = pause_element(5);
    elem[4] = march_element(1'b1, 1, OP_W0);
    elem[4].fast_col = 1'b1;

    // up, fast-row, key 3
    march.predict(e, elem, bg, section_range(2, 4), 1'b0, ops);
    check(ops.size() == 512 + 5 + 256, $sformatf("section length %0d", ops.size()));
    check(march.section_cycles(e, elem, section_range(2, 4), 1'b0) == 773, "section cycle count");
    check(ops[0].valid && !ops[0].write && ops[0].compare && ops[0].addr == 'h30 && ops[0].tile == 32'h0000_FFFF,
          "cycle 0: read row 0 column 0 at port 0x30");
    check(ops[1].valid && ops[1].write && !ops[1].compare && ops[1].addr == 'h30 && ops[1].tile == 32'hFFFF_0000,
          "cycle 1: write inverse at 0x30");
    check(ops[2].addr == 'h20 && ops[2].tile == 32'hFFFF_0000 && ops[3].tile == 32'h0000_FFFF,
          "cycles 2 and 3: odd row 1 at port 0x20 inverted");
    check(ops[32].addr == 'h31 && ops[32].tile == 32'h0000_FFFF, "cycle 32: row 0 column 1");
    check(ops[511].addr == 'hCF && ops[511].write, "cycle 511: row 15 column 15 at 0xCF");

    // pause, then down fast-column
    for (int n = 512; n < 517; n++) check(!ops[n].valid, $sformatf("cycle %0d idle in pause", n));
    check(ops[517].valid && ops[517].write && ops[517].addr == 'hCF && ops[517].tile == 0,
          "first down operation at row 15 column 15");
    check(ops[518].addr == 'hCE, "second down operation at row 15 column 14");
    check(ops[517+15].addr == 'hC0 && ops[517+16].addr == 'hDF, "down walk leaves row 15 for row 14");
    check(ops[772].addr == 'h30, "last operation at row 0 column 0");

    // row-map pass over two spare rows, key bypassed
    march.predict(e, elem, bg, section_range(4, 4), 1'b1, ops);
    check(ops.size() == 32, "row-map pass length");
    check(ops[0].addr == 'h1F && ops[31].addr == 'h00, "row-map pass addresses bypass the key");

    // column bits above the row bits
    e.col_high = 1;
    march.predict(e, elem, bg, section_range(2, 2), 1'b0, ops);
    check(ops[2].addr == 'h02 && ops[32].addr == 'h13, "high column bits: row 1 at 0x02, column 1 at 0x13");

    // row-map passes walk Rs/S port rows: two at S = 2, one at S = 4
    e = segment_type(8, 16, 3, 1, 4, 0);
    march.predict(e, elem, bg, section_range(4, 4), 1'b1, ops);
    check(ops.size() == 16 && march.section_cycles(e, elem, section_range(4, 4), 1'b1) == 16,
          "S = 2 row-map pass over two rows of 8");
    check(ops[0].addr == 'h0F && ops[15].addr == 'h00, "S = 2 row-map pass from row 1 column 7 down");
    e = segment_type(8, 16, 4, 2, 4, 0, 0, 'h3);
    march.predict(e, elem, bg, section_range(4, 4), 1'b1, ops);
    check(ops.size() == 16 && ops[0].addr == 'h0F && ops[15].addr == 'h00 && ops[8].addr == 'h07,
          "S = 4 row-map pass over port row 0 alone");
  endtask

  // FAULTS AND CELLS
  task automatic test_faults();
    type_entry_t e = make_type(8, 16, 2, 2, 2, 0, 'h15);
    tj_fault_map map = new();
    tj_mem_store store = new(e, map);
    tj_rport_t port = '0;
    bit [DATA_W-1:0] data;
    bit by_fault;
    bit value;

    void'(map.add_cell(STUCK1, 3, 3, 4));
    void'(map.add_spare_col_cell(STUCK1, 1, 3, 3, 1'b1, 9));
    void'(map.add_spare_row_cell(STUCK0, 1, 3, 0));

    // main cell at physical row 3 column 3 is port address 0x5B
    store.write('h5B, '0, port);
    check(store.read('h5B, port) == bits_of(4), "stuck main cell seen at port 0x5B");
    check(store.read('h5A, port) == '0, "neighbour word clean");
    value = map.cell_value(e, 'h5B, 4, 1'b0, port.rr_en, port.rr_addr, port.rc_en, port.rc_bit, by_fault);
    check(value && by_fault, "cell_value of the stuck main cell");

    // spare row 1 on port row 22 hides it and shows its own stuck-at-0 on bit 0
    port.rr_en[1] = 1'b1;
    port.rr_addr[1] = 22;
    store.write('h5B, 16'hFFFF, port);
    check(store.read('h5B, port) == 16'hFFFE, "spare row 1 supplies port row 22");
    port.rr_en[0] = 1'b1;
    port.rr_addr[0] = 22;
    check(store.read('h5B, port) == 16'hFFFE, "higher spare row wins");

    // spare column 1 on bit 9 is stuck only there
    port.rc_en[1] = 1'b1;
    port.rc_bit[1] = 9;
    store.write('h5B, '0, port);
    check(store.read('h5B, port) == bits_of(9), "spare column 1 stuck when mapped to bit 9");
    port.rc_bit[1] = 1;
    store.write('h5B, '0, port);
    check(store.read('h5B, port) == '0, "spare column 1 clean when mapped to bit 1");
    value = map.cell_value(e, 'h5B, 1, 1'b0, port.rr_en, port.rr_addr, port.rc_en, port.rc_bit, by_fault);
    check(!value && !by_fault, "cell_value of a clean spare column cell");

    // a column supplies the cell even where a row is repaired
    port.rc_en[0] = 1'b1;
    port.rc_bit[0] = 0;
    store.write('h5B, 16'h0001, port);
    check(store.read('h5B, port) == 16'h0001, "spare column 0 supplies bit 0 over spare row 1");

    // patterns expand into cells
    map.clear();
    map.add_row(e, STUCK0, 7);
    check(map.size() == 4 * 16, "whole row is every column and bit");
    map.clear();
    map.add_column(e, STUCK0, 2, 5);
    check(map.size() == 64, "whole column is every row");
    map.clear();
    map.add_cluster(e, STUCK1, 10, 6, 2, 3);
    check(map.size() == 6 && map.faults[0].col == 2 && map.faults[0].bit_index == 1 && map.faults[2].col == 0 &&
          map.faults[2].bit_index == 2, "cluster over bit lines 6 to 8");
    check(cell_key(SPARE_COL, 1, 3, 3, 7) == cell_key(SPARE_COL, 1, 3, 3, 0), "spare column key ignores the bit");
  endtask

  // ANALYZER
  task automatic test_bira();
    tj_bira_model bira = new();
    tj_bira_model formal_size = new(2, 1);
    type_entry_t e = make_type(10, 16, 2, 4, 2);  // 256 rows
    repair_state_t st = '0;
    repair_state_t repair;
    bit ok;
    bit [3:0] rows;
    bit [1:0] cols;
    bit uncovered;

    check(bira.sub.size() == 15 && bira.sub[0].text() == "RRRRCC" && bira.sub[10].text() == "CRRRRC" &&
          bira.sub[14].text() == "CCRRRR", "fifteen strings in order");
    check(formal_size.sub.size() == 3 && formal_size.sub[0].text() == "RRC" && formal_size.sub[2].text() == "CRR",
          "three strings for two rows and one column");

    // one bit in three rows takes one column (string 10)
    bira.load(e, 4'hF, 2'h3, st);
    bira.word(port_addr_of(e, 5, 0), bits_of(3));
    bira.word(port_addr_of(e, 9, 1), bits_of(3));
    bira.word(port_addr_of(e, 12, 2), bits_of(3));
    bira.finish(ok, repair);
    check(ok && bira.winner() == 10 && repair.col_en == 2'b01 && repair.col_bit[0] == 3 && repair.row_en == 0,
          "column repair of bit 3");

    // must-repair row, then a tie won by string 0
    bira.load(e, 4'hF, 2'h3, st);
    bira.word(port_addr_of(e, 7, 0), bits_of(0, 1, 2));
    bira.word(port_addr_of(e, 7, 3), bits_of(5));
    bira.word(port_addr_of(e, 20, 0), bits_of(4));
    bira.finish(ok, repair);
    check(ok && bira.winner() == 0 && repair.row_en == 4'b0011 && repair.row_addr[0] == 7 &&
          repair.row_addr[1] == 20 && repair.col_en == 0, "must-repair row 7, row 20");

    // the same with spare row 0 bad
    bira.load(e, 4'b1110, 2'h3, st);
    bira.word(port_addr_of(e, 7, 0), bits_of(0, 1, 2));
    bira.word(port_addr_of(e, 20, 0), bits_of(4));
    bira.finish(ok, repair);
    check(ok && repair.row_en == 4'b0110 && repair.row_addr[1] == 7 && repair.row_addr[2] == 20,
          "bad spare row 0 skipped");

    // one row and one column cannot cover two must-repair rows
    e = make_type(10, 16, 2, 1, 1);
    bira.load(e, 4'hF, 2'h3, st);
    bira.word(port_addr_of(e, 1, 0), bits_of(0, 1));
    check(!bira.all_failed(), "first must-repair row fits");
    bira.word(port_addr_of(e, 2, 0), bits_of(0, 1));
    bira.finish(ok, repair);
    check(bira.all_failed() && !ok && repair == '0, "second must-repair row fails every string");

    // no spares
    e = make_type(10, 16, 2, 0, 0);
    bira.load(e, 4'hF, 2'h3, st);
    check(!bira.all_failed(), "no spares, no fail yet");
    bira.word(port_addr_of(e, 0, 0), bits_of(15));
    check(bira.all_failed(), "no spares fail on the first word");

    // fail inside committed row 0 (row 100): a replacement row ties with a column and wins
    e = make_type(10, 16, 2, 2, 2);
    st = '0;
    st.row_en[0] = 1'b1;
    st.row_committed[0] = 1'b1;
    st.row_addr[0] = 100;
    bira.load(e, 4'hF, 2'h3, st);
    bira.word(port_addr_of(e, 100, 1), bits_of(9));
    bira.finish(ok, repair);
    check(ok && bira.winner() == 0 && repair.row_en == 4'b0010 && repair.row_addr[1] == 100 && repair.col_en == 0,
          "committed row 0 replaced by spare row 1");

    // with spare row 1 bad, only a column covers it
    bira.load(e, 4'b1101, 2'h3, st);
    bira.word(port_addr_of(e, 100, 1), bits_of(9));
    bira.finish(ok, repair);
    check(ok && bira.winner() == 10 && repair.row_en == 0 && repair.col_en == 2'b01 && repair.col_bit[0] == 9,
          "committed row 0 covered by a new column");

    // committed column 0 on bit 9 replaced by column 1, then a must-repair row
    st = '0;
    st.col_en[0] = 1'b1;
    st.col_committed[0] = 1'b1;
    st.col_bit[0] = 9;
    bira.load(e, 4'hF, 2'h3, st);
    bira.word(port_addr_of(e, 3, 0), bits_of(9));
    bira.word(port_addr_of(e, 4, 0), bits_of(2));
    bira.word(port_addr_of(e, 8, 0), bits_of(9));
    bira.finish(ok, repair);
    check(ok && bira.winner() == 0 && repair.col_en == 2'b10 && repair.col_bit[1] == 9 && repair.row_en == 4'b0001 &&
          repair.row_addr[0] == 4, "committed column 0 replaced, row 4 must-repair");

    // a fail on committed column 1 is unrepairable
    st = '0;
    st.col_en[1] = 1'b1;
    st.col_committed[1] = 1'b1;
    st.col_bit[1] = 9;
    bira.load(e, 4'hF, 2'h3, st);
    bira.word(port_addr_of(e, 3, 0), bits_of(9));
    check(bira.all_failed(), "fail on committed column 1");

    // replacements of committed rows 2 and 0 go to spare rows 3 and 1
    e = make_type(10, 16, 2, 4, 0);
    st = '0;
    st.row_en = 4'b0101;
    st.row_committed = 4'b0101;
    st.row_addr[0] = 40;
    st.row_addr[2] = 50;
    bira.load(e, 4'hF, 2'h0, st);
    bira.word(port_addr_of(e, 50, 0), bits_of(1));
    bira.word(port_addr_of(e, 40, 0), bits_of(1));
    bira.finish(ok, repair);
    check(ok && repair.row_en == 4'b1010 && repair.row_addr[3] == 50 && repair.row_addr[1] == 40,
          "replacement rows above their committed rows");

    // committed rows 1 and 2 with free rows 0 and 3: only one can be replaced
    st.row_en = 4'b0110;
    st.row_committed = 4'b0110;
    st.row_addr[1] = 40;
    st.row_addr[2] = 50;
    st.row_addr[0] = 0;
    bira.load(e, 4'hF, 2'h0, st);
    bira.word(port_addr_of(e, 40, 0), bits_of(1));
    check(!bira.all_failed(), "replacement of committed row 1 fits");
    bira.word(port_addr_of(e, 50, 0), bits_of(1));
    check(bira.all_failed(), "replacement of committed row 2 has no free row above both");

    // verify classification
    e = make_type(10, 16, 2, 2, 2);
    st = '0;
    st.row_en = 4'b0011;
    st.row_addr[0] = 10;
    st.row_addr[1] = 10;
    st.col_en = 2'b11;
    st.col_bit[0] = 3;
    st.col_bit[1] = 3;
    bira.load_verify(e, st);
    bira.verify_word(port_addr_of(e, 10, 2), bits_of(3, 5));
    bira.suspects(rows, cols, uncovered);
    check(rows == 4'b0010 && cols == 2'b10 && !uncovered, "verify suspects: column 1 and row 1");
    bira.verify_word(port_addr_of(e, 11, 0), bits_of(7));
    bira.suspects(rows, cols, uncovered);
    check(rows == 4'b0010 && cols == 2'b10 && uncovered, "verify: fail outside every spare");
  endtask

  // ANALYZER ON LINES
  // Worked by hand from the analyzer's rules. Three failing bits with two spare columns make a
  // word must-repair.
  task automatic test_bira_segments();
    tj_bira_model bira = new();
    type_entry_t e = segment_type(10, 16, 3, 1, 2, 2);  // 128 rows, lines 2r and 2r + 1
    repair_state_t st = '0;
    repair_state_t repair;
    bit ok;
    bit [3:0] rows;
    bit [1:0] cols;
    bit uncovered;

    // a defect along columns 0 to 3 of row 5 is line 10 and takes element 0
    bira.load(e, 4'hF, 2'h3, st);
    for (int col = 0; col < 4; col++) bira.word(port_addr_of(e, 5, col), bits_of(0, 1, 2));
    bira.finish(ok, repair);
    check(ok && repair.row_en == 4'b0001 && repair.row_addr[0] == 10 && repair.col_en == 0,
          "S = 2: part of row 5 repaired by element 0 on line 10");

    // defects in both segments of row 5 take both elements of the spare row
    bira.load(e, 4'hF, 2'h3, st);
    bira.word(port_addr_of(e, 5, 1), bits_of(0, 1, 2));
    bira.word(port_addr_of(e, 5, 6), bits_of(4, 5, 6));
    bira.finish(ok, repair);
    check(ok && repair.row_en == 4'b0011 && repair.row_addr[0] == 10 && repair.row_addr[1] == 11 && repair.col_en == 0,
          "S = 2: lines 10 and 11 on elements 0 and 1");

    // the same map without row segments is one spare row
    e.row_seg_bits = 2'd0;
    bira.load(e, 4'hF, 2'h3, st);
    bira.word(port_addr_of(e, 5, 1), bits_of(0, 1, 2));
    bira.word(port_addr_of(e, 5, 6), bits_of(4, 5, 6));
    bira.finish(ok, repair);
    check(ok && repair.row_en == 4'b0001 && repair.row_addr[0] == 5, "S = 1: row 5 on spare row 0");
    e.row_seg_bits = 2'd1;

    // a defect across the segment boundary (columns 3 and 4 of row 9) needs two elements
    bira.load(e, 4'hF, 2'h3, st);
    bira.word(port_addr_of(e, 9, 3), bits_of(7, 8, 9));
    bira.word(port_addr_of(e, 9, 4), bits_of(7, 8, 9));
    bira.finish(ok, repair);
    check(ok && repair.row_en == 4'b0011 && repair.row_addr[0] == 18 && repair.row_addr[1] == 19,
          "S = 2: lines 18 and 19 across the boundary");
    bira.load(e, 4'b1101, 2'h3, st);
    bira.word(port_addr_of(e, 9, 3), bits_of(7, 8, 9));
    check(!bira.all_failed(), "S = 2, element 1 bad: line 18 fits");
    bira.word(port_addr_of(e, 9, 4), bits_of(7, 8, 9));
    check(bira.all_failed(), "S = 2, element 1 bad: line 19 has no element");

    // committed element 1 on line 21: its replacement goes above it, the neighbouring line to
    // element 0
    e = segment_type(10, 16, 3, 1, 4, 0);
    st = '0;
    st.row_en[1] = 1'b1;
    st.row_committed[1] = 1'b1;
    st.row_addr[1] = 21;
    bira.load(e, 4'hF, 2'h0, st);
    bira.word(port_addr_of(e, 10, 5), bits_of(3));
    bira.word(port_addr_of(e, 10, 2), bits_of(3));
    bira.finish(ok, repair);
    check(ok && repair.row_en == 4'b0101 && repair.row_addr[2] == 21 && repair.row_addr[0] == 20,
          "S = 2: committed element 1 replaced by element 2, line 20 on element 0");
    bira.load(e, 4'b0011, 2'h0, st);
    bira.word(port_addr_of(e, 10, 5), bits_of(3));
    check(bira.all_failed(), "S = 2: no free element above committed element 1");

    // S = 4 with the column bits above the row bits: columns 12 to 15 of row 33 are line 135
    e = segment_type(10, 16, 4, 2, 4, 0, 1);
    st = '0;
    bira.load(e, 4'hF, 2'h0, st);
    bira.word(port_addr_of(e, 33, 13), bits_of(1));
    bira.word(port_addr_of(e, 33, 12), bits_of(2));
    bira.word(port_addr_of(e, 33, 0), bits_of(1));
    bira.finish(ok, repair);
    check(port_addr_of(e, 33, 13) == 'h361 && ok && repair.row_en == 4'b0011 && repair.row_addr[0] == 135 &&
          repair.row_addr[1] == 132, "S = 4 high column bits: lines 135 and 132");

    // verify classification by line
    e = segment_type(10, 16, 3, 1, 2, 2);
    st = '0;
    st.row_en = 4'b0011;
    st.row_addr[0] = 10;
    st.row_addr[1] = 11;
    bira.load_verify(e, st);
    bira.verify_word(port_addr_of(e, 5, 6), bits_of(2));
    bira.suspects(rows, cols, uncovered);
    check(rows == 4'b0010 && cols == 0 && !uncovered, "S = 2 verify: column 6 of row 5 suspects element 1");
    bira.verify_word(port_addr_of(e, 5, 1), bits_of(2));
    bira.suspects(rows, cols, uncovered);
    check(rows == 4'b0011 && !uncovered, "S = 2 verify: column 1 of row 5 suspects element 0");
    bira.verify_word(port_addr_of(e, 6, 0), bits_of(2));
    bira.suspects(rows, cols, uncovered);
    check(rows == 4'b0011 && uncovered, "S = 2 verify: row 6 is uncovered");
  endtask

  // ANALYZER AGAINST THE EXHAUSTIVE SOLVER
  // Small random fail maps over a few rows and bits, so that spares run short often, with
  // random committed and bad spares.
  task automatic test_bira_random(int cases);
    tj_bira_model bira = new();
    tj_solver solver = new();
    int agree_repairable = 0;
    void'($urandom(7));
    for (int n = 0; n < cases; n++) begin
      type_entry_t e = make_type(8 + $urandom_range(0, 2), 8 + $urandom_range(0, 8), 2, $urandom_range(0, 4),
                                 $urandom_range(0, 2));
      int rows = row_count(e);
      repair_state_t st = '0;
      bit [3:0] row_good = 4'($urandom);
      bit [1:0] col_good = 2'($urandom);
      int unsigned fail_rows[$];
      bit [143:0] vecs[$];
      int row_pool[4];
      bit ok;
      bit solvable;
      repair_state_t repair;

      if ($urandom_range(3) == 0) row_good = 4'hF;
      if ($urandom_range(3) == 0) col_good = 2'h3;
      foreach (row_pool[k]) row_pool[k] = $urandom_range(rows - 1);
      for (int i = 0; i < int'(e.spare_rows); i++)
        if ($urandom_range(2) == 0) begin
          st.row_en[i] = 1'b1;
          st.row_committed[i] = $urandom_range(1);
          st.row_addr[i] = ROW_W'(row_pool[$urandom_range(3)]);
        end
      for (int j = 0; j < int'(e.spare_cols); j++)
        if ($urandom_range(2) == 0) begin
          st.col_en[j] = 1'b1;
          st.col_committed[j] = $urandom_range(1);
          st.col_bit[j] = BIT_W'($urandom_range(3));
        end

      repeat ($urandom_range(1, 7)) begin
        bit [143:0] vec = '0;
        int r = $urandom_range(1) ? row_pool[$urandom_range(3)] : $urandom_range(rows - 1);
        repeat ($urandom_range(1, 3)) vec[$urandom_range(1) ? $urandom_range(3) : $urandom_range(int'(e.width) - 1)] = 1;
        fail_rows.push_back(r);
        vecs.push_back(vec);
      end

      bira.load(e, row_good, col_good, st);
      foreach (vecs[k]) bira.word(ADDR_W'(port_addr_of(e, fail_rows[k], $urandom_range(3))), vecs[k]);
      bira.finish(ok, repair);
      solvable = solver.solve_map(e, row_good, col_good, st, fail_rows, vecs);
      check(ok == solvable, $sformatf("random case %0d: analyzer says %0d, solver %0d", n, ok, solvable));
      if (ok)
        check(solver.check_repair(e, row_good, col_good, st, fail_rows, vecs, repair),
              $sformatf("random case %0d: repair refused (%s)", n, solver.reason));
      agree_repairable += ok && solvable;
    end
    $display("%0d random fail maps, %0d repairable", cases, agree_repairable);
  endtask

  // The same with row segments: S = 2 at mux 8 or S = 4 at mux 16, lines drawn from two port
  // rows so that segments of one row meet, and each word placed at a random column of its
  // line. The solver forms the lines from the addresses on its own.
  task automatic test_bira_random_segments(int cases);
    tj_bira_model bira = new();
    tj_solver solver = new();
    int repairable = 0;
    void'($urandom(11));
    for (int n = 0; n < cases; n++) begin
      int row_seg_bits = $urandom_range(1, 2);
      int segs = 1 << row_seg_bits;
      type_entry_t e = segment_type(8 + $urandom_range(0, 2), 8 + $urandom_range(0, 8), row_seg_bits + 2,
                                    row_seg_bits, segs * $urandom_range(0, 4 / segs), $urandom_range(0, 2),
                                    $urandom_range(1));
      repair_state_t st = '0;
      bit [3:0] row_good = 4'($urandom);
      bit [1:0] col_good = 2'($urandom);
      int unsigned fail_lines[$];
      bit [143:0] vecs[$];
      bit [ADDR_W-1:0] addrs[$];
      int port_rows[2];
      int line_pool[4];
      bit ok;
      bit solvable;
      repair_state_t repair;

      if ($urandom_range(3) == 0) row_good = 4'hF;
      if ($urandom_range(3) == 0) col_good = 2'h3;
      foreach (port_rows[k]) port_rows[k] = $urandom_range(row_count(e) - 1);
      foreach (line_pool[k]) line_pool[k] = port_rows[$urandom_range(1)] * segs + $urandom_range(segs - 1);
      for (int i = 0; i < int'(e.spare_rows); i++)
        if ($urandom_range(2) == 0) begin
          st.row_en[i] = 1'b1;
          st.row_committed[i] = $urandom_range(1);
          st.row_addr[i] = ROW_W'(line_pool[$urandom_range(3)]);
        end
      for (int j = 0; j < int'(e.spare_cols); j++)
        if ($urandom_range(2) == 0) begin
          st.col_en[j] = 1'b1;
          st.col_committed[j] = $urandom_range(1);
          st.col_bit[j] = BIT_W'($urandom_range(3));
        end

      repeat ($urandom_range(1, 7)) begin
        bit [143:0] vec = '0;
        int line = $urandom_range(3) != 0 ? line_pool[$urandom_range(3)] : $urandom_range(line_count(e) - 1);
        int col = (line % segs) * seg_positions(e) + $urandom_range(seg_positions(e) - 1);
        bit [ADDR_W-1:0] addr = ADDR_W'(port_addr_of(e, line / segs, col));
        repeat ($urandom_range(1, 3)) vec[$urandom_range(1) ? $urandom_range(3) : $urandom_range(int'(e.width) - 1)] = 1;
        addrs.push_back(addr);
        fail_lines.push_back(tj_solver::line_of(e, addr));
        vecs.push_back(vec);
      end

      bira.load(e, row_good, col_good, st);
      foreach (vecs[k]) bira.word(addrs[k], vecs[k]);
      bira.finish(ok, repair);
      solvable = solver.solve_map(e, row_good, col_good, st, fail_lines, vecs);
      check(ok == solvable, $sformatf("segmented case %0d: analyzer says %0d, solver %0d", n, ok, solvable));
      if (ok)
        check(solver.check_repair(e, row_good, col_good, st, fail_lines, vecs, repair),
              $sformatf("segmented case %0d: repair refused (%s)", n, solver.reason));
      repairable += ok && solvable;
    end
    check(repairable > cases / 10 && repairable < cases - cases / 10,
          $sformatf("segmented maps: %0d of %0d repairable", repairable, cases));
    $display("%0d segmented fail maps, %0d repairable", cases, repairable);
  endtask

  // GROUP FLOW
  task automatic test_flow();
    tj_model model = new();
    tj_mem_outcome out;
    phase_sel_t all_phases = '0;
    background_t [BACKGROUNDS-1:0] backgrounds = '0;
    type_entry_t e;

    all_phases.spare = 1;
    all_phases.array = 1;
    all_phases.repair = 1;
    all_phases.verify = 1;
    model.set_program(march_c_minus(), backgrounds, section_range(0, 5), section_range(0, 5), section_range(0, 5));
    model.budget = 100;

    // fault-free memory
    e = make_type(8, 16, 2, 4, 2);
    model.types[0] = e;
    out = model.predict_memory(0, 0, all_phases);
    check(out.verdict == VERDICT_PASS && out.fails.size() == 0 && out.final_state == '0, "fault-free memory passes");
    check(out.cycles == 4 * 4 * 10 + 2560 * 3, $sformatf("fault-free cycles %0d", out.cycles));

    // both spare columns bad only on bit 9: two retries, then rows
    e = make_type(8, 16, 2, 4, 2);
    model.types[1] = e;
    model.type_map[0][1] = 1;
    void'(model.faults[0][1].add_cell(STUCK1, 10, 0, 9));
    void'(model.faults[0][1].add_cell(STUCK1, 20, 0, 9));
    void'(model.faults[0][1].add_cell(STUCK1, 30, 0, 9));
    model.faults[0][1].add_spare_col(e, STUCK0, 0, 1'b1, 9);
    model.faults[0][1].add_spare_col(e, STUCK0, 1, 1'b1, 9);
    out = model.predict_memory(0, 1, all_phases);
    check(out.verdict == VERDICT_REPAIRED && out.retries == 2 && out.bad_cols == 2'b11 && out.bad_rows == 0,
          $sformatf("spare columns bad in use: %s", out.describe()));
    check(out.final_state.row_en == 4'b0111 && out.final_state.row_addr[0] == 10 &&
          out.final_state.row_addr[1] == 20 && out.final_state.row_addr[2] == 30 && out.final_state.col_en == 0,
          "rows 10, 20 and 30 repaired");
    check(out.result.verdict == VERDICT_REPAIRED && out.result.retries == 2 && out.result.new_rows == 4'b0111 &&
          out.result.new_cols == 0 && out.result.bad_cols == 2'b11, "result word after two retries");
    check(out.all_failed_after.size() == 3, "three array passes");
    check(out.fails[0].phase == FAIL_ARRAY && port_row_of(e, out.fails[0].addr) == 10 && out.fails[0].vec == bits_of(9),
          "first fail at row 10 bit 9");

    // nonzero row key: a stuck cell in spare row 2, failing main rows at the keyed addresses
    e = make_type(10, 8, 2, 4, 0, 0, 'h0A4);
    model.types[2] = e;
    model.type_map[0][2] = 2;
    void'(model.faults[0][2].add_spare_row_cell(STUCK1, 2, 1, 3));
    void'(model.faults[0][2].add_cell(STUCK1, 0, 0, 0));
    void'(model.faults[0][2].add_cell(STUCK1, 1, 2, 5));
    void'(model.faults[0][2].add_cell(STUCK1, 2, 3, 7));
    out = model.predict_memory(0, 2, all_phases);
    check(out.verdict == VERDICT_REPAIRED && out.bad_rows == 4'b0100 && out.retries == 0,
          $sformatf("keyed rows: %s", out.describe()));
    check(out.final_state.row_en == 4'b1011 && out.final_state.row_addr[0] == 'hA4 &&
          out.final_state.row_addr[1] == 'hA5 && out.final_state.row_addr[3] == 'hA6, "keyed rows to spares 0, 1, 3");
    check(out.fails[0].phase == FAIL_SPARE_ROW && port_row_of(e, out.fails[0].addr) == 2,
          "spare test fail on port row 2");

    // a committed spare column that went bad cannot be replaced without a second column
    e = make_type(8, 16, 2, 0, 1);
    model.types[3] = e;
    model.type_map[0][3] = 3;
    model.start_state[0][3] = '0;
    model.start_state[0][3].col_en[0] = 1'b1;
    model.start_state[0][3].col_committed[0] = 1'b1;
    model.start_state[0][3].col_bit[0] = 3;
    void'(model.faults[0][3].add_spare_col_cell(STUCK1, 0, 5, 1));
    out = model.predict_memory(0, 3, all_phases);
    check(out.verdict == VERDICT_UNREPAIRABLE && out.bad_cols == 0 && out.final_state == model.start_state[0][3],
          $sformatf("bad committed column: %s", out.describe()));

    // analysis only reports the repair and leaves the active register alone
    all_phases.repair = 0;
    all_phases.verify = 0;
    out = model.predict_memory(0, 1, all_phases);
    check(out.verdict == VERDICT_REPAIRABLE && out.result.new_cols == 2'b01 && out.final_state == '0,
          $sformatf("analysis only: %s", out.describe()));

    // chain segment: two rows of 6 bits and one column
    begin
      bit bits[$];
      bit expected[$] = '{1, 1, 0, 1, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 1, 1, 0, 0, 0, 0, 0, 0, 1};
      repair_state_t st = '0;
      e = make_type(8, 16, 2, 2, 1);
      st.row_en[0] = 1'b1;
      st.row_addr[0] = 5;
      st.col_en[0] = 1'b1;
      st.col_bit[0] = 'h81;
      model.chain_segment(e, st, bits);
      check(bits == expected && bits.size() == int'(seg_len_of(e)), "chain segment bits");
    end
  endtask

  // CHAIN IMAGE AND FUSE RECORDS
  task automatic test_chain_and_fuse();
    tj_model model = new();
    type_entry_t e = make_type(8, 16, 2, 2, 1);
    tj_fuse_record_t records[$];
    tj_fuse_record_t passes[$];
    repair_state_t st;
    bit bits[$];

    model.clusters = 2;
    model.mems = 2;
    model.types[0] = e;
    model.start_state[0][0].row_en[1] = 1'b1;
    model.start_state[0][0].row_addr[1] = 9;
    model.start_state[0][0].col_en[0] = 1'b1;
    model.start_state[0][0].col_bit[0] = 5;
    model.start_state[0][0].col_committed[0] = 1'b1;
    model.start_state[0][1].row_en[0] = 1'b1;
    model.start_state[0][1].row_addr[0] = 3;
    model.start_state[0][1].row_committed[0] = 1'b1;
    model.start_state[1][1].row_en[0] = 1'b1;
    model.start_state[1][1].row_addr[0] = 7;
    model.start_state[1][1].col_en[0] = 1'b1;
    model.start_state[1][1].col_bit[0] = 2;

    // new spares by field offset: 1.1 R0 at 0, 1.1 C0 at 14, 0.0 R1 at 23 + 7
    model.pass_records(records);
    check(records.size() == 3, $sformatf("%0d records", records.size()));
    if (records.size() == 3)
      check(records[0] == tj_fuse_record_t'{1, 1, 0, 0, 7} && records[1] == tj_fuse_record_t'{1, 1, 1, 0, 2} &&
            records[2] == tj_fuse_record_t'{0, 0, 0, 1, 9}, "records in pass order");

    // Spares of both clusters in slot 0 interleave by offset, and the cluster breaks a tie.
    begin
      tj_fuse_record_t expected[$] = '{'{1, 1, 0, 0, 7}, '{0, 1, 0, 1, 4}, '{0, 1, 1, 0, 6}, '{1, 1, 1, 0, 2},
                                       '{0, 0, 0, 1, 9}};
      repair_state_t keep = model.start_state[0][1];
      model.start_state[0][1].row_en[1] = 1'b1;
      model.start_state[0][1].row_addr[1] = 4;
      model.start_state[0][1].col_en[0] = 1'b1;
      model.start_state[0][1].col_bit[0] = 6;
      model.pass_records(records);
      check(records.size() == expected.size(), $sformatf("%0d records interleaved", records.size()));
      foreach (expected[k])
        if (k < records.size())
          check(records[k] == expected[k], $sformatf("interleaved record %0d %s, expected %s", k,
                                                     tj_fuse_model::record_text(records[k]),
                                                     tj_fuse_model::record_text(expected[k])));
      model.start_state[0][1] = keep;
    end

    // later pass wins on the same spare
    passes = '{'{0, 0, 0, 1, 9}, '{0, 0, 1, 0, 5}, '{0, 0, 0, 1, 12}, '{1, 0, 0, 0, 4}};
    st = model.boot_state(0, 0, passes);
    check(st.row_en == 4'b0010 && st.row_addr[1] == 12 && st.col_en == 2'b01 && st.col_bit[0] == 5 &&
          st.row_committed == 4'b0010 && st.col_committed == 2'b01 && st.row_addr[0] == 0, "boot state of memory 0.0");

    // cluster 1: slot 0 is memory 1, then memory 0 with nothing enabled
    model.cluster_chain(1, 1'b0, bits);
    check(bits.size() == 46 && model.chain_length(1) == 46, "cluster chain length");
    if (bits.size() == 46) begin
      bit [45:0] image;
      foreach (bits[k]) image[k] = bits[k];
      check(image == 46'h1_400F, "cluster chain image: bits 0 to 3, 14 and 16");
    end
  endtask

  // ROW SEGMENTS IN THE GROUP FLOW
  // A spare-row cell is placed at its physical spare row, column position and bit, and slot k
  // of a spare row holds positions 4k to 4k + 3 at mux 8 with S = 2.
  task automatic test_segment_flow();
    tj_model model = new();
    tj_solver solver = new();
    tj_mem_outcome out;
    phase_sel_t all_phases = '0;
    background_t [BACKGROUNDS-1:0] backgrounds = '0;
    type_entry_t e;

    all_phases.spare = 1;
    all_phases.array = 1;
    all_phases.repair = 1;
    all_phases.verify = 1;
    model.set_program(march_c_minus(), backgrounds, section_range(0, 5), section_range(0, 5), section_range(0, 5));
    model.budget = 100;

    // Two spare rows of two elements. Position 5 of spare row 0 is element 1's, so the spare
    // test marks element 1 alone. Lines 14 and 15 (both segments of row 7) go to elements 0
    // and 2.
    e = segment_type(8, 16, 3, 1, 4, 0);
    model.types[0] = e;
    void'(model.faults[0][0].add_cell(STUCK1, 7, 1, 2));
    void'(model.faults[0][0].add_cell(STUCK1, 7, 6, 3));
    void'(model.faults[0][0].add_spare_row_cell(STUCK1, 0, 5, 0));
    out = model.predict_memory(0, 0, all_phases);
    check(out.verdict == VERDICT_REPAIRED && out.bad_rows == 4'b0010 && out.retries == 0,
          $sformatf("S = 2 flow: %s", out.describe()));
    check(out.final_state.row_en == 4'b0101 && out.final_state.row_addr[0] == 14 && out.final_state.row_addr[2] == 15,
          "S = 2 flow: lines 14 and 15 on elements 0 and 2");
    check(out.result.new_rows == 4'b0101 && out.result.bad_rows == 4'b0010, "S = 2 flow: result word");
    check(out.fails.size() > 0 && out.fails[0].phase == FAIL_SPARE_ROW && line_of(e, out.fails[0].addr) == 1,
          "S = 2 flow: spare test fail on line 1");

    // one spare row: its other element still repairs line 18, but not lines 18 and 19
    e = segment_type(8, 16, 3, 1, 2, 0);
    model.types[1] = e;
    model.type_map[0][1] = 1;
    model.type_map[0][2] = 1;
    void'(model.faults[0][1].add_spare_row_cell(STUCK1, 0, 6, 0));
    void'(model.faults[0][1].add_cell(STUCK1, 9, 2, 5));
    out = model.predict_memory(0, 1, all_phases);
    check(out.verdict == VERDICT_REPAIRED && out.bad_rows == 4'b0010 && out.final_state.row_en == 4'b0001 &&
          out.final_state.row_addr[0] == 18, $sformatf("S = 2, one spare row: %s", out.describe()));
    void'(model.faults[0][2].add_spare_row_cell(STUCK1, 0, 6, 0));
    void'(model.faults[0][2].add_cell(STUCK1, 9, 2, 5));
    void'(model.faults[0][2].add_cell(STUCK1, 9, 5, 5));
    out = model.predict_memory(0, 2, all_phases);
    check(out.verdict == VERDICT_UNREPAIRABLE && out.bad_rows == 4'b0010 && out.final_state == '0,
          $sformatf("S = 2, one spare row, two lines: %s", out.describe()));
    begin
      int unsigned lines[$] = '{18, 19};
      bit [143:0] vecs[$] = '{bits_of(5), bits_of(5)};
      check(!solver.solve_map(e, 4'b1101, 2'b00, '0, lines, vecs), "solver: lines 18 and 19 with element 1 bad");
    end

    // S = 4 at mux 16: position 9 of the one spare row is element 2's
    e = segment_type(8, 16, 4, 2, 4, 1);
    model.types[2] = e;
    model.type_map[0][3] = 2;
    void'(model.faults[0][3].add_spare_row_cell(STUCK0, 0, 9, 7));
    void'(model.faults[0][3].add_cell(STUCK1, 3, 0, 1));
    void'(model.faults[0][3].add_cell(STUCK1, 3, 1, 1));
    void'(model.faults[0][3].add_cell(STUCK1, 3, 2, 4));
    void'(model.faults[0][3].add_cell(STUCK1, 3, 3, 4));
    out = model.predict_memory(0, 3, all_phases);
    check(out.verdict == VERDICT_REPAIRED && out.bad_rows == 4'b0100 && out.final_state.row_en == 4'b0001 &&
          out.final_state.row_addr[0] == 12 && out.final_state.col_en == 0,
          $sformatf("S = 4: columns 0 to 3 of row 3 on element 0: %s", out.describe()));
  endtask

  // CHAIN AND FUSE WITH ROW SEGMENTS
  // S = 2 at 256 x 16, mux 8: a spare row entry is an enable and six line bits, and a segment
  // with two elements and one column is 2 x 7 + 9 = 23 bits.
  task automatic test_segment_chain_and_fuse();
    tj_model model = new();
    tj_chain_model chain = new();
    tj_fuse_model fuse = new();
    type_entry_t e = segment_type(8, 16, 3, 1, 2, 1);
    type_entry_t collars[$];
    type_entry_t types[TYPES];
    repair_state_t st = '0;
    repair_state_t states[$];
    repair_state_t merged[int];
    repair_state_t read_back;
    tj_fuse_record_t records[$];
    bit bits[$];
    bit expected[$] = '{1, 1, 1, 0, 1, 0, 1, 0, 0, 0, 0, 0, 0, 0, 1, 1, 0, 0, 0, 0, 0, 0, 1};

    // segment bits, and the chain's read-back of them
    st.row_en[0] = 1'b1;
    st.row_addr[0] = 'h2B;
    st.col_en[0] = 1'b1;
    st.col_bit[0] = 'h81;
    model.chain_segment(e, st, bits);
    check(bits == expected && seg_len_of(e) == 23, "S = 2 chain segment bits");
    collars.push_back(e);
    states.push_back(st);
    chain.build(collars, 23);
    chain.capture(states, 1'b0);
    read_back = chain.collar_state(0);
    check(read_back.row_en == 4'b0001 && read_back.row_addr[0] == 'h2B && read_back.col_en == 2'b01 &&
          read_back.col_bit[0] == 'h81 && read_back.row_committed == 4'b0001, "S = 2 chain read-back keeps line bit 5");

    // field offsets: memory 1 in slot 0, memory 0 in slot 1
    foreach (types[t]) types[t] = '0;
    types[0] = e;
    fuse.set_layout(1, 2, types, '0);
    check(fuse.field_offset(0, 1, 0, 1) == 7 && fuse.field_offset(0, 1, 1, 0) == 14 &&
          fuse.field_offset(0, 0, 0, 0) == 23 && fuse.field_offset(0, 0, 1, 0) == 37, "S = 2 field offsets");

    // a pass and its merge keep every line bit
    model.mems = 2;
    model.types[0] = e;
    model.start_state[0][1].row_en[1] = 1'b1;
    model.start_state[0][1].row_addr[1] = 'h3F;
    model.start_state[0][0].row_en[0] = 1'b1;
    model.start_state[0][0].row_addr[0] = 'h21;
    model.start_state[0][0].col_en[0] = 1'b1;
    model.start_state[0][0].col_bit[0] = 4;
    model.pass_records(records);
    check(records.size() == 3, $sformatf("S = 2: %0d records", records.size()));
    if (records.size() == 3)
      check(records[0] == tj_fuse_record_t'{0, 1, 0, 1, 'h3F} && records[1] == tj_fuse_record_t'{0, 0, 0, 0, 'h21} &&
            records[2] == tj_fuse_record_t'{0, 0, 1, 0, 4}, "S = 2 records in pass order");
    check(tj_fuse_model::record_word(records[0]) == 24'h07_E801 &&
          tj_fuse_model::record_of(24'hFF_E001) == tj_fuse_record_t'{0, 1, 0, 0, 'h7FF}, "record line field [23:13]");
    check(fuse.append(records) == 0, "S = 2 pass placed at bit 0");
    fuse.merge(merged);
    check(merged[1].row_en == 4'b0010 && merged[1].row_addr[1] == 'h3F && merged[0].row_addr[0] == 'h21 &&
          merged[0].col_bit[0] == 4 && merged[0].row_committed == 4'b0001, "S = 2 merge keeps line bit 5");
  endtask

  // TEST TIME WITH ROW SEGMENTS
  // March C- has 10 operations per address. The row pass of Rs = 4 covers two rows of 8 at
  // S = 2 and one row of 16 at S = 4, and the column pass every word.
  task automatic test_segment_time();
    tj_model model = new();
    phase_sel_t spare_only = '0;
    background_t [BACKGROUNDS-1:0] backgrounds = '0;
    spare_only.spare = 1;
    model.set_program(march_c_minus(), backgrounds, section_range(0, 5), section_range(0, 5), section_range(0, 5));
    check(model.group_time(segment_type(8, 16, 3, 1, 4, 0), spare_only) == 160, "S = 2 spare rows: 160 cycles");
    check(model.group_time(segment_type(8, 16, 3, 1, 4, 1), spare_only) == 160 + 2560, "S = 2 with a column");
    check(model.group_time(segment_type(8, 16, 4, 2, 4, 0), spare_only) == 160, "S = 4 spare rows: 160 cycles");
    check(model.group_time(make_type(8, 16, 3, 4, 0), spare_only) == 320, "S = 1 spare rows: 320 cycles");
  endtask

  // LOWER BOUNDS OF THE FIXED MIXES
  task automatic test_mixes();
    tj_model model = new();
    phase_sel_t array_only = '0;
    longint bound;
    array_only.array = 1;

    model.load_mix(MIX_A);
    bound = model.lower_bound_cycles(array_only);
    $display("MIX_A lower bound %0d cycles", bound);
    check(bound == 2 * 2560, "MIX_A bound is 2T");
    model.load_mix(MIX_B);
    bound = model.lower_bound_cycles(array_only);
    $display("MIX_B lower bound %0d cycles", bound);
    check(bound == 16384, "MIX_B bound is 6.4T");
    model.load_mix(MIX_C);
    bound = model.lower_bound_cycles(array_only);
    $display("MIX_C lower bound %0d cycles", bound);
    check(bound == 68438, "MIX_C bound is the weighted work over budget 60");
    check(model.lower_bound_real(array_only) > 68437.33 && model.lower_bound_real(array_only) < 68437.34,
          "MIX_C bound before rounding");
  endtask

  initial begin
    test_address_map();
    test_lines();
    test_march();
    test_faults();
    test_bira();
    test_bira_segments();
    test_bira_random(3000);
    test_bira_random_segments(3000);
    test_flow();
    test_segment_flow();
    test_chain_and_fuse();
    test_segment_chain_and_fuse();
    test_segment_time();
    test_mixes();
    $display("%0d checks, %0d mismatches", checks, errors);
    if (errors == 0) begin
      $display("TEST PASSED: model");
      $finish;
    end else begin
      $display("TEST FAILED: model (%0d mismatches, first: %s)", errors, first_error);
      $fatal(1);
    end
  end
endmodule
