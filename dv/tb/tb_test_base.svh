// TEST BASE
class tb_test;
  tb_env env;
  tj_model model;
  tj_solver solver = new();
  longint unsigned watchdog = 2_000_000;  // cycles for the whole test
  bit stop_at_failure = 1;  // end the test at its first failed check
  int solver_disagreements;
  int chip_seed;  // printed with every disagreement

  function void setup(string name, virtual tb_apb_if apb, virtual tb_sys_if sys);
    longint unsigned limit;
    env = new(name, apb, sys);
    if ($value$plusargs("watchdog=%d", limit)) watchdog = limit;
  endfunction

  virtual task body();
  endtask

  task start();
    fork
      begin
        env.reset();
        body();
      end
      begin
        env.idle(int'(watchdog));
        env.fail($sformatf("watchdog: test still running after %0d cycles", watchdog));
      end
      begin
        do env.idle(100); while (!stop_at_failure || env.failures == 0);
        $display("[%0d] test stopped at its first failure", cycle);
      end
    join_any
    disable fork;
    env.finish();
  endtask

  // PHASES
  static function phase_sel_t phase_sel(bit [31:0] ctrl);
    phase_sel_t p = '0;
    p.spare = ctrl[8];
    p.array = ctrl[9];
    p.repair = ctrl[10];
    p.verify = ctrl[11];
    return p;
  endfunction

  // MODEL OF THE NEXT RUN
  function void build_model();
    model = new();
    model.clusters = N_CLUSTERS;
    model.mems = N_MEMS;
    foreach (model.types[t]) model.types[t] = env.types[t];
    model.set_type_map(TYPE_MAP);
    model.set_program(env.prog.elem, env.prog.bg, env.prog.section[SEC_SPARE], env.prog.section[SEC_ARRAY],
                      env.prog.section[SEC_VERIFY]);
    model.budget = env.budget;
    for (int c = 0; c < N_CLUSTERS; c++)
      for (int m = 0; m < N_MEMS; m++) begin
        int num = tb_env::number(c, m);
        model.enable[c][m] = env.enables[c][m];
        model.faults[c][m] = env.fault_map(num);
        model.start_state[c][m] = env.active_of(num);
      end
  endfunction

  // The memories' contents are scrambled before each run, so no prediction can lean on what
  // a previous run left behind.
  task run_and_check(bit [31:0] phases, longint unsigned max_cycles = 1_000_000, bit cut_ok = 0);
    predict_run(phases);
    run_predicted(phases, max_cycles, cut_ok);
  endtask

  // A run limited to eight times the model's lower bound on its run time plus 50,000 cycles, so
  // a hung run fails long before the test watchdog.
  task run_and_check_bounded(bit [31:0] phases, bit cut_ok = 0);
    predict_run(phases);
    run_predicted(phases, 50_000 + 8 * longint'(model.lower_bound_cycles(phase_sel(phases))), cut_ok);
  endtask

  task predict_run(bit [31:0] phases);
    foreach (srams[num]) srams[num].scramble_contents();
    build_model();
    model.predict_all(phase_sel(phases));
  endtask

  task run_predicted(bit [31:0] phases, longint unsigned max_cycles, bit cut_ok);
    bit done;
    env.run(phases, max_cycles, done);
    if (!done) return;
    check_results(phases, cut_ok);
  endtask

  // RESULTS OF A FINISHED RUN
  task check_results(bit [31:0] phases, bit cut_ok = 0);
    bit [31:0] word;
    for (int c = 0; c < N_CLUSTERS; c++)
      for (int m = 0; m < N_MEMS; m++) begin
        int num = tb_env::number(c, m);
        check_memory(num, phases, cut_ok);
        env.active[num] = model.outcome[c][m].final_state;
      end
    env.apb.read(REG_POWER, word);
    env.check(int'(word[31:16]) <= env.budget, $sformatf("peak power %0d above budget %0d", word[31:16], env.budget));
    env.check(word[15:0] == 0, $sformatf("active power %0d after the run", word[15:0]));
    env.apb.read(REG_STATUS, word);
    env.check(!word[STATUS_ERROR], "STATUS.error after a run");
  endtask

  task check_memory(int num, bit [31:0] phases, bit cut_ok);
    tj_mem_outcome out = model.outcome[num/MAX_MEMS][num%MAX_MEMS];
    mem_result_t seen;
    repair_state_t port;
    string name = tb_scoreboard::mem_name(num);

    env.read_result(num, seen);
    if (seen != out.result)
      env.fail($sformatf("memory %s result %s bad %b/%b new %b/%b retries %0d, model %s bad %b/%b new %b/%b retries %0d",
                         name, seen.verdict.name(), seen.bad_rows, seen.bad_cols, seen.new_rows, seen.new_cols,
                         seen.retries, out.result.verdict.name(), out.result.bad_rows, out.result.bad_cols,
                         out.result.new_rows, out.result.new_cols, out.result.retries));

    // A wrong port is sampled again later, to tell a late update from a lost one.
    port = env.port_state(num);
    if (port != tb_env::spares_only(out.final_state)) begin
      repair_state_t later;
      env.idle(200);
      later = env.port_state(num);
      env.fail($sformatf("memory %s repair port%s (%s 200 cycles later), model%s (lanes %b, rmode %s, busy %0d)",
                         name, tb_env::state_text(port), tb_env::state_text(later), tb_env::state_text(out.final_state),
                         cmd_now[num/MAX_MEMS].lane_valid, cmd_now[num/MAX_MEMS].rmode.name(), func_vifs[num].busy));
    end

    check_sections(num, out, cut_ok);
    check_solver(num, out, seen);
  endtask

  // Port sections against the model, in order: spare rows, spare columns, then array and
  // verify per round. A verify pass after an unrepairable analysis may be left out, and an
  // array pass may stop early once every sub-analyzer has failed.
  task check_sections(int num, tj_mem_outcome out, bit cut_ok);
    tb_section_t sections[$];
    rmode_e expected[$];
    tb_sram sram = env.sram(num);
    int next = 0;
    int round = 0;
    bit cut;
    string name = tb_scoreboard::mem_name(num);

    env.board.split(sram, sections);
    if (out.verdict inside {VERDICT_NOT_TESTED, VERDICT_SKIPPED}) begin
      if (sections.size() != 0) env.fail($sformatf("memory %s %s but saw %0d sections", name, out.verdict.name(),
                                                   sections.size()));
      return;
    end
    if (out.phases.spare && out.entry.spare_rows != 0) expected.push_back(RMODE_ROW_MAP);
    if (out.phases.spare && out.entry.spare_cols != 0) expected.push_back(RMODE_COL_MAP);
    for (int r = 0; r <= out.retries; r++) begin
      if (out.phases.array) expected.push_back(RMODE_COMMITTED);
      if (out.phases.verify) expected.push_back(RMODE_ACTIVE);
    end

    foreach (sections[k]) begin
      bit allowed_cut = cut_ok;
      while (next < expected.size() && expected[next] != sections[k].rmode &&
             expected[next] == RMODE_ACTIVE && out.verdict == VERDICT_UNREPAIRABLE)
        next++;
      if (next >= expected.size() || expected[next] != sections[k].rmode) begin
        env.fail($sformatf("memory %s section %0d has repair mode %s, expected %s", name, k, sections[k].rmode.name(),
                           next < expected.size() ? expected[next].name() : "none"));
        return;
      end
      if (sections[k].rmode == RMODE_COMMITTED) begin
        if (round < out.all_failed_after.size() && out.all_failed_after[round] >= 0) allowed_cut = 1;
        round++;
      end
      void'(env.board.check_section(sram, env.prog, sections[k], allowed_cut, out.start_state, cut));
      next++;
    end
    if (!cut_ok)
      for (int k = next; k < expected.size(); k++)
        if (!(expected[k] == RMODE_ACTIVE && out.verdict == VERDICT_UNREPAIRABLE))
          env.fail($sformatf("memory %s: %s section missing", name, expected[k].name()));
  endtask

  // SOLVER
  // The verdict of the last analysis must match the exhaustive solver on the last array pass,
  // with the spares the run found bad, and a repair must fix every failing cell of that pass.
  function void check_solver(int num, tj_mem_outcome out, mem_result_t seen);
    int unsigned rows[$];
    bit [143:0] vecs[$];
    bit solvable;
    bit [3:0] row_good;
    bit [1:0] col_good;
    repair_state_t repair;
    string name = tb_scoreboard::mem_name(num);

    if (!out.phases.array || !(seen.verdict inside {VERDICT_PASS, VERDICT_REPAIRED, VERDICT_REPAIRABLE,
                                                   VERDICT_UNREPAIRABLE}))
      return;
    foreach (out.fails[n])
      if (out.fails[n].phase == FAIL_ARRAY && out.fails[n].round == out.retries) begin
        rows.push_back(tj_solver::line_of(out.entry, out.fails[n].addr));
        vecs.push_back(out.fails[n].vec);
      end
    row_good = ~seen.bad_rows;
    col_good = ~seen.bad_cols;
    solvable = solver.solve_map(out.entry, row_good, col_good, out.start_state, rows, vecs);
    if (solvable != (seen.verdict != VERDICT_UNREPAIRABLE)) begin
      solver_disagreements++;
      env.fail($sformatf("chip seed %0d memory %s: verdict %s but the solver says %s (%0d failing words)", chip_seed,
                         name, seen.verdict.name(), solvable ? "repairable" : "unrepairable", rows.size()));
    end
    if (seen.verdict == VERDICT_REPAIRED) begin
      repair = new_spares(env.port_state(num), out.start_state);
      if (!solver.check_repair(out.entry, row_good, col_good, out.start_state, rows, vecs, repair))
        env.fail($sformatf("chip seed %0d memory %s: repair%s refused by the solver: %s", chip_seed, name,
                           tb_env::state_text(repair), solver.reason));
    end
  endfunction

  // Spares on the port that were not committed before the run.
  static function repair_state_t new_spares(repair_state_t port, repair_state_t start);
    repair_state_t out = port;
    for (int i = 0; i < MAX_SPARE_ROWS; i++)
      if (start.row_en[i] && start.row_committed[i] && port.row_en[i] && port.row_addr[i] == start.row_addr[i]) begin
        out.row_en[i] = 0;
        out.row_addr[i] = '0;
      end
    for (int j = 0; j < MAX_SPARE_COLS; j++)
      if (start.col_en[j] && start.col_committed[j] && port.col_en[j] && port.col_bit[j] == start.col_bit[j]) begin
        out.col_en[j] = 0;
        out.col_bit[j] = '0;
      end
    out.row_committed = '0;
    out.col_committed = '0;
    return out;
  endfunction

  // FAULT MAPS
  function tj_fault_kind_e any_kind();
    return $urandom_range(1) ? STUCK1 : STUCK0;
  endfunction

  // One random fault scenario on one memory, drawn from the current random state. Row segment
  // faults are drawn only for types with row segments, so other types see the draws they always
  // had.
  function void random_faults(int num);
    tj_fault_map map = env.fault_map(num);
    type_entry_t e = env.entry_of(num);
    int rows = row_count(e);
    int mux = mux_count(e);
    int width = int'(e.width);
    int pick = $urandom_range(99);

    map.clear();
    if (pick < 20) return;
    if (pick < 45) begin
      repeat ($urandom_range(1, 6)) void'(map.add_cell(any_kind(), $urandom_range(rows - 1), $urandom_range(mux - 1),
                                                        $urandom_range(width - 1)));
    end else if (pick < 55) begin
      map.add_row(e, any_kind(), $urandom_range(rows - 1));
      if ($urandom_range(1)) void'(map.add_cell(any_kind(), $urandom_range(rows - 1), $urandom_range(mux - 1),
                                                 $urandom_range(width - 1)));
    end else if (pick < 65) begin
      map.add_column(e, any_kind(), $urandom_range(mux - 1), $urandom_range(width - 1));
      if ($urandom_range(1)) void'(map.add_cell(any_kind(), $urandom_range(rows - 1), $urandom_range(mux - 1),
                                                 $urandom_range(width - 1)));
    end else if (pick < 75) begin
      if (e.row_seg_bits != 0 && $urandom_range(1)) random_row_segments(num);
      else
        map.add_cluster(e, any_kind(), $urandom_range(rows - 1), $urandom_range(mux * width - 1), $urandom_range(1, 3),
                        $urandom_range(1, 6));
    end else if (pick < 87) begin
      // faults inside spares, plus fails that need them
      if (e.spare_rows != 0)
        void'(map.add_spare_row_cell(any_kind(), $urandom_range(e.spare_rows / seg_count(e) - 1),
                                     $urandom_range(mux - 1), $urandom_range(width - 1)));
      if (e.spare_cols != 0)
        void'(map.add_spare_col_cell(any_kind(), $urandom_range(e.spare_cols - 1), $urandom_range(rows - 1),
                                     $urandom_range(mux - 1)));
      repeat ($urandom_range(1, 4)) void'(map.add_cell(any_kind(), $urandom_range(rows - 1), $urandom_range(mux - 1),
                                                        $urandom_range(width - 1)));
    end else begin
      // spares that fail only where the analyzer is likely to put them
      int b = $urandom_range(width - 1);
      int r = $urandom_range(rows - 1);
      if (e.spare_cols != 0) begin
        map.add_spare_col(e, STUCK0, $urandom_range(e.spare_cols - 1), 1, b);
        map.add_column(e, STUCK1, $urandom_range(mux - 1), b);
      end
      if (e.spare_rows != 0) begin
        int port_row = (r ^ int'(e.row_key)) & (rows - 1);
        int element = $urandom_range(e.spare_rows - 1);
        if (e.row_seg_bits == 0) map.add_spare_row(e, STUCK1, element, 1, port_row);
        else if ($urandom_range(1))
          map.add_spare_row(e, STUCK1, element, 1, word_line_of(e, port_row, $urandom_range(mux - 1)));
        else map.add_remapped_element(e, STUCK1, element, $urandom_range(width - 1));
        repeat (3) void'(map.add_cell(STUCK0, r, $urandom_range(mux - 1), $urandom_range(width - 1)));
      end
    end
  endfunction

  // One to three defects along part of a physical row, each a run of column positions that may
  // cross into the next row segment, on every bit or on a few adjacent bits.
  function void random_row_segments(int num);
    tj_fault_map map = env.fault_map(num);
    type_entry_t e = env.entry_of(num);
    int positions = seg_positions(e);
    int row = $urandom_range(row_count(e) - 1);

    repeat ($urandom_range(1, 3)) begin
      int first_col = $urandom_range(mux_count(e) - 1);
      int cols = $urandom_range(1, positions);
      if ($urandom_range(1)) map.add_row_segment(e, any_kind(), row, first_col, cols);
      else
        map.add_row_segment(e, any_kind(), row, first_col, cols, $urandom_range(int'(e.width) - 1),
                            $urandom_range(1, 3));
      if ($urandom_range(2) == 0) row = $urandom_range(row_count(e) - 1);
    end
  endfunction

  // COMMON SETUP
  task standard_setup(int budget = 1000);
    env.load_program(tb_program::standard());
    env.set_budget(budget);
  endtask

  task release_repair();
    env.apb.write(REG_CTRL, CTRL_RELEASE);
  endtask
endclass
