// ONE CLUSTER, FULL FLOW
class test_one_cluster extends tb_test;
  int cluster = 0;

  virtual task body();
    int list[$];
    int rounds = 3;
    void'($value$plusargs("rounds=%d", rounds));
    void'($value$plusargs("cluster=%d", cluster));
    standard_setup();
    for (int m = 0; m < N_MEMS; m++) if (!is_big(tb_env::number(cluster, m))) list.push_back(tb_env::number(cluster, m));
    env.enable_only(list);

    // directed maps
    begin
      type_entry_t e;
      tj_fault_map map;
      map = env.fault_map(list[0]);
      void'(map.add_cell(STUCK1, 5, 1, 3));
      if (list.size() > 1) begin
        e = env.entry_of(list[1]);
        map = env.fault_map(list[1]);
        map.add_row(e, STUCK0, 9);
        void'(map.add_cell(STUCK1, 30, 2, 6));
      end
      if (list.size() > 2) begin
        e = env.entry_of(list[2]);
        map = env.fault_map(list[2]);
        map.add_column(e, STUCK1, 3, int'(e.width) - 1);
        void'(map.add_cell(STUCK0, 12, 0, 0));
        void'(map.add_cell(STUCK0, 44, 5, 70));
      end
      if (list.size() > 3) begin
        map = env.fault_map(list[3]);
        for (int b = 0; b < 4; b++) void'(map.add_cell(STUCK1, 17, 2, 10 * b + 1));
        void'(map.add_cell(STUCK0, 3, 6, 100));
      end
    end
    full_and_verify(list, 0);

    // random maps
    for (int r = 0; r < rounds; r++) begin
      chip_seed = env.seed * 100 + r;
      process::self().srandom(chip_seed);
      foreach (list[k]) random_faults(list[k]);
      full_and_verify(list, 1);
    end
  endtask

  function bit is_big(int num);
    return env.entry_of(num).addr_bits > 11;
  endfunction

  task full_and_verify(int list[$], bit random);
    repair_state_t seen[int];
    mem_result_t result;
    int repaired = 0;

    run_and_check(CTRL_ALL);

    // chain contents against the model
    env.chain_read(cluster, seen);
    foreach (list[k]) begin
      tj_mem_outcome out = model.outcome[cluster][list[k]%MAX_MEMS];
      if (seen[list[k]] != tb_env::spares_only(out.final_state))
        env.fail($sformatf("memory %s chain reads%s, model%s", tb_scoreboard::mem_name(list[k]),
                           tb_env::state_text(seen[list[k]]), tb_env::state_text(out.final_state)));
      if (out.verdict == VERDICT_REPAIRED) repaired++;
    end

    // repaired memories must re-test clean
    run_and_check(CTRL_VERIFY);
    foreach (list[k]) begin
      env.read_result(list[k], result);
      if (env.active_of(list[k]) != '0 && result.verdict != VERDICT_PASS)
        env.fail($sformatf("memory %s: repaired, then verify alone gives %s", tb_scoreboard::mem_name(list[k]),
                           result.verdict.name()));
    end
    $display("[%0d] one_cluster %s maps: %0d memories repaired", cycle, random ? "random" : "directed", repaired);
  endtask
endclass

// MANY SEEDED CHIPS
// In a build with fuses every chip that got a soft repair also programs a pass, checks that the
// image decodes to the model's records, reboots from it and re-tests the repaired memories.
class test_random_chips extends tb_fuse_test;
  bit has_fuse;

  virtual task body();
    int chips = 10;
    int list[$];
    int verdicts[verdict_e];
    bit [31:0] phases;
    bit [31:0] phase_choices[$] = '{CTRL_SPARE | CTRL_ARRAY | CTRL_REPAIR, CTRL_ARRAY, CTRL_ARRAY | CTRL_VERIFY,
                                    CTRL_SPARE, CTRL_VERIFY, CTRL_SPARE | CTRL_ARRAY, CTRL_ARRAY | CTRL_REPAIR | CTRL_VERIFY};
    int first_chip = 0;
    int programmed = 0;
    bit [31:0] word;
    // Every chip runs, so the acceptance run reports each disagreement by its seed.
    stop_at_failure = 0;
    void'($value$plusargs("chips=%d", chips));
    void'($value$plusargs("first_chip=%d", first_chip));
    env.apb.read(REG_BUILD, word);
    has_fuse = word[1];
    if (has_fuse) wait_boot();

    for (int c = 0; c < N_CLUSTERS; c++)
      for (int m = 0; m < N_MEMS; m++)
        if (env.entry_of(tb_env::number(c, m)).addr_bits <= 11) list.push_back(tb_env::number(c, m));

    for (int chip = first_chip; chip < first_chip + chips; chip++) begin
      int failures_before = env.failures;
      tb_program prog;
      chip_seed = env.seed * 10000 + chip;
      process::self().srandom(chip_seed);
      if (has_fuse) begin
        bit done;
        new_store();
        if (chip != first_chip) begin
          tb_fuse_pkg::clear();
          boot(done);
        end
        pulse_width = 2 + chip % 5;
      end else if (chip != first_chip) begin
        env.reset();
      end
      prog = $urandom_range(1) ? tb_program::random($urandom) : tb_program::standard();
      env.load_program(prog);
      env.set_budget($urandom_range(40, 200));
      env.enable_only(list);
      if (has_fuse) set_pulse_width(pulse_width);
      if ($urandom_range(2) == 0) load_committed(list);
      foreach (list[k]) random_faults(list[k]);
      phases = $urandom_range(2) != 0 ? CTRL_ALL : phase_choices[$urandom_range(phase_choices.size() - 1)];
      run_and_check(phases);
      foreach (list[k]) verdicts[model.outcome[list[k]/MAX_MEMS][list[k]%MAX_MEMS].verdict]++;
      if (has_fuse && phases[9] && phases[10]) begin
        fuse_and_reboot(list, $sformatf("chip seed %0d", chip_seed), phases[11]);
        programmed++;
      end
      $display("[%0d] chip seed %0d phases %03h: %s", cycle, chip_seed, phases[11:8],
               env.failures == failures_before ? "agrees" : "DISAGREES");
    end
    foreach (verdicts[v]) $display("random_chips: %0d memories %s", verdicts[v], v.name());
    $display("random_chips: %0d chips, %0d solver disagreements, %0d fuse passes programmed and rebooted", chips,
             solver_disagreements, programmed);
  endtask

  // Committed spares from an earlier pass: distinct rows and bits. They are loaded through the
  // chains, or in a build with fuses programmed as an earlier pass and booted.
  task load_committed(int list[$]);
    repair_state_t load[int];
    foreach (list[k]) begin
      type_entry_t e = env.entry_of(list[k]);
      repair_state_t st = '0;
      for (int i = 0; i < int'(e.spare_rows); i++)
        if ($urandom_range(2) == 0) begin
          st.row_en[i] = 1;
          st.row_addr[i] = ROW_W'(8 * i + $urandom_range(7));
        end
      for (int j = 0; j < int'(e.spare_cols); j++)
        if ($urandom_range(3) == 0) begin
          st.col_en[j] = 1;
          st.col_bit[j] = BIT_W'(j * (int'(e.width) / 2) + $urandom_range(int'(e.width) / 2 - 1));
        end
      load[list[k]] = st;
    end
    if (has_fuse) begin
      tj_fuse_record_t records[$];
      repair_state_t merged[int];
      bit done;
      store.records_of(load, records);
      if (records.size() == 0) return;
      void'(store.append(records));
      preset(store.image);
      boot(done);
      if (!done) return;
      check_boot_status();
      store.merge(merged);
      check_registers(merged, "committed spares booted from the fuses");
      return;
    end
    for (int c = 0; c < N_CLUSTERS; c++) env.chain_load(c, load);
  endtask
endclass

// SEVERAL CLUSTERS UNDER A BUDGET
class test_power_parallel extends tb_test;
  int peak_seen;
  int samples;
  bit running;

  virtual task body();
    int list[$];
    int budgets[$] = '{45, 30, 12, 4, 40};
    int single;
    bit reweigh_last = 1;
    if ($value$plusargs("budget=%d", single)) begin
      budgets = '{single};
      reweigh_last = 0;
    end
    for (int c = 0; c < N_CLUSTERS; c++)
      for (int m = 0; m < N_MEMS; m++)
        if (env.entry_of(tb_env::number(c, m)).addr_bits <= 11) list.push_back(tb_env::number(c, m));
    env.load_program(tb_program::standard());
    env.enable_only(list);
    chip_seed = env.seed;
    process::self().srandom(chip_seed);
    foreach (list[k]) if ($urandom_range(2) == 0) random_faults(list[k]);

    foreach (budgets[b]) begin
      if (reweigh_last && b == budgets.size() - 1) reweigh();
      env.set_budget(budgets[b]);
      peak_seen = 0;
      samples = 0;
      running = 1;
      fork
        begin
          run_and_check_bounded(CTRL_ALL);
          running = 0;
        end
        watch_power();
      join
      check_overlap(budgets[b]);
      $display("[%0d] budget %0d: active power sampled %0d times, highest %0d", cycle, budgets[b], samples, peak_seen);
    end
  endtask

  // New weights through the type table, one of them above the last budget.
  task reweigh();
    bit [TYPES-1:0] used = '0;
    foreach (srams[num]) used[type_of(num / MAX_MEMS, num % MAX_MEMS)] = 1;
    foreach (used[t])
      if (used[t]) begin
        type_entry_t e = env.types[t];
        e.weight = 8'($urandom_range(3, 30));
        if (t == 1) e.weight = 41;
        env.write_type(t, e);
      end
  endtask

  task watch_power();
    bit [31:0] word;
    while (running) begin
      env.apb.read(REG_POWER, word);
      samples++;
      if (int'(word[15:0]) > peak_seen) peak_seen = int'(word[15:0]);
      env.check(int'(word[15:0]) <= env.budget, $sformatf("active power %0d above budget %0d", word[15:0], env.budget));
      env.check(word[31:16] >= word[15:0], $sformatf("peak %0d below active power %0d", word[31:16], word[15:0]));
      env.idle(5);
    end
  endtask

  // Both clusters must have run at the same time whenever two groups fit in the budget.
  function void check_overlap(int budget);
    bit busy[longint unsigned];
    bit overlap = 0;
    int lightest[N_CLUSTERS];
    foreach (lightest[c]) lightest[c] = 1000;
    foreach (srams[num])
      if (num / MAX_MEMS == 0) foreach (srams[num].ops[k]) if (srams[num].ops[k].in_group) busy[srams[num].ops[k].cycle] = 1;
    foreach (srams[num])
      if (num / MAX_MEMS == 1) foreach (srams[num].ops[k]) if (srams[num].ops[k].in_group && busy.exists(srams[num].ops[k].cycle)) overlap = 1;
    if (budget >= 45) env.check(overlap, $sformatf("budget %0d: clusters 0 and 1 never ran at the same time", budget));
  endfunction
endclass

// CORNER CASES
class test_corners extends tb_test;
  virtual task body();
    int list[$];
    tj_fault_map map;
    type_entry_t e;
    mem_result_t result;

    standard_setup();
    for (int c = 0; c < N_CLUSTERS; c++)
      for (int m = 0; m < N_MEMS; m++)
        if (env.entry_of(tb_env::number(c, m)).addr_bits <= 11) list.push_back(tb_env::number(c, m));
    env.enable_only(list);

    // 0.2: two words with three failing bits each, against two spare columns
    map = env.fault_map(tb_env::number(0, 2));
    for (int b = 0; b < 3; b++) begin
      void'(map.add_cell(STUCK1, 20, 4, 3 + 37 * b));
      void'(map.add_cell(STUCK0, 41, 1, 9 + 50 * b));
    end

    // 1.0: one spare row, two words that need it
    map = env.fault_map(tb_env::number(1, 0));
    for (int b = 0; b < 3; b++) begin
      void'(map.add_cell(STUCK1, 7, 9, 2 + b));
      void'(map.add_cell(STUCK1, 50, 3, 20 + b));
    end

    // 1.1: four rows needed, spare row 2 bad
    e = env.entry_of(tb_env::number(1, 1));
    map = env.fault_map(tb_env::number(1, 1));
    void'(map.add_spare_row_cell(STUCK1, 2, 5, 33));
    for (int r = 0; r < 4; r++) void'(map.add_cell(STUCK0, 10 + 11 * r, r, 4 * r));

    // 1.2: spare column 0 bad only when it replaces bit 17
    e = env.entry_of(tb_env::number(1, 2));
    map = env.fault_map(tb_env::number(1, 2));
    map.add_column(e, STUCK1, 2, 17);
    map.add_spare_col(e, STUCK0, 0, 1, 17);

    // 1.3: every good spare row needed, spare row 1 bad
    map = env.fault_map(tb_env::number(1, 3));
    void'(map.add_spare_row_cell(STUCK0, 1, 0, 0));
    for (int b = 0; b < 3; b++) begin
      void'(map.add_cell(STUCK1, 3, 1, 5 + b));
      void'(map.add_cell(STUCK1, 60, 2, 25 + b));
    end

    // 0.4: no spares, one cell
    map = env.fault_map(tb_env::number(0, 4));
    void'(map.add_cell(STUCK1, 1, 1, 1));

    run_and_check(CTRL_ALL);

    // verdicts worked out by hand
    expect_verdict(tb_env::number(0, 0), VERDICT_PASS, 0);
    expect_verdict(tb_env::number(0, 2), VERDICT_REPAIRED, 0, 4'b0011, 2'b00);
    expect_verdict(tb_env::number(1, 0), VERDICT_UNREPAIRABLE, 0);
    expect_verdict(tb_env::number(1, 1), VERDICT_UNREPAIRABLE, 0);
    expect_verdict(tb_env::number(1, 2), VERDICT_REPAIRED, 1, 4'b0000, 2'b10);
    expect_verdict(tb_env::number(1, 3), VERDICT_REPAIRED, 0, 4'b0101, 2'b00);
    expect_verdict(tb_env::number(0, 4), VERDICT_UNREPAIRABLE, 0);

    check_early_exit(tb_env::number(0, 4), 386);

    env.read_result(tb_env::number(1, 1), result);
    env.check(result.bad_rows == 4'b0100, $sformatf("memory 1.1 bad rows %b, expected 0100", result.bad_rows));
    env.read_result(tb_env::number(1, 2), result);
    env.check(result.bad_cols == 2'b01, $sformatf("memory 1.2 bad columns %b, expected 01", result.bad_cols));
    env.read_result(tb_env::number(1, 3), result);
    env.check(result.bad_rows == 4'b0010, $sformatf("memory 1.3 bad rows %b, expected 0010", result.bad_rows));
  endtask

  // A group whose every memory is unrepairable must end its array pass soon after the
  // deciding word. The margin covers the response pipeline and the analyzer.
  function void check_early_exit(int num, int deciding_op);
    tb_section_t sections[$];
    int margin = 40;
    env.board.split(srams[num], sections);
    foreach (sections[k])
      if (sections[k].rmode == RMODE_COMMITTED) begin
        $display("[%0d] memory %s: array pass ended after %0d operations, deciding word at %0d", cycle,
                 tb_scoreboard::mem_name(num), sections[k].op_count, deciding_op);
        env.check(sections[k].op_count <= deciding_op + margin,
                  $sformatf("memory %s: array pass ran %0d operations after the deciding word at %0d (early exit)",
                            tb_scoreboard::mem_name(num), sections[k].op_count - deciding_op, deciding_op));
      end
  endfunction

  task expect_verdict(int num, verdict_e verdict, int retries, bit [3:0] new_rows = 'x, bit [1:0] new_cols = 'x);
    mem_result_t result;
    env.read_result(num, result);
    env.check(result.verdict == verdict && int'(result.retries) == retries,
              $sformatf("memory %s: %s after %0d retries, expected %s after %0d", tb_scoreboard::mem_name(num),
                        result.verdict.name(), result.retries, verdict.name(), retries));
    if (verdict == VERDICT_REPAIRED)
      env.check(result.new_rows == new_rows && result.new_cols == new_cols,
                $sformatf("memory %s: new rows %b columns %b, expected %b %b", tb_scoreboard::mem_name(num),
                          result.new_rows, result.new_cols, new_rows, new_cols));
  endtask
endclass

// ARRAY PASS OF EVERY MEMORY
class test_array_all extends tb_test;
  virtual task body();
    int budget = 1000;
    int passing = 0;
    void'($value$plusargs("budget=%d", budget));
    standard_setup(budget);
    env.clear_faults();

    run_and_check(CTRL_ARRAY, 4_000_000);
    for (int c = 0; c < N_CLUSTERS; c++)
      for (int m = 0; m < N_MEMS; m++) begin
        verdict_e expected = model.outcome[c][m].verdict;
        mem_result_t seen;
        env.read_result(tb_env::number(c, m), seen);
        env.check(expected == VERDICT_PASS, $sformatf("memory %0d.%0d: model predicts %s for a fault-free array pass",
                                                      c, m, expected.name()));
        if (seen.verdict == VERDICT_PASS) passing++;
      end
    env.check(passing == N_CLUSTERS * N_MEMS, $sformatf("%0d of %0d memories PASS", passing, N_CLUSTERS * N_MEMS));
    $display("[%0d] array_all: %0d clusters of %0d memories, %0d PASS", cycle, N_CLUSTERS, N_MEMS, passing);
  endtask
endclass
