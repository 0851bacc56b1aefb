// LONGEST PAUSE
// Pause elements of the largest count the element holds, between march elements of the array
// section. One such pause alone already takes the scheduler's per-type estimate past its
// saturation point, and the last run holds two of them in one section.
class test_pause_max extends tb_test;
  int pause_count = PAUSE_MAX;
  int single = tb_env::number(0, 0);  // type 0
  int group[$];  // the type 0 memories of cluster 0
  int pair[$];  // one memory in each cluster

  localparam int PAUSE_MAX = (1 << PAUSE_W) - 1;
  localparam int RUN_MARGIN = 1_000_000;  // cycles of a run beyond its pauses

  function new();
    watchdog = 4 * longint'(PAUSE_MAX) + 8 * RUN_MARGIN;
  endfunction

  virtual task body();
    int seen_runs = 0;

    // a shorter count for timing runs by hand
    void'($value$plusargs("pause=%d", pause_count));
    if (pause_count < 1 || pause_count > PAUSE_MAX) begin
      env.fail($sformatf("+pause=%0d outside 1 to %0d", pause_count, PAUSE_MAX));
      return;
    end
    process::self().srandom(env.seed);
    for (int m = 0; m < N_MEMS; m++)
      if (type_of(0, m) == 0) group.push_back(tb_env::number(0, m));
    pair = '{single, tb_env::number(1, 2)};
    if (group.size() < 2 || env.entry_of(pair[1]).spare_rows == 0) begin
      env.fail($sformatf("configuration %s lacks the memories of this test", CONFIG));
      return;
    end
    env.set_budget(1000);

    // ONE PAUSE, ONE MEMORY
    env.load_program(pause_program(1));
    void'(env.fault_map(single).add_cell(STUCK1, 9, 2, 5));
    env.enable_only('{single});
    timed_run(1, '{single});

    // ONE PAUSE, A GROUP OF ONE CLUSTER
    void'(env.fault_map(group[$]).add_cell(STUCK0, 3, 1, 0));
    env.enable_only(group);
    timed_run(1, group);

    // TWO PAUSES IN ONE SECTION, TWO CLUSTERS
    env.load_program(pause_program(2));
    void'(env.fault_map(pair[1]).add_cell(STUCK0, 40, 3, 17));
    env.enable_only(pair);
    timed_run(2, pair);
  endtask

  // Array section: a full write, then the march elements with the pauses between them. The spare
  // and verify sections hold no pause.
  function tb_program pause_program(int pauses);
    tb_program p = new();
    int next = 0;
    p.bg[0] = '{invert_odd_col: 1'b0, invert_odd_row: 1'b0, tile: 32'h0000_0000};
    p.bg[1] = '{invert_odd_col: 1'b1, invert_odd_row: 1'b1, tile: 32'h3C3C_A5A5};
    p.elem[next++] = tb_program::march(0, 0, 0, '{OP_W0});
    p.elem[next++] = tb_program::pause(pause_count);
    p.elem[next++] = tb_program::march(0, 0, 0, '{OP_R0, OP_W1});
    if (pauses > 1) p.elem[next++] = tb_program::pause(pause_count);
    p.elem[next++] = tb_program::march(1, 0, 0, '{OP_R1, OP_W0});
    p.elem[next++] = tb_program::march(0, 1, 0, '{OP_R0});
    p.set_section(SEC_ARRAY, 0, next - 1);
    p.elem[next] = tb_program::march(0, 0, 1, '{OP_W1, OP_R1});
    p.set_section(SEC_SPARE, next, next);
    p.elem[next + 1] = tb_program::march(1, 1, 1, '{OP_W0});
    p.elem[next + 2] = tb_program::march(0, 1, 1, '{OP_R0});
    p.set_section(SEC_VERIFY, next + 1, next + 2);
    return p;
  endfunction

  // Every check of a run, the pauses of each array section, and CYCLES against the model's
  // lower bound. The budget holds every group at once, so the run is held to the same 115% of
  // the bound as the test-time runs.
  task timed_run(int pauses, int list[$]);
    longint bound;
    longint span;
    bit [31:0] cycles;
    int expected[$];
    longint unsigned started = cycle;

    repeat (pauses) expected.push_back(pause_count);
    run_and_check(CTRL_ALL, longint'(pauses) * pause_count + RUN_MARGIN);
    if (env.failures != 0) return;
    foreach (list[k]) check_pauses(list[k], expected);

    bound = model.lower_bound_cycles(phase_sel(CTRL_ALL));
    env.apb.read(REG_CYCLES, cycles);
    span = longint'(cycle - started);
    $display("[%0d] %0d memories, %0d pauses of %0d: CYCLES %0d, model lower bound %0d, ratio %.6f", cycle,
             list.size(), pauses, pause_count, cycles, bound, real'(cycles) / real'(bound));
    env.check(bound >= longint'(pauses) * pause_count, $sformatf("model lower bound %0d below the pauses", bound));
    env.check(longint'(cycles) >= bound, $sformatf("CYCLES %0d below the model lower bound %0d", cycles, bound));
    env.check(longint'(cycles) * 100 <= bound * 115, $sformatf("CYCLES %0d above 115%% of the bound %0d", cycles,
                                                               bound));
    env.check(longint'(cycles) < span, $sformatf("CYCLES %0d not below the %0d cycles of the run", cycles, span));
    foreach (list[k]) begin
      mem_result_t seen;
      env.read_result(list[k], seen);
      env.check(seen.verdict inside {VERDICT_PASS, VERDICT_REPAIRED}, $sformatf("memory %s %s",
                tb_scoreboard::mem_name(list[k]), seen.verdict.name()));
    end
  endtask

  // Idle gaps on the memory port inside its array section, which must be exactly the pauses.
  function void check_pauses(int num, int expected[$]);
    tb_section_t sections[$];
    tb_sram sram = srams[num];
    int found = 0;
    env.board.split(sram, sections);
    foreach (sections[k])
      if (sections[k].rmode == RMODE_COMMITTED) begin
        tb_section_t s = sections[k];
        int gaps[$];
        found++;
        for (int n = s.first_op + 1; n < s.first_op + s.op_count; n++)
          if (sram.ops[n].cycle != sram.ops[n-1].cycle + 1)
            gaps.push_back(int'(sram.ops[n].cycle - sram.ops[n-1].cycle - 1));
        env.check(gaps == expected, $sformatf("memory %s: idle gaps %p in the array section, expected %p",
                                              tb_scoreboard::mem_name(num), gaps, expected));
        $display("[%0d] memory %s: array section of %0d operations, pause gaps %p", cycle,
                 tb_scoreboard::mem_name(num), s.op_count, gaps);
      end
    env.check(found == 1, $sformatf("memory %s: %0d array sections", tb_scoreboard::mem_name(num), found));
  endfunction
endclass

function automatic tb_test create_pause_test(string name);
  case (name)
    "pause_max": begin
      test_pause_max t = new();
      return t;
    end
    default: return null;
  endcase
endfunction
