module tb_fuse;
  import tj_pkg::*;
  import tj_dv_pkg::*;

  logic clk = 1'b0;
  always #5 clk = ~clk;
  always @(negedge clk) tb_sram_pkg::cycle++;

  logic        rd = 1'b0;
  logic [ 6:0] raddr = '0;
  logic [31:0] rdata;
  logic        pgm = 1'b0;
  logic [11:0] paddr = '0;

  tb_fuse_model fuse (
      .clk(clk),
      .rd(rd),
      .raddr(raddr),
      .rdata(rdata),
      .pgm(pgm),
      .paddr(paddr)
  );

  int raddr_list[$] = '{0, 1, 127, 64};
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

  function automatic type_entry_t make_type(int addr_bits, int col_bits, int rows, int cols);
    type_entry_t e = '0;
    e.addr_bits = 4'(addr_bits);
    e.width = 8'd32;
    e.col_bits = 3'(col_bits);
    e.latency = 2'd1;
    e.spare_rows = 3'(rows);
    e.spare_cols = 2'(cols);
    return e;
  endfunction

  function automatic tj_fuse_record_t random_record(int clusters, int mems);
    tj_fuse_record_t r;
    r.cluster = $urandom_range(clusters - 1);
    r.mem = $urandom_range(mems - 1);
    r.col = 1'($urandom_range(1));
    r.spare = r.col ? $urandom_range(1) : $urandom_range(3);
    r.addr = r.col ? $urandom_range(255) : $urandom_range(2047);
    return r;
  endfunction

  // CRC
  task automatic test_crc();
    string text = "123456789";
    bit stream[$];
    bit [15:0] crc;
    tj_fuse_record_t records[$];

    // the catalogue check value of CRC-16/CCITT-FALSE, bytes fed MSB first
    for (int k = 0; k < text.len(); k++) for (int b = 7; b >= 0; b--) stream.push_back(text[k][b]);
    check(tj_fuse_model::crc16(stream) == 16'h29B1, $sformatf("CRC of \"123456789\" is 0x%04h, expected 0x29B1",
                                                              tj_fuse_model::crc16(stream)));
    stream.delete();
    check(tj_fuse_model::crc16(stream) == 16'hFFFF, "CRC of no bits is the initial value");

    // every single-bit error of a pass is caught
    repeat (6) records.push_back(random_record(32, 32));
    tj_fuse_model::encode(records, stream);
    crc = tj_fuse_model::crc16(stream[0:stream.size()-17]);
    for (int k = 0; k < stream.size() - 16; k++) begin
      bit flipped[$] = stream[0:stream.size()-17];
      flipped[k] = !flipped[k];
      check(tj_fuse_model::crc16(flipped) != crc, $sformatf("single-bit error at bit %0d not detected", k));
    end
  endtask

  // FIELDS
  task automatic test_fields();
    tj_fuse_record_t r = '{cluster: 21, mem: 6, col: 0, spare: 3, addr: 1234};
    bit [23:0] w = tj_fuse_model::record_word(r);
    check(w == {11'd1234, 2'd3, 1'b0, 5'd21, 5'd6}, $sformatf("row record word 0x%06h", w));
    check(tj_fuse_model::record_of(w) == r, "row record round trip");
    r = '{cluster: 31, mem: 31, col: 1, spare: 1, addr: 143};
    w = tj_fuse_model::record_word(r);
    check(w == {3'd0, 8'd143, 2'd1, 1'b1, 5'd31, 5'd31}, $sformatf("column record word 0x%06h", w));
    check(tj_fuse_model::record_of(w) == r, "column record round trip");
    check(tj_fuse_model::header_of(150) == {2'b0, 10'd150, 10'd150, 10'd150}, "header of 150 records");
    check(tj_fuse_model::majority_count({2'b0, 10'd7, 10'd5, 10'd7}) == 7, "majority with one copy off");
    check(tj_fuse_model::majority_count({2'b0, 10'b1100, 10'b1010, 10'b0110}) == 'b1110, "bitwise majority");
    check(tj_fuse_model::pass_length(150) == 3648, "length of a 150-record pass");
  endtask

  // PASSES
  task automatic test_walk();
    tj_fuse_model store = new();
    tj_fuse_record_t first[$];
    tj_fuse_record_t second[$];
    tj_fuse_record_t big[$];
    int start;

    repeat (40) first.push_back(random_record(32, 32));
    repeat (3) second.push_back(random_record(32, 32));
    store.walk();
    check(store.passes.size() == 0 && store.next_free == 0, "empty array has no pass");

    start = store.append(first);
    check(start == 0, $sformatf("first pass at %0d", start));
    start = store.append(second);
    check(start == tj_fuse_model::pass_length(40), $sformatf("second pass at %0d", start));
    check(store.passes.size() == 2 && store.valid_passes() == 2, "two valid passes");
    check(store.next_free == tj_fuse_model::pass_length(40) + tj_fuse_model::pass_length(3), "next free bit");
    foreach (second[k]) check(store.passes[1].records[k] == second[k], $sformatf("second pass record %0d", k));

    // a refused record bit leaves the pass invalid and the next one reachable
    store.image[tj_fuse_model::HEADER_W + 5] ^= 1'b1;
    store.walk();
    check(store.passes.size() == 2 && !store.passes[0].valid && store.passes[1].valid, "record bit error");
    store.image[tj_fuse_model::HEADER_W + 5] ^= 1'b1;

    // a refused header bit is outvoted, and the CRC still catches it
    store.image[13] = !store.image[13];
    store.walk();
    check(store.passes.size() == 2 && store.passes[0].count == 40, "header bit error outvoted");
    check(!store.passes[0].valid && store.passes[1].valid, "header bit error makes only its pass invalid");
    store.image[13] = !store.image[13];

    // overflow and the pass limit
    repeat (150) big.push_back(random_record(32, 32));
    check(store.append(big) == -1, "a pass that does not fit is refused");
    check(store.passes.size() == 2, "refused pass left no bits");
    check(store.append(second) > 0 && store.append(second) > 0, "third and fourth pass");
    check(store.append(second) == -1, "a fifth pass is refused");
    store.walk();
    check(store.passes.size() == 4 && store.valid_passes() == 4, "four valid passes");

    // 150 records in four passes fill 3,792 bits
    store = new();
    for (int p = 0; p < 4; p++) begin
      tj_fuse_record_t part[$];
      repeat (p < 2 ? 38 : 37) part.push_back(random_record(32, 32));
      void'(store.append(part));
    end
    check(store.valid_records() == 150 && store.next_free == 3792, $sformatf("150 records end at bit %0d",
                                                                            store.next_free));

    // a header whose count runs past the array ends the walk
    store = new();
    store.image[31:0] = tj_fuse_model::header_of(200);
    store.walk();
    check(store.passes.size() == 1 && !store.passes[0].fits && store.next_free == 4096, "oversized count");
  endtask

  // MERGE AND CHAIN ORDER
  task automatic test_merge();
    tj_fuse_model store = new();
    tj_model chip = new();
    type_entry_t types[TYPES];
    logic [MAX_CLUSTERS*MAX_MEMS*TYPE_W-1:0] map = '0;
    repair_state_t states[int];
    repair_state_t merged[int];
    tj_fuse_record_t records[$];
    tj_fuse_record_t expected[$];
    tj_fuse_record_t later[$];

    foreach (types[t]) types[t] = '0;
    types[0] = make_type(8, 2, 2, 1);
    types[1] = make_type(10, 3, 4, 2);
    types[2] = make_type(8, 2, 0, 0);
    for (int c = 0; c < 3; c++) for (int m = 0; m < 4; m++) map[(c*MAX_MEMS+m)*TYPE_W+:TYPE_W] = TYPE_W'((c + m) % 3);
    store.set_layout(3, 4, types, map);

    // pass order against the chain stream, and the fuse model against the chip model
    chip.clusters = 3;
    chip.mems = 4;
    chip.types = types;
    chip.set_type_map(map);
    for (int c = 0; c < 3; c++)
      for (int m = 0; m < 4; m++) begin
        type_entry_t e = types[(c + m) % 3];
        repair_state_t st = '0;
        for (int i = 0; i < int'(e.spare_rows); i++) if ($urandom_range(1)) begin
          st.row_en[i] = 1'b1;
          st.row_addr[i] = ROW_W'($urandom_range(row_count(e) - 1));
        end
        for (int j = 0; j < int'(e.spare_cols); j++) if ($urandom_range(1)) begin
          st.col_en[j] = 1'b1;
          st.col_bit[j] = BIT_W'($urandom_range(31));
        end
        states[c*MAX_MEMS+m] = st;
        chip.start_state[c][m] = st;
      end
    stream_order(3, 4, types, map, states, expected);
    chip.pass_records(records);
    compare_records("chip model", records, expected);
    store.records_of(states, records);
    compare_records("fuse model", records, expected);

    // a later pass wins for the same spare and leaves the others alone
    void'(store.append(records));
    later.push_back('{cluster: 1, mem: 0, col: 0, spare: 2, addr: 77});
    later.push_back('{cluster: 0, mem: 0, col: 1, spare: 0, addr: 9});
    later.push_back('{cluster: 2, mem: 0, col: 0, spare: 0, addr: 5});  // type without spares
    void'(store.append(later));
    store.merge(merged);
    for (int c = 0; c < 3; c++)
      for (int m = 0; m < 4; m++) begin
        int num = c * MAX_MEMS + m;
        repair_state_t want = states[num];
        if (num == 1 * MAX_MEMS + 0) begin
          want.row_en[2] = 1'b1;
          want.row_addr[2] = 77;
        end
        if (num == 0) begin
          want.col_en[0] = 1'b1;
          want.col_bit[0] = 9;
        end
        want.row_committed = want.row_en;
        want.col_committed = want.col_en;
        check(merged[num] == want, $sformatf("memory %0d.%0d merged%s, expected%s", c, m,
                                             tj_dv_pkg_state_text(merged[num]), tj_dv_pkg_state_text(want)));
      end

    // an invalid later pass changes nothing
    store.image[store.passes[1].start+tj_fuse_model::HEADER_W] ^= 1'b1;
    store.walk();
    store.merge(merged);
    check(merged[1*MAX_MEMS+0].row_en[2] == states[1*MAX_MEMS+0].row_en[2], "invalid pass merged");
  endtask

  // Records ordered by walking each cluster's data stream bit by bit, slot 0 first, and taking
  // the enable bits at each stream position in cluster order.
  function automatic void stream_order(int clusters, int mems, type_entry_t types[TYPES],
                                       logic [MAX_CLUSTERS*MAX_MEMS*TYPE_W-1:0] map, repair_state_t states[int],
                                       ref tj_fuse_record_t records[$]);
    tj_fuse_record_t at[MAX_CLUSTERS][int];
    int longest = 0;
    records.delete();
    for (int c = 0; c < clusters; c++) begin
      int position = 0;
      for (int slot = 0; slot < mems; slot++) begin
        int m = mems - 1 - slot;
        type_entry_t e = types[int'(map[(c*MAX_MEMS+m)*TYPE_W+:TYPE_W])];
        int row_bits = int'(e.addr_bits) - int'(e.col_bits);
        repair_state_t st = states[c*MAX_MEMS+m];
        if (e.spare_rows == 0 && e.spare_cols == 0) position++;
        for (int i = 0; i < int'(e.spare_rows); i++) begin
          if (st.row_en[i]) at[c][position] = '{cluster: c, mem: m, col: 0, spare: i, addr: int'(st.row_addr[i])};
          position += 1 + row_bits;
        end
        for (int j = 0; j < int'(e.spare_cols); j++) begin
          if (st.col_en[j]) at[c][position] = '{cluster: c, mem: m, col: 1, spare: j, addr: int'(st.col_bit[j])};
          position += 9;
        end
      end
      if (position > longest) longest = position;
    end
    for (int position = 0; position < longest; position++)
      for (int c = 0; c < clusters; c++)
        if (at[c].exists(position)) records.push_back(at[c][position]);
  endfunction

  function automatic void compare_records(string name, tj_fuse_record_t records[$], tj_fuse_record_t expected[$]);
    check(records.size() == expected.size(), $sformatf("%s: %0d records, expected %0d", name, records.size(),
                                                       expected.size()));
    foreach (records[k])
      if (k < expected.size())
        check(records[k] == expected[k], $sformatf("%s: record %0d %s, expected %s", name, k,
                                                   tj_fuse_model::record_text(records[k]),
                                                   tj_fuse_model::record_text(expected[k])));
  endfunction

  function automatic string tj_dv_pkg_state_text(repair_state_t st);
    string text = "";
    for (int i = 0; i < MAX_SPARE_ROWS; i++) if (st.row_en[i]) text = {text, $sformatf(" R%0d=%0d", i, st.row_addr[i])};
    for (int j = 0; j < MAX_SPARE_COLS; j++) if (st.col_en[j]) text = {text, $sformatf(" C%0d=%0d", j, st.col_bit[j])};
    return text == "" ? " none" : text;
  endfunction

  // BOOT BUDGET
  task automatic test_budget();
    tj_fuse_model store = new();
    type_entry_t types[TYPES];
    logic [MAX_CLUSTERS*MAX_MEMS*TYPE_W-1:0] map = '0;
    foreach (types[t]) types[t] = '0;
    types[0] = make_type(13, 2, 4, 2);  // 66-bit segment
    types[1] = make_type(8, 2, 0, 0);  // pad segment
    for (int c = 0; c < 32; c++)
      for (int m = 0; m < 32; m++) map[(c*MAX_MEMS+m)*TYPE_W+:TYPE_W] = TYPE_W'(c == 3 ? 0 : 1);
    store.set_layout(32, 32, types, map);
    check(store.shift_cycles() == 16 + 32 * 66, $sformatf("shift cycles %0d", store.shift_cycles()));
    store.walk();
    check(store.walk_words() == 1, "an empty array reads one header word");
  endtask

  // READ PORT
  task automatic test_read_port();
    tb_fuse_pkg::clear();
    for (int w = 0; w < tb_fuse_pkg::FUSE_WORDS; w++) tb_fuse_pkg::contents[32*w+:32] = 32'hA5000000 | 32'(w * 7919);
    foreach (raddr_list[k]) begin
      int a = raddr_list[k];
      @(negedge clk);
      rd = 1'b1;
      raddr = 7'(a);
      @(negedge clk);
      rd = 1'b0;
      raddr = 7'($urandom);
      for (int n = 1; n <= 5; n++) begin
        if (n > 1) @(negedge clk);
        if (n == 4) check(rdata == tb_fuse_pkg::word(a), $sformatf("word %0d read 0x%08h", a, rdata));
        else check(rdata != tb_fuse_pkg::word(a), $sformatf("word %0d on rdata %0d cycles after the strobe", a, n));
      end
    end
    check(tb_fuse_pkg::reads.size() == raddr_list.size(), "read log");
  endtask


  // PROGRAM PORT
  task automatic pulse(int addr, int width);
    @(negedge clk);
    pgm = 1'b1;
    paddr = 12'(addr);
    repeat (width) @(negedge clk);
    pgm = 1'b0;
    paddr = 12'($urandom);
    @(negedge clk);
  endtask

  task automatic test_program_port();
    tb_fuse_pkg::clear();
    tb_fuse_pkg::pulse_width = 7;
    pulse(100, 7);
    check(tb_fuse_pkg::contents[100] && $countones(tb_fuse_pkg::contents) == 1, "bit 100 blown");
    check(tb_fuse_pkg::pulses.size() == 1 && tb_fuse_pkg::pulses[0].length == 7 && tb_fuse_pkg::pulses[0].addr == 100,
          "pulse log");
    tb_fuse_pkg::refuse_bit(4095);
    pulse(4095, 7);
    check(!tb_fuse_pkg::contents[4095] && tb_fuse_pkg::pulses[1].refused, "refused bit stays 0");
    check(tb_fuse_pkg::errors == 0, "no protocol error on correct pulses");

    // a short and a long pulse are reported, and the bit is still blown
    pulse(5, 6);
    pulse(6, 8);
    check(tb_fuse_pkg::errors == 2, $sformatf("%0d errors for two pulses of the wrong width", tb_fuse_pkg::errors));
    check(tb_fuse_pkg::contents[5] && tb_fuse_pkg::contents[6], "bits of wrong-width pulses");

    // protocol violations, with the concurrent checks off
    $assertoff;
    tb_fuse_pkg::errors = 0;
    @(negedge clk);
    rd = 1'b1;
    @(negedge clk);
    @(negedge clk);
    rd = 1'b0;
    repeat (5) @(negedge clk);
    check(tb_fuse_pkg::errors == 1, "second read while one is outstanding");
    tb_fuse_pkg::errors = 0;
    @(negedge clk);
    pgm = 1'b1;
    paddr = 12'd40;
    repeat (3) @(negedge clk);
    paddr = 12'd41;
    repeat (4) @(negedge clk);
    pgm = 1'b0;
    @(negedge clk);
    check(tb_fuse_pkg::errors == 1 && !tb_fuse_pkg::contents[40] && !tb_fuse_pkg::contents[41],
          "address moved during a pulse");
    repeat (2) @(negedge clk);
    $asserton;
    tb_fuse_pkg::errors = 0;
  endtask

  initial begin
    string name;
    if (!$value$plusargs("test=%s", name)) name = "all";
    process::self().srandom(7);
    tb_fuse_pkg::stop_on_error = 0;
    test_crc();
    test_fields();
    test_walk();
    test_merge();
    test_budget();
    test_read_port();
    test_program_port();
    $display("%0d checks, %0d mismatches", checks, errors);
    if (errors == 0 && tb_fuse_pkg::errors == 0) $display("TEST PASSED: %s", name);
    else $display("TEST FAILED: %s (first: %s)", name, errors != 0 ? first_error : tb_fuse_pkg::first_error);
    $finish;
  end

endmodule
