// ROW SEGMENT TEST BASE
class tb_segment_test extends tb_fuse_test;
  int picked[$];

  static function int segments_of(type_entry_t e);
    return 1 << int'(e.row_seg_bits);
  endfunction

  // Column positions in one row segment
  static function int slot_width(type_entry_t e);
    return mux_count(e) / segments_of(e);
  endfunction

  static function int line_of(type_entry_t e, int port_row, int col);
    return port_row * segments_of(e) + col / slot_width(e);
  endfunction

  function bit was_picked(int num);
    foreach (picked[k]) if (picked[k] == num) return 1;
    return 0;
  endfunction

  // First small memory not picked yet whose type matches. A seg_bits or col_high of -1
  // matches any value. A required memory that the configuration lacks is a failure.
  function int pick(string what, int seg_bits, int min_rows, int max_rows = 4, int min_cols = 0,
                    int col_high = -1, bit required = 1);
    for (int c = 0; c < N_CLUSTERS; c++)
      for (int m = 0; m < N_MEMS; m++) begin
        int num = tb_env::number(c, m);
        type_entry_t e = env.entry_of(num);
        if (was_picked(num) || e.addr_bits > 11) continue;
        if (seg_bits >= 0 && int'(e.row_seg_bits) != seg_bits) continue;
        if (int'(e.spare_rows) < min_rows || int'(e.spare_rows) > max_rows) continue;
        if (int'(e.spare_cols) < min_cols) continue;
        if (col_high >= 0 && int'(e.col_high) != col_high) continue;
        picked.push_back(num);
        $display("[%0d] %s: memory %s (S = %0d, mux %0d, Rs %0d, Cs %0d, col_high %0d, key 0x%0h)", cycle, what,
                 tb_scoreboard::mem_name(num), segments_of(e), mux_count(e), e.spare_rows, e.spare_cols, e.col_high,
                 e.row_key);
        return num;
      end
    if (required) env.fail($sformatf("the %s configuration has no memory for %s", CONFIG, what));
    return -1;
  endfunction

  // DEFECTS
  // Every bit of count adjacent column positions of one port row, from position first.
  function void add_run(int num, tj_fault_kind_e kind, int port_row, int first, int count);
    type_entry_t e = env.entry_of(num);
    tj_fault_map map = env.fault_map(num);
    for (int col = first; col < first + count; col++)
      for (int b = 0; b < int'(e.width); b++) void'(map.add_cell(kind, phys_row_of(e, port_row), col, b));
  endfunction

  // REPAIR PORT
  function void port_lines(int num, ref int lines[$]);
    tj_rport_t port = srams[num].repair_now;
    lines.delete();
    for (int i = 0; i < MAX_SPARE_ROWS; i++) if (port.rr_en[i]) lines.push_back(int'(port.rr_addr[i]));
    lines.sort();
  endfunction

  static function string list_text(int values[$]);
    string text = "";
    foreach (values[k]) text = {text, $sformatf(" %0d", values[k])};
    return values.size() == 0 ? " none" : text;
  endfunction

  // The set of element lines on the repair port, worked out by hand.
  function void expect_lines(int num, int expected[$]);
    int seen[$];
    if (num < 0) return;
    port_lines(num, seen);
    expected.sort();
    if (seen != expected)
      env.fail($sformatf("memory %s: element lines on the repair port%s, worked out by hand%s",
                         tb_scoreboard::mem_name(num), list_text(seen), list_text(expected)));
  endfunction

  function void expect_hand(int num, verdict_e verdict, int retries, bit [3:0] new_rows, bit [1:0] new_cols,
                            bit [3:0] bad_rows, bit [1:0] bad_cols);
    if (num >= 0) expect_result(env, num, verdict, retries, new_rows, new_cols, bad_rows, bad_cols);
  endfunction

  // FLOW
  // A full run against the model and the solver, the chains read back against the model, and
  // a VERIFY-only re-test of every repaired memory that must pass.
  task flow_and_retest(int list[$], string what);
    int clusters[$];
    int repaired[$];
    repair_state_t seen[int];
    mem_result_t result;

    env.enable_only(list);
    run_and_check(CTRL_ALL);
    foreach (list[k]) begin
      tj_mem_outcome out = model.outcome[list[k]/MAX_MEMS][list[k]%MAX_MEMS];
      bit known = 0;
      if (out.verdict == VERDICT_REPAIRED) repaired.push_back(list[k]);
      foreach (clusters[n]) if (clusters[n] == list[k] / MAX_MEMS) known = 1;
      if (!known) clusters.push_back(list[k] / MAX_MEMS);
    end
    env.read_results();

    foreach (clusters[n]) begin
      env.chain_read(clusters[n], seen);
      foreach (list[k]) begin
        tj_mem_outcome out = model.outcome[list[k]/MAX_MEMS][list[k]%MAX_MEMS];
        if (list[k] / MAX_MEMS != clusters[n]) continue;
        if (seen[list[k]] != tb_env::spares_only(out.final_state))
          env.fail($sformatf("%s: memory %s chain reads%s, model%s", what, tb_scoreboard::mem_name(list[k]),
                             tb_env::state_text(seen[list[k]]), tb_env::state_text(out.final_state)));
      end
    end

    if (repaired.size() == 0) return;
    env.enable_only(repaired);
    run_and_check(CTRL_VERIFY);
    foreach (repaired[k]) begin
      env.read_result(repaired[k], result);
      env.check(result.verdict == VERDICT_PASS, $sformatf("%s: memory %s repaired, then verify alone gives %s", what,
                                                          tb_scoreboard::mem_name(repaired[k]),
                                                          result.verdict.name()));
    end
    $display("[%0d] %s: %0d of %0d memories repaired and re-tested clean", cycle, what, repaired.size(),
             list.size());
    env.enable_only(list);
  endtask
endclass

// TYPE_GEOM ROW SEGMENT FIELD
class test_seg_regs extends tb_segment_test;
  localparam bit [31:0] GEOM_MASK = 32'h1F73_7FFF;  // every field of TYPE_GEOM

  virtual task body();
    bit [31:0] word;
    int used[$];
    int spare_type;
    type_entry_t e;

    standard_setup();
    used_types(used);
    spare_type = unused_type(used);

    // reset values from the packed form
    for (int t = 0; t < TYPES; t++) begin
      env.apb.read(REG_TYPE_GEOM + 16'(8 * t), word);
      env.check(word == release_word(TYPE_RESET[t]) + (32'(TYPE_RESET[t].row_seg_bits) << 26),
                $sformatf("TYPE_GEOM[%0d] 0x%08h after reset, TYPE_RESET gives 0x%08h with row_seg_bits %0d", t, word,
                          release_word(TYPE_RESET[t]) + (32'(TYPE_RESET[t].row_seg_bits) << 26),
                          TYPE_RESET[t].row_seg_bits));
    end

    // the field and the unlisted bits on a type no memory uses
    if (spare_type >= 0) begin
      env.apb.write(REG_TYPE_GEOM + 16'(8 * spare_type), 32'hFFFF_FFFF);
      env.apb.read(REG_TYPE_GEOM + 16'(8 * spare_type), word);
      env.check(word == GEOM_MASK, $sformatf("TYPE_GEOM[%0d] 0x%08h after writing all ones, expected 0x%08h",
                                             spare_type, word, GEOM_MASK));
      for (int s = 0; s < 4; s++) begin
        bit [31:0] written = release_word(TYPE_RESET[used[0]]) | (32'(s) << 26);
        env.apb.write(REG_TYPE_GEOM + 16'(8 * spare_type), written);
        env.apb.read(REG_TYPE_GEOM + 16'(8 * spare_type), word);
        env.check(word == written, $sformatf("TYPE_GEOM[%0d] 0x%08h after writing row_seg_bits %0d as 0x%08h",
                                             spare_type, word, s, written));
      end
      env.write_type(spare_type, TYPE_RESET[spare_type]);
    end

    // each legality rule makes a used entry invalid, and START is refused
    e = env.types[used[0]];
    refused_entry(used[0], with_segments(e, 2, 1, 2), "two row segments at mux 4");
    refused_entry(used[0], with_segments(e, 3, 2, 4), "four row segments at mux 8");
    refused_entry(used[0], with_segments(e, 4, 1, 3), "three spare rows in two row segments");
    refused_entry(used[0], with_segments(e, 4, 2, 2), "two spare rows in four row segments");
    refused_entry(used[0], with_segments(e, 4, 3, 4), "row_seg_bits 3");
    refused_entry(used[0], with_segments(e, int'(e.col_bits), 3, int'(e.spare_rows)), "row_seg_bits 3 alone");

    // an invalid entry that no enabled memory uses does not refuse START
    if (used.size() > 1) unused_invalid(used);

    // a release 1.0 word keeps its meaning
    foreach (used[k])
      if (TYPE_RESET[used[k]].row_seg_bits == 0) begin
        release_entry(used[k]);
        break;
      end

    // a legal segmented entry, where the collars have row segments
    foreach (used[k])
      if (TYPE_RESET[used[k]].row_seg_bits != 0) begin
        legal_segments(used[k]);
        break;
      end
  endtask

  // TYPE_GEOM as release 1.0 lays it out, without the row segment field.
  static function bit [31:0] release_word(type_entry_t e);
    bit [31:0] w = '0;
    w[3:0] = e.addr_bits;
    w[11:4] = e.width;
    w[14:12] = e.col_bits;
    w[17:16] = e.latency;
    w[22:20] = e.spare_rows;
    w[25:24] = e.spare_cols;
    w[28] = e.col_high;
    return w;
  endfunction

  // Legal ranges of the Memory types table.
  static function bit legal(type_entry_t e);
    int segments = 1 << int'(e.row_seg_bits);
    if (!(e.addr_bits inside {[8 : 13]}) || !(e.width inside {[8 : 144]}) || !(e.col_bits inside {[2 : 4]})) return 0;
    if (!(e.latency inside {[1 : 3]}) || e.spare_rows > 4 || e.spare_cols > 2 || e.row_seg_bits > 2) return 0;
    if (e.row_seg_bits == 0) return 1;
    return segments <= (1 << int'(e.col_bits)) / 4 && int'(e.spare_rows) % segments == 0;
  endfunction

  // The entry with only the mux, the row segments and the spare rows changed, so every other
  // field stays legal.
  static function type_entry_t with_segments(type_entry_t e, int col_bits, int seg_bits, int spare_rows);
    type_entry_t out = e;
    out.col_bits = 3'(col_bits);
    out.row_seg_bits = 2'(seg_bits);
    out.spare_rows = 3'(spare_rows);
    return out;
  endfunction

  function void used_types(ref int used[$]);
    bit [TYPES-1:0] seen = '0;
    used.delete();
    for (int c = 0; c < N_CLUSTERS; c++)
      for (int m = 0; m < N_MEMS; m++) begin
        int t = type_of(c, m);
        if (!seen[t] && env.entry_of(tb_env::number(c, m)).addr_bits <= 11) used.push_back(t);
        seen[t] = 1;
      end
  endfunction

  function int unused_type(int used[$]);
    for (int t = TYPES - 1; t >= 0; t--) begin
      bit in_use = 0;
      for (int c = 0; c < N_CLUSTERS; c++) for (int m = 0; m < N_MEMS; m++) if (type_of(c, m) == t) in_use = 1;
      if (!in_use) return t;
    end
    return -1;
  endfunction

  task enable_type(int t);
    int list[$];
    for (int c = 0; c < N_CLUSTERS; c++)
      for (int m = 0; m < N_MEMS; m++) if (type_of(c, m) == t) list.push_back(tb_env::number(c, m));
    env.enable_only(list);
  endtask

  // The invalid entry reads back as written, START gets PSLVERR and ERR_CONFIG, and no run
  // starts.
  task refused_entry(int t, type_entry_t broken, string why);
    bit [31:0] word;
    type_entry_t kept = env.types[t];
    bit [31:0] written = release_word(broken) | (32'(broken.row_seg_bits) << 26);
    env.check(!legal(broken), $sformatf("test entry with %s is legal", why));
    enable_type(t);
    env.write_type(t, broken);
    env.apb.read(REG_TYPE_GEOM + 16'(8 * t), word);
    env.check(word == written, $sformatf("TYPE_GEOM[%0d] 0x%08h with %s, written 0x%08h", t, word, why, written));
    env.apb.write(REG_ERROR, 32'h0);
    env.apb.write(REG_CTRL, CTRL_START | CTRL_ALL, 1);
    env.idle(5);
    env.apb.read(REG_STATUS, word);
    env.check(!word[STATUS_BUSY], $sformatf("run started with %s (STATUS 0x%08h)", why, word));
    env.apb.read(REG_ERROR, word);
    env.check(word[3:0] == ERR_CONFIG, $sformatf("ERROR %0d after START with %s, expected %0d", word[3:0], why,
                                                 ERR_CONFIG));
    env.apb.write(REG_ERROR, 32'h0);
    env.write_type(t, kept);
  endtask

  // Row segment bits 3 on a type whose memories are all disabled.
  task unused_invalid(int used[$]);
    int list[$];
    type_entry_t kept = env.types[used[1]];
    for (int c = 0; c < N_CLUSTERS; c++)
      for (int m = 0; m < N_MEMS; m++) if (type_of(c, m) == used[0]) list.push_back(tb_env::number(c, m));
    env.write_type(used[1], with_segments(kept, int'(kept.col_bits), 3, int'(kept.spare_rows)));
    env.enable_only(list);
    env.clear_faults();
    void'(env.fault_map(list[0]).add_cell(STUCK1, 3, 1, 2));
    run_and_check(CTRL_ALL);
    env.write_type(used[1], kept);
  endtask

  // The 1.0 word written straight to the register, then a checked run over that type.
  task release_entry(int t);
    bit [31:0] word;
    type_entry_t e = env.types[t];
    int num;
    env.apb.write(REG_TYPE_GEOM + 16'(8 * t), release_word(e));
    env.apb.read(REG_TYPE_GEOM + 16'(8 * t), word);
    env.check(word == release_word(e), $sformatf("TYPE_GEOM[%0d] 0x%08h, release 1.0 word 0x%08h", t, word,
                                                release_word(e)));
    enable_type(t);
    env.clear_faults();
    num = -1;
    for (int c = 0; c < N_CLUSTERS && num < 0; c++)
      for (int m = 0; m < N_MEMS && num < 0; m++) if (type_of(c, m) == t) num = tb_env::number(c, m);
    env.fault_map(num).add_row(e, STUCK0, 6);
    void'(env.fault_map(num).add_cell(STUCK1, 11, mux_count(e) - 1, int'(e.width) - 1));
    run_and_check(CTRL_ALL);
  endtask

  // The configured entry written again is accepted, and a run with a defect inside one row
  // segment repairs it with one element.
  task legal_segments(int t);
    type_entry_t e = env.types[t];
    int num = -1;
    env.write_type(t, e);
    enable_type(t);
    env.clear_faults();
    for (int c = 0; c < N_CLUSTERS && num < 0; c++)
      for (int m = 0; m < N_MEMS && num < 0; m++) if (type_of(c, m) == t) num = tb_env::number(c, m);
    add_run(num, STUCK1, 4, slot_width(e), 2);
    env.enable_only('{num});
    run_and_check(CTRL_ALL);
    env.read_results();
    expect_result(env, num, VERDICT_REPAIRED, 0, 4'b0001, 2'b00);
    expect_lines(num, '{line_of(e, 4, slot_width(e))});
  endtask
endclass

// FULL FLOW WITH ROW SEGMENT DEFECTS
class test_seg_flow extends tb_segment_test;
  virtual task body();
    int keyed, quad_high, short_rows, pair, quad, plain;
    int list[$];
    int none[$];
    int rounds = 2;
    void'($value$plusargs("rounds=%d", rounds));
    standard_setup();

    // most specific first, so each case finds its own memory
    keyed = pick("S = 2 with col_high", 1, 2, 4, 0, 1);
    short_rows = pick("S = 2 with two elements", 1, 2, 2);
    pair = pick("S = 2 with four elements and a spare column", 1, 4, 4, 1);
    quad = pick("S = 4 with a spare column", 2, 4, 4, 1, 0, 0);
    quad_high = pick("S = 4 with col_high", 2, 4, 4, 0, 1, 0);
    if (quad < 0) quad = pick("S = 4 with a spare column", 2, 4, 4, 1);
    plain = pick("no row segments", 0, 1);
    foreach (picked[k]) list.push_back(picked[k]);
    if (list.size() == 0) return;

    // part of one row, and a bit line of the other segment
    if (pair >= 0) begin
      type_entry_t e = env.entry_of(pair);
      add_run(pair, STUCK1, 5, 1, 2);
      env.fault_map(pair).add_column(e, STUCK0, slot_width(e) + 1, 3);
    end

    // two segments of one row, a run across a segment boundary and a bit line
    if (quad >= 0) begin
      add_run(quad, STUCK1, 9, 1, 2);
      add_run(quad, STUCK1, 9, 9, 1);
      add_run(quad, STUCK1, 13, 7, 2);
      env.fault_map(quad).add_column(env.entry_of(quad), STUCK0, 4, 0);
    end

    // across the boundary with the column bits high
    if (keyed >= 0) begin
      type_entry_t e = env.entry_of(keyed);
      add_run(keyed, STUCK1, 3, slot_width(e) - 1, 2);
    end
    if (quad_high >= 0) add_run(quad_high, STUCK0, 11, 13, 2);

    // three lines against two elements
    if (short_rows >= 0) begin
      type_entry_t e = env.entry_of(short_rows);
      add_run(short_rows, STUCK1, 1, 0, 2);
      add_run(short_rows, STUCK1, 2, 0, 2);
      add_run(short_rows, STUCK1, 3, slot_width(e), 1);
    end

    // a type without row segments beside them
    if (plain >= 0) begin
      type_entry_t e = env.entry_of(plain);
      env.fault_map(plain).add_row(e, STUCK0, 9);
      void'(env.fault_map(plain).add_cell(STUCK1, 30, 2, int'(e.width) > 6 ? 6 : 0));
    end

    flow_and_retest(list, "seg_flow directed");

    // verdicts and lines worked out by hand
    expect_hand(pair, VERDICT_REPAIRED, 0, 4'b0001, 2'b01, 4'b0000, 2'b00);
    expect_hand(quad, VERDICT_REPAIRED, 0, 4'b1111, 2'b01, 4'b0000, 2'b00);
    expect_hand(keyed, VERDICT_REPAIRED, 0, 4'b0011, 2'b00, 4'b0000, 2'b00);
    expect_hand(quad_high, VERDICT_REPAIRED, 0, 4'b0001, 2'b00, 4'b0000, 2'b00);
    expect_hand(short_rows, VERDICT_UNREPAIRABLE, 0, 4'b0000, 2'b00, 4'b0000, 2'b00);
    expect_lines(pair, '{10});
    expect_lines(quad, '{36, 38, 53, 54});
    expect_lines(keyed, '{6, 7});
    expect_lines(quad_high, '{47});
    expect_lines(short_rows, none);

    // random maps with row segment defects among the other classes
    for (int r = 0; r < rounds; r++) begin
      chip_seed = env.seed * 100 + r;
      process::self().srandom(chip_seed);
      foreach (list[k]) random_faults(list[k]);
      flow_and_retest(list, $sformatf("seg_flow chip seed %0d", chip_seed));
    end
  endtask
endclass

// SPARE TEST OF SEGMENTED SPARE ROWS
// One bad cell marks the one element whose slot holds it, and the other elements of that
// physical spare row take lines in the array.
class test_seg_spare_test extends tb_segment_test;
  virtual task body();
    int keyed, short_rows, pair, quad;
    int list[$];
    type_entry_t e;
    standard_setup();

    keyed = pick("S = 2 with col_high", 1, 2, 4, 0, 1, 0);
    short_rows = pick("S = 2 with two elements", 1, 2, 2);
    pair = pick("S = 2 with four elements", 1, 4);
    quad = pick("S = 4", 2, 4);
    foreach (picked[k]) list.push_back(picked[k]);
    if (list.size() == 0) return;

    // slot 1 of physical spare row 1 is element 3
    if (pair >= 0) begin
      e = env.entry_of(pair);
      void'(env.fault_map(pair).add_spare_row_cell(STUCK1, 1, slot_width(e) + 1, 2));
      add_run(pair, STUCK1, 4, 0, 1);
      add_run(pair, STUCK1, 12, slot_width(e), 1);
      add_run(pair, STUCK1, 13, slot_width(e) + 2, 2);
    end

    // position 5 is in slot 1 of the one physical spare row
    if (quad >= 0) begin
      void'(env.fault_map(quad).add_spare_row_cell(STUCK0, 0, 5, 0));
      add_run(quad, STUCK1, 2, 0, 1);
      add_run(quad, STUCK1, 6, 12, 1);
      add_run(quad, STUCK1, 7, 9, 1);
    end

    if (short_rows >= 0) begin
      e = env.entry_of(short_rows);
      void'(env.fault_map(short_rows).add_spare_row_cell(STUCK1, 0, 0, int'(e.width) - 1));
      add_run(short_rows, STUCK0, 7, 1, 1);
    end

    // port row 0 is reached at physical row 0 in the spare test and at the key in the array
    if (keyed >= 0) begin
      e = env.entry_of(keyed);
      void'(env.fault_map(keyed).add_spare_row_cell(STUCK1, 0, slot_width(e), 0));
      add_run(keyed, STUCK1, 0, 0, 1);
    end

    flow_and_retest(list, "seg_spare_test");

    expect_hand(pair, VERDICT_REPAIRED, 0, 4'b0111, 2'b00, 4'b1000, 2'b00);
    expect_hand(quad, VERDICT_REPAIRED, 0, 4'b1101, 2'b00, 4'b0010, 2'b00);
    expect_hand(short_rows, VERDICT_REPAIRED, 0, 4'b0010, 2'b00, 4'b0001, 2'b00);
    expect_hand(keyed, VERDICT_REPAIRED, 0, 4'b0001, 2'b00, 4'b0010, 2'b00);
    expect_lines(pair, '{8, 25, 27});
    expect_lines(quad, '{8, 27, 30});
    expect_lines(short_rows, '{14});
    expect_lines(keyed, '{0});
  endtask
endclass

// ELEMENT FAULTY ONLY WHEN REMAPPED
// The spare test drives every element in its own slot, so it passes them all. Verify then
// blames the remapped element and retry moves its line to the next one. With two elements and
// a second line found later in the march, losing the first leaves too few.
class test_seg_remap extends tb_segment_test;
  virtual task body();
    int pair, short_rows;
    int list[$];
    int none[$];
    type_entry_t e;
    standard_setup();

    pair = pick("S = 2 with four elements", 1, 4);
    short_rows = pick("S = 2 with two elements", 1, 2, 2);
    foreach (picked[k]) list.push_back(picked[k]);
    if (list.size() == 0) return;

    // element 0 takes line {10, 1} away from its slot
    if (pair >= 0) begin
      e = env.entry_of(pair);
      env.fault_map(pair).add_remapped_element(e, STUCK1, 0, 5);
      add_run(pair, STUCK1, 10, slot_width(e), 1);
    end

    // {10, 1} fails on R0 before {20, 0} fails on R1, so element 0 is remapped there too
    if (short_rows >= 0) begin
      e = env.entry_of(short_rows);
      env.fault_map(short_rows).add_remapped_element(e, STUCK0, 0, int'(e.width) - 1);
      add_run(short_rows, STUCK1, 10, slot_width(e) + 1, 1);
      add_run(short_rows, STUCK0, 20, 2, 1);
    end

    flow_and_retest(list, "seg_remap");

    expect_hand(pair, VERDICT_REPAIRED, 1, 4'b0010, 2'b00, 4'b0001, 2'b00);
    expect_hand(short_rows, VERDICT_UNREPAIRABLE, 1, 4'b0000, 2'b00, 4'b0001, 2'b00);
    expect_lines(pair, '{21});
    expect_lines(short_rows, none);
  endtask
endclass

// FUSE PASSES AND BOOT OF SEGMENTED MEMORIES
// Two passes: wafer sort with two elements and a column on one memory, so fields follow a row
// entry of more than rb + 1 bits, then final test with a new line on a repaired memory and a
// defect inside one of its committed elements.
class test_seg_fuse_boot extends tb_segment_test;
  virtual task body();
    bit ok;
    int pair, quad, keyed, plain;
    int list[$];
    tj_fuse_record_t records[$];
    repair_state_t merged[int];
    int every_cluster[$];
    type_entry_t e;

    require_fuse(ok);
    if (!ok) return;
    wait_boot();
    new_store();
    standard_setup();
    set_pulse_width(6);

    keyed = pick("S = 2 with col_high", 1, 2, 4, 0, 1, 0);
    pair = pick("S = 2 with four elements and a spare column", 1, 4, 4, 1);
    quad = pick("S = 4", 2, 4);
    plain = pick("no row segments", 0, 1, 4, 0, -1, 0);
    foreach (picked[k]) list.push_back(picked[k]);
    if (pair < 0 || quad < 0) return;
    env.enable_only(list);
    for (int c = 0; c < N_CLUSTERS; c++) every_cluster.push_back(c);

    // wafer sort
    e = env.entry_of(pair);
    add_run(pair, STUCK1, 5, 1, 2);
    add_run(pair, STUCK1, 6, slot_width(e), 1);
    env.fault_map(pair).add_column(e, STUCK0, slot_width(e) + 1, 3);
    add_run(quad, STUCK1, 9, 5, 1);
    add_run(quad, STUCK1, 14, 15, 1);
    if (keyed >= 0) add_run(keyed, STUCK1, 3, slot_width(env.entry_of(keyed)) - 1, 2);
    if (plain >= 0) env.fault_map(plain).add_row(env.entry_of(plain), STUCK1, 12);
    run_and_check(CTRL_ALL);
    env.read_results();
    expect_result(env, pair, VERDICT_REPAIRED, 0, 4'b0011, 2'b01);
    expect_result(env, quad, VERDICT_REPAIRED, 0, 4'b0011, 2'b00);
    model.pass_records(records);
    expect_record(records, pair, 0, 0, 10);
    expect_record(records, pair, 0, 1, 13);
    expect_record(records, pair, 1, 0, 3);
    expect_record(records, quad, 0, 0, 37);
    expect_record(records, quad, 0, 1, 59);
    fuse_and_reboot(list, "wafer sort");
    store.merge(merged);
    check_registers(merged, "after the wafer sort boot", every_cluster);

    // final test
    env.enable_only(list);
    add_run(pair, STUCK1, 14, slot_width(e), 1);
    void'(env.fault_map(quad).add_spare_row_cell(STUCK1, 0, 6, 1));
    run_and_check(CTRL_ALL);
    records.delete();
    model.pass_records(records);
    expect_record(records, pair, 0, 2, 29);
    foreach (records[k])
      if (records[k].cluster * MAX_MEMS + records[k].mem == pair)
        env.check(records[k].spare >= (records[k].col ? 1 : 2),
                  $sformatf("final test rewrites committed spare %0d of memory %s", records[k].spare,
                            tb_scoreboard::mem_name(pair)));
    fuse_and_reboot(list, "final test");
    store.merge(merged);
    check_registers(merged, "after the final test boot", every_cluster);
  endtask

  // A record worked out by hand must be in the model's pass.
  function void expect_record(tj_fuse_record_t records[$], int num, bit col, int spare, int addr);
    foreach (records[k])
      if (records[k].cluster * MAX_MEMS + records[k].mem == num && records[k].col == col && records[k].spare == spare &&
          records[k].addr == addr)
        return;
    env.fail($sformatf("memory %s: no record for spare %s %0d at %0d among the %0d of the pass",
                       tb_scoreboard::mem_name(num), col ? "column" : "row", spare, addr, records.size()));
  endfunction
endclass

function automatic tb_test create_segment_test(string name);
  case (name)
    "seg_regs": begin
      test_seg_regs t = new();
      return t;
    end
    "seg_flow": begin
      test_seg_flow t = new();
      return t;
    end
    "seg_spare_test": begin
      test_seg_spare_test t = new();
      return t;
    end
    "seg_remap": begin
      test_seg_remap t = new();
      return t;
    end
    "seg_fuse_boot": begin
      test_seg_fuse_boot t = new();
      return t;
    end
    default: return null;
  endcase
endfunction
