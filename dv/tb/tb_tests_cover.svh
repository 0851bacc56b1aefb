// SHORT PROGRAM
// W0, R0 W1, R1 over every section: 4N operations, enough for the stuck-at cells these tests
// inject, so the many rounds of a retry test stay short.
function automatic tb_program cover_program();
  tb_program p = new();
  p.bg[0] = '{invert_odd_col: 1'b0, invert_odd_row: 1'b1, tile: 32'h0000_0000};
  p.elem[0] = tb_program::march(0, 0, 0, '{OP_W0});
  p.elem[1] = tb_program::march(0, 1, 0, '{OP_R0, OP_W1});
  p.elem[2] = tb_program::march(1, 0, 0, '{OP_R1});
  p.set_section(SEC_SPARE, 0, 2);
  p.set_section(SEC_ARRAY, 0, 2);
  p.set_section(SEC_VERIFY, 0, 2);
  return p;
endfunction

// REPAIR SIZES
// Whole rows can only take spare rows and whole bit lines only spare columns, so every pair of
// new row and column counts is forced. The two memories of the four-row, two-column type in
// cluster 0 each take one pair per run.
class test_cover_repair_pairs extends tb_test;
  virtual task body();
    int mems[2] = '{tb_env::number(0, 2), tb_env::number(0, 3)};
    int pairs[$];

    env.load_program(cover_program());
    env.set_budget(1000);
    env.enable_only('{mems[0], mems[1]});
    for (int r = 0; r <= MAX_SPARE_ROWS; r++)
      for (int c = 0; c <= MAX_SPARE_COLS; c++) if (r + c != 0) pairs.push_back(4 * r + c);

    for (int k = 0; k < pairs.size(); k += 2) begin
      for (int n = 0; n < 2; n++) begin
        tj_fault_map map = env.fault_map(mems[n]);
        type_entry_t e = env.entry_of(mems[n]);
        map.clear();
        if (k + n >= pairs.size()) continue;
        for (int r = 0; r < pairs[k+n] / 4; r++) map.add_row(e, r % 2 ? STUCK1 : STUCK0, 5 + 11 * r + n);
        for (int c = 0; c < pairs[k+n] % 4; c++) map.add_column(e, c % 2 ? STUCK0 : STUCK1, 2 + c + n, 17 + 60 * c);
      end

      run_and_check(CTRL_ALL);
      env.read_results();
      for (int n = 0; n < 2 && k + n < pairs.size(); n++) begin
        mem_result_t seen = env.result_of(mems[n]);
        env.check(seen.verdict == VERDICT_REPAIRED && $countones(seen.new_rows) == pairs[k+n] / 4 &&
                  $countones(seen.new_cols) == pairs[k+n] % 4,
                  $sformatf("memory %s: %s with rows %b columns %b, expected REPAIRED with %0d rows and %0d columns",
                            tb_scoreboard::mem_name(mems[n]), seen.verdict.name(), seen.new_rows, seen.new_cols,
                            pairs[k+n] / 4, pairs[k+n] % 4));
      end
    end
  endtask
endclass

// RETRY COUNTS
// One failing cell, and the first few spares fail only where the analyzer maps them. Every
// verify then blames the one spare in use, so a memory with k such spares retries k times,
// spare rows first and then the columns.
class test_cover_retries extends tb_test;
  virtual task body();
    int mems[2] = '{tb_env::number(0, 2), tb_env::number(0, 3)};
    int counts[4] = '{3, 4, 5, 6};
    int phys_row = 9;
    int column = 3;
    int data_bit = 100;

    env.load_program(cover_program());
    env.set_budget(1000);
    env.enable_only('{mems[0], mems[1]});

    for (int k = 0; k < 4; k += 2) begin
      for (int n = 0; n < 2; n++) begin
        tj_fault_map map = env.fault_map(mems[n]);
        type_entry_t e = env.entry_of(mems[n]);
        int port_row = (phys_row ^ int'(e.row_key)) & (row_count(e) - 1);
        map.clear();
        void'(map.add_cell(STUCK1, phys_row, column, data_bit));
        for (int s = 0; s < counts[k+n]; s++)
          if (s < int'(e.spare_rows)) map.add_spare_row(e, STUCK0, s, 1, port_row);
          else map.add_spare_col(e, STUCK0, s - int'(e.spare_rows), 1, data_bit);
      end

      run_and_check(CTRL_ALL);
      env.read_results();
      for (int n = 0; n < 2; n++) begin
        mem_result_t seen = env.result_of(mems[n]);
        env.check(int'(seen.retries) == counts[k+n], $sformatf("memory %s: %0d retries, expected %0d",
                                                               tb_scoreboard::mem_name(mems[n]), seen.retries,
                                                               counts[k+n]));
        if (counts[k+n] < SPARES)
          env.check(seen.verdict == VERDICT_REPAIRED, $sformatf("memory %s: %s after %0d retries, expected REPAIRED",
                                                                tb_scoreboard::mem_name(mems[n]), seen.verdict.name(),
                                                                seen.retries));
      end
    end
  endtask
endclass

// ABORT IN THE SPARE COLUMN PASS
// The spare test of a type with spare columns ends with a pass in RMODE_COL_MAP. An abort that
// lands there must leave the same state as one in the spare row pass.
class test_cover_abort_columns extends test_abort_phases;
  virtual task body();
    int first = tb_env::number(0, 0);
    int group[$] = '{tb_env::number(0, 2), tb_env::number(0, 3)};
    int later = tb_env::number(0, 4);
    longint unsigned abort_at;
    bit done;
    bit [31:0] word;

    standard_setup();
    env.enable_only('{first, group[0], group[1], later});
    foreach (group[k]) void'(env.fault_map(group[k]).add_cell(STUCK0, 7 + k, 4, 33));

    foreach (srams[num]) srams[num].scramble_contents();
    build_model();
    model.predict_all(phase_sel(CTRL_ALL));
    env.start(CTRL_ALL);
    while (srams[group[0]].ops.size() == 0 || srams[group[0]].ops[$].rmode != RMODE_COL_MAP ||
           !srams[group[0]].ops[$].in_group)
      @(env.sys.cb);
    env.idle($urandom_range(1, 20));
    env.abort();
    abort_at = cycle;
    env.wait_done(100_000, done);
    if (!done) return;

    env.read_results();
    check_memory(first, CTRL_ALL, 0);
    env.active[first] = model.outcome[0][first%MAX_MEMS].final_state;
    foreach (group[k]) check_aborted(group[k], "spare column", abort_at);
    check_aborted(later, "spare column", abort_at);
    env.apb.read(REG_POWER, word);
    env.check(word[15:0] == 0, $sformatf("active power %0d after abort", word[15:0]));

    run_and_check(CTRL_ALL);
  endtask
endclass

// REFUSALS
// A START while an APB chain is open, writes to left-out units, refused log writes, an empty
// fuse pass and a PROGRAM while one cluster's link is down.
class test_cover_refusals extends tb_link_test;
  virtual task body();
    int cluster = N_CLUSTERS - 1;
    bit [31:0] word;
    bit [31:0] earlier;
    int polls = 0;
    int pulses;

    process::self().srandom(env.seed);
    pick_memories();
    standard_setup();

    // START with a chain open
    env.chain_command(0, 2);
    env.apb.write(REG_CTRL, CTRL_START | CTRL_ARRAY, 1);
    expect_error(ERR_BUSY, "START with a chain open");
    env.apb.read(REG_CHAIN_CTRL, word);
    env.check(word[1], "a refused START closed the chain");
    env.chain_command(0, 5);

    // chain data and UPDATE with no chain open
    env.apb.write(REG_CHAIN_DATA, 32'hA5A5_0F0F);
    env.check_waits("CHAIN_DATA write with no chain open", 5);
    env.apb.read(REG_CHAIN_DATA, word);
    env.check(word == 0, $sformatf("CHAIN_DATA 0x%08h after a write with no chain open", word));
    env.apb.write(REG_CHAIN_CTRL, 32'h4);
    env.check_waits("UPDATE with no chain open", 5);
    env.apb.read(REG_CHAIN_CTRL, word);
    env.check(word[2] && !word[1], $sformatf("CHAIN_CTRL 0x%08h after UPDATE with no chain open", word));
    expect_error(ERR_CHAIN, "UPDATE with no chain open");

    if (!HAS_OPTIONS) begin
      env.apb.write(tb_fuse_test::REG_FUSE_PULSE, 32'd50, 1);
      expect_error(ERR_NOT_BUILT, "a fuse register write without fuses");
      env.apb.write(REG_DIAG_CTRL, 32'h1, 1);
      expect_error(ERR_NOT_BUILT, "a log register write without the log");
      env.apb.read(tb_fuse_test::REG_FUSE_PULSE, word);
      env.check(word == 0, $sformatf("FUSE_PULSE reads 0x%08h without fuses", word));
      checked_run();
      return;
    end

    // log window
    env.apb.write(REG_DIAG_COUNT, 32'h5, 1);
    env.apb.write(16'h05F0, 32'h1, 1);
    expect_error(ERR_NONE, "refused log writes");

    // empty pass
    pulses = tb_fuse_pkg::pulses.size();
    env.apb.write(tb_fuse_test::REG_FUSE_CTRL, 32'h1);
    do begin
      env.idle(20);
      env.apb.read(tb_fuse_test::REG_FUSE_STATUS, word);
      polls++;
    end while (word[0] && polls < 2000);
    env.check(word[1] && !word[2] && !word[3] && word[15:8] == 0,
              $sformatf("FUSE_STATUS 0x%08h after a pass with no new spare", word));
    env.check(tb_fuse_pkg::pulses.size() == pulses, "a pass with no new spare pulsed a fuse bit");
    expect_error(ERR_NONE, "a pass with no new spare");

    // PROGRAM with a link down: the cluster's reset takes the link down, and with its downstream
    // beats dropped no DN_SYNC brings it back.
    earlier = word;
    env.links.down_drop[cluster] = 1'b1;
    env.pulse_reset(BLOCK_CLUSTER, cluster, 0, 3);
    polls = 0;
    while (tb_link_pkg::ready[cluster] && polls++ < 1000) env.idle(1);
    env.check(!tb_link_pkg::ready[cluster], $sformatf("link %0d still up after its cluster's reset", cluster));
    env.idle(40);
    env.apb.write(REG_ERROR, 32'h0);
    env.apb.write(tb_fuse_test::REG_FUSE_CTRL, 32'h1, 1);
    expect_error(ERR_LINK, "PROGRAM with a link down");
    env.apb.read(tb_fuse_test::REG_FUSE_STATUS, word);
    env.check(word == earlier, $sformatf("FUSE_STATUS 0x%08h after a refused PROGRAM, was 0x%08h", word, earlier));
    env.links.down_drop[cluster] = 1'b0;
    wait_links("the link came back");
    env.apb.write(REG_ERROR, 32'h0);
    checked_run();
  endtask
endclass

// PROGRAM WRITE DURING A GROUP
// A DN_ELEM put on the link while the last cluster runs a group must be ignored with
// FAULT_UNEXPECTED. The element differs from the program, so a copy that took it would no
// longer match the model.
class test_cover_unexpected extends tb_link_test;
  virtual task body();
    int cluster = N_CLUSTERS - 1;
    link_beat_t beats[$];
    dn_elem_t elem;
    bit [LINK_PAYLOAD_W-1:0] payload;
    bit done;
    int waited = 0;

    process::self().srandom(env.seed);
    pick_memories();
    standard_setup();
    env.enable_only(list);
    foreach (srams[num]) srams[num].scramble_contents();
    build_model();
    model.predict_all(phase_sel(CTRL_ALL));
    env.start(CTRL_ALL);
    while (cmd_now[cluster].lane_valid == '0 && waited++ < 200_000) @(env.sys.cb);
    env.check(cmd_now[cluster].lane_valid != '0, $sformatf("no group ran on cluster %0d", cluster));

    elem.index = 5'd4;
    elem.elem = tb_program::march(1, 1, 2, '{OP_W1, OP_R1});
    payload = '0;
    payload[$bits(dn_elem_t)-1:0] = elem;
    beats.push_back(beat(1, int'(DN_ELEM), LINK_DATA_W'(payload[LINK_HEAD_W-1:0])));
    beats.push_back(beat(0, 0, payload[LINK_HEAD_W+:LINK_BODY_W]));
    env.inject_beats(0, cluster, beats);

    env.wait_done(400_000, done);
    if (!done) return;
    expect_error(ERR_LINK, "a DN_ELEM during a group");
    expect_faults(32'(1) << cluster, "a DN_ELEM during a group");
    check_results(CTRL_ALL);
  endtask
endclass

// TEST SELECTION
function automatic tb_test create_cover_test(string name);
  case (name)
    "cover_repair_pairs": begin
      test_cover_repair_pairs t = new();
      return t;
    end
    "cover_retries": begin
      test_cover_retries t = new();
      return t;
    end
    "cover_abort_columns": begin
      test_cover_abort_columns t = new();
      return t;
    end
    "cover_refusals": begin
      test_cover_refusals t = new();
      return t;
    end
    "cover_unexpected": begin
      test_cover_unexpected t = new();
      return t;
    end
    default: return null;
  endcase
endfunction
