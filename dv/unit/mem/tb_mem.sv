module tb_mem;
  import tj_pkg::*;
  import tj_dv_pkg::*;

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
                                            bit col_high, int key, int row_seg_bits);
    type_entry_t e = '0;
    e.addr_bits = 4'(addr_bits);
    e.width = 8'(width);
    e.col_bits = 3'(col_bits);
    e.latency = 2'd1;
    e.spare_rows = 3'(rows);
    e.spare_cols = 2'(cols);
    e.col_high = col_high;
    e.row_key = 11'(key);
    e.row_seg_bits = 2'(row_seg_bits);
    return e;
  endfunction

  function automatic tb_sram_pkg::tb_sram make_sram(type_entry_t e);
    tb_sram_pkg::tb_sram sram = new(0, e);
    sram.faults = new();
    return sram;
  endfunction

  function automatic tj_rport_t row_port(int element, int line);
    tj_rport_t port = '0;
    port.rr_en[element] = 1'b1;
    port.rr_addr[element] = ROW_W'(line);
    return port;
  endfunction

  // TWO SEGMENTS, MUX 8
  // 256 x 8, key 0x05: rows of 8 positions, two slots of four, lines port_row * 2 + col / 4.
  task automatic test_two_segments();
    type_entry_t e = make_type(8, 8, 3, 4, 2, 0, 'h05, 1);
    tb_sram_pkg::tb_sram sram = make_sram(e);
    tj_rport_t port;
    bit [DATA_W-1:0] main_before;

    // element 1 on line {7, 0} = 14 writes position 6 of physical spare row 0
    main_before = sram.main_cells[2*8+2];
    port = row_port(1, 14);
    sram.write('h3A, 'hA5, port);
    check(sram.row_cells[0][6] == 'hA5, "row 7 column 2 through element 1 lands at spare row 0 position 6");
    check(sram.main_cells[2*8+2] == main_before, "main cell of physical row 2 column 2 not written");
    check(sram.read('h3A, port) == 'hA5, "row 7 column 2 reads back through element 1");

    // column 6 is line 15, which the element does not replace
    sram.main_cells[2*8+6] = 'h3C;
    check(sram.read('h3E, port) == 'h3C, "row 7 column 6 comes from the main array");

    // element 0 in its own slot and away from it reaches the same cell
    port = row_port(0, 7);
    sram.write('h1E, 'h5A, port);
    check(sram.row_cells[0][2] == 'h5A, "row 3 column 6 through element 0 lands at position 2");
    port = row_port(0, 6);
    check(sram.read('h1A, port) == 'h5A, "row 3 column 2 through element 0 in its own slot reads position 2");

    // cell at physical spare row 1 position 5 belongs to element 3
    void'(sram.faults.add_spare_row_cell(STUCK1, 1, 5, 0));
    port = row_port(2, 8);
    sram.write('h21, 'h00, port);
    check(sram.read('h21, port) == 'h00, "element 2 on line 8 reads position 1, clean");
    port.rr_en[3] = 1'b1;
    port.rr_addr[3] = 8;
    sram.write('h21, 'h00, port);
    check(sram.read('h21, port) == 'h01, "element 3 wins on line 8 and shows the stuck bit at position 5");
    check(sram.row_cells[1][5] == 'h00 && sram.row_cells[1][1] == 'h00, "both elements wrote their own positions");

    // a spare column wins over the element
    port.rc_en[0] = 1'b1;
    port.rc_bit[0] = 0;
    sram.col_cells[0][(4^5)*8+1] = 1'b0;
    check(sram.read('h21, port) == 'h00, "spare column 0 supplies bit 0 over element 3");
    sram.write('h21, 'hFF, port);
    check(sram.col_cells[0][1*8+1] == 1'b1 && sram.row_cells[1][5] == 'hFE,
          "write splits between column and element");

    // lines run to 63
    sram.port_errors = 0;
    void'(sram.read('h00, row_port(0, 63)));
    check(sram.port_errors == 0, "line 63 is legal");
    void'(sram.read('h00, row_port(0, 64)));
    check(sram.port_errors == 1, "line 64 is out of range");
  endtask

  // FAULT ONLY AWAY FROM THE SLOT
  task automatic test_remapped();
    type_entry_t e = make_type(8, 8, 3, 4, 2, 0, 'h05, 1);
    tb_sram_pkg::tb_sram sram = make_sram(e);
    tj_rport_t port;

    sram.faults.add_remapped_element(e, STUCK0, 0, 7);
    check(sram.faults.size() == 4, "remapped fault covers the four positions of slot 0");
    port = row_port(0, 6);
    sram.write('h1A, 'hFF, port);
    check(sram.read('h1A, port) == 'hFF, "element 0 on line 6, its own slot, reads clean");
    port = row_port(0, 7);
    sram.write('h1E, 'hFF, port);
    check(sram.read('h1E, port) == 'h7F, "element 0 on line 7 shows bit 7 stuck");
    port = row_port(1, 7);
    sram.write('h1E, 'hFF, port);
    check(sram.read('h1E, port) == 'hFF, "element 1 on line 7 is in its own slot");

    // spare-row map pass: element i on line i
    port = '0;
    for (int i = 0; i < 4; i++) begin
      port.rr_en[i] = 1'b1;
      port.rr_addr[i] = ROW_W'(i);
    end
    sram.write('h00, 'hFF, port);
    check(sram.read('h00, port) == 'hFF, "row-map pass keeps element 0 in its slot");
  endtask

  // FOUR SEGMENTS, COLUMN BITS HIGH
  // 256 x 16, mux 16, col_high: address {col, port_row}, lines port_row * 4 + col / 4.
  task automatic test_four_segments();
    type_entry_t e = make_type(8, 16, 4, 4, 1, 1, 'h06, 2);
    tb_sram_pkg::tb_sram sram = make_sram(e);
    tj_rport_t port;

    // 0xB3 is column 11 of port row 3, line 14
    port = row_port(1, 14);
    sram.write('hB3, 'h1234, port);
    check(sram.row_cells[0][7] == 'h1234, "column 11 through element 1 lands at position 7");
    port = row_port(2, 14);
    sram.write('hB3, 'h4321, port);
    check(sram.row_cells[0][11] == 'h4321, "column 11 through element 2 stays at position 11");
    port.rr_en[1] = 1'b1;
    port.rr_addr[1] = 14;
    check(sram.read('hB3, port) == 'h4321, "element 2 wins over element 1 on line 14");

    // a defect along positions 9 to 13 of physical row 5 (port row 3) touches lines 14 and 15
    sram.faults.add_row_segment(e, STUCK1, 5, 9, 5, 2, 2);
    check(sram.faults.size() == 10, "row segment defect of five positions by two bits");
    port = '0;
    sram.write('hA3, 'h0000, port);
    check(sram.read('hA3, port) == 'h000C, "column 10 of port row 3 shows bits 2 and 3");
    sram.write('hE3, 'h0000, port);
    check(sram.read('hE3, port) == 'h0000, "column 14 is past the defect");
    port = row_port(3, 14);
    sram.write('hA3, 'h0000, port);
    check(sram.read('hA3, port) == 'h0000, "element 3 on line 14 hides the defect at column 10");
    sram.write('hD3, 'h0000, port);
    check(sram.read('hD3, port) == 'h000C, "column 13 of line 15 still shows the defect");
  endtask

  // NO ROW SEGMENTS
  task automatic test_whole_rows();
    type_entry_t e = make_type(8, 16, 2, 2, 1, 0, 'h15, 0);
    tb_sram_pkg::tb_sram sram = make_sram(e);
    tj_rport_t port = row_port(1, 22);

    sram.write('h5B, 'hBEEF, port);
    check(sram.row_cells[1][3] == 'hBEEF, "element 1 on row 22 writes its own row at column 3");
    void'(sram.faults.add_spare_row_cell(STUCK0, 1, 3, 0, 1, 22));
    check(sram.read('h5B, port) == 'hBEEE, "spare row 1 stuck while mapped to row 22");
    port = row_port(1, 23);
    sram.write('h5F, 'hBEEF, port);
    check(sram.read('h5F, port) == 'hBEEF, "spare row 1 clean on row 23");
  endtask

  // MEMORY MODEL AGAINST THE MODEL'S STORE
  // Both start from zero and see the same writes, reads and repair ports.
  task automatic test_against_store(type_entry_t e, int ops);
    tb_sram_pkg::tb_sram sram = make_sram(e);
    tj_mem_store store = new(e, sram.faults);
    int words = 1 << int'(e.addr_bits);
    int lines = row_count(e) * seg_count(e);
    int mismatches = 0;

    foreach (sram.main_cells[k]) sram.main_cells[k] = '0;
    foreach (sram.row_cells[i, k]) sram.row_cells[i][k] = '0;
    foreach (sram.col_cells[j, k]) sram.col_cells[j][k] = 1'b0;
    for (int n = 0; n < 40; n++) void'(sram.faults.add_cell(STUCK1, $urandom_range(row_count(e) - 1),
                                                           $urandom_range(mux_count(e) - 1), $urandom_range(e.width - 1)));
    for (int n = 0; n < 8; n++) begin
      int element = $urandom_range(e.spare_rows - 1);
      void'(sram.faults.add_spare_row_cell(STUCK0, element / seg_count(e), $urandom_range(mux_count(e) - 1),
                                           $urandom_range(e.width - 1), n % 2, $urandom_range(lines - 1)));
    end
    sram.faults.add_remapped_element(e, STUCK1, $urandom_range(e.spare_rows - 1), $urandom_range(e.width - 1));

    for (int n = 0; n < ops; n++) begin
      tj_rport_t port = '0;
      int addr = $urandom_range(words - 1);
      bit [DATA_W-1:0] data = {$urandom, $urandom, $urandom, $urandom, $urandom} & width_mask_of(e);
      for (int i = 0; i < int'(e.spare_rows); i++) begin
        port.rr_en[i] = $urandom_range(1);
        port.rr_addr[i] = ROW_W'($urandom_range(lines - 1));
        if ($urandom_range(1)) port.rr_addr[i] = ROW_W'(line_of(e, addr));
      end
      for (int j = 0; j < int'(e.spare_cols); j++) begin
        port.rc_en[j] = $urandom_range(1);
        port.rc_bit[j] = BIT_W'($urandom_range(e.width - 1));
      end
      if ($urandom_range(1)) begin
        sram.write(ADDR_W'(addr), data, port);
        store.write(addr, data, port);
      end else if (sram.read(ADDR_W'(addr), port) != store.read(addr, port)) begin
        mismatches++;
      end
    end
    check(mismatches == 0, $sformatf("memory model and store agree on %0d operations (S = %0d, %0d mismatches)", ops,
                                     seg_count(e), mismatches));
    check(sram.port_errors == 0, "no port errors on legal ports");
  endtask

  initial begin
    test_two_segments();
    test_remapped();
    test_four_segments();
    test_whole_rows();
    test_against_store(make_type(8, 8, 3, 4, 2, 0, 'h05, 1), 20000);
    test_against_store(make_type(9, 24, 4, 4, 1, 1, 'h0b, 2), 20000);
    test_against_store(make_type(9, 40, 3, 3, 2, 0, 'h15, 0), 20000);
    $display("%0d checks, %0d mismatches", checks, errors);
    if (errors == 0) begin
      $display("TEST PASSED: mem");
      $finish;
    end else begin
      $display("TEST FAILED: mem (%0d mismatches, first: %s)", errors, first_error);
      $fatal(1);
    end
  end
endmodule
