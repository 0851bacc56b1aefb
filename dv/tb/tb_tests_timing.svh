// READ AFTER WRITE AT LATENCY 3
class test_raw_latency3 extends tb_test;
  virtual task body();
    tb_program prog = new();
    int list[$];
    int target = -1;

    // the up walk of element 1 ends where the down walk of element 2 begins
    prog.elem[0] = tb_program::march(0, 0, 1, '{OP_W0});
    prog.elem[1] = tb_program::march(0, 0, 1, '{OP_R0, OP_W1});
    prog.elem[2] = tb_program::march(1, 0, 1, '{OP_R1, OP_W0});
    prog.elem[3] = tb_program::march(0, 0, 1, '{OP_R0});
    prog.bg[1] = '{invert_odd_col: 1'b1, invert_odd_row: 1'b0, tile: 32'hA5C3_0FF0};
    prog.set_section(SEC_SPARE, 0, 3);
    prog.set_section(SEC_ARRAY, 0, 3);
    prog.set_section(SEC_VERIFY, 0, 3);
    env.load_program(prog);
    env.set_budget(1000);

    for (int c = 0; c < N_CLUSTERS; c++)
      for (int m = 0; m < N_MEMS; m++) begin
        type_entry_t e = env.entry_of(tb_env::number(c, m));
        if (e.latency == 3 && e.addr_bits <= 11) list.push_back(tb_env::number(c, m));
      end
    if (list.size() == 0) begin
      env.fail("no memory of read latency 3 in this configuration");
      return;
    end
    env.enable_only(list);

    // fault-free: the boundary read must see the new data
    run_and_check(CTRL_ARRAY);
    foreach (list[k]) check_boundaries(list[k]);

    // a stuck bit on the boundary word must be caught by that read
    target = list[0];
    begin
      type_entry_t e = env.entry_of(target);
      tj_fault_map map = env.fault_map(target);
      void'(map.add_cell(STUCK0, row_count(e) - 1, mux_count(e) - 1, int'(e.width) - 1));
    end
    run_and_check(CTRL_ARRAY | CTRL_REPAIR | CTRL_VERIFY);
    env.read_results();
    env.check(env.result_of(target).verdict == VERDICT_REPAIRED,
              "stuck bit at the element boundary not repaired");
  endtask

  // Count write-then-read pairs on one address in consecutive cycles.
  function void check_boundaries(int num);
    tb_sram sram = srams[num];
    int pairs = 0;
    for (int k = 1; k < sram.ops.size(); k++)
      if (sram.ops[k-1].write && !sram.ops[k].write && sram.ops[k].addr == sram.ops[k-1].addr &&
          sram.ops[k].cycle == sram.ops[k-1].cycle + 1)
        pairs++;
    env.check(pairs >= 2, $sformatf("memory %s: %0d read-after-write pairs across element boundaries, expected 2",
                                    tb_scoreboard::mem_name(num), pairs));
    $display("[%0d] memory %s latency %0d: %0d read-after-write pairs matched", cycle, tb_scoreboard::mem_name(num),
             sram.entry.latency, pairs);
  endfunction
endclass

// MARCH FILL ON THE LARGEST MEMORY
class test_march_fill extends tb_test;
  virtual task body();
    tb_program prog = tb_program::march_c_minus();
    int target = -1;
    tb_section_t sections[$];
    int pauses[$] = '{1000, 2};

    foreach (srams[num]) if (srams[num].entry.addr_bits == 13 && srams[num].entry.width == 144 &&
                             srams[num].entry.col_bits == 4) target = num;
    if (target < 0) begin
      env.fail("no 8,192 x 144 mux-16 memory in this configuration");
      return;
    end

    prog.elem[6] = tb_program::march(0, 1, 0, '{OP_W1});
    prog.elem[7] = tb_program::pause(pauses[0]);
    prog.elem[8] = tb_program::march(0, 1, 0, '{OP_R1});
    prog.elem[9] = tb_program::pause(pauses[1]);
    prog.elem[10] = tb_program::march(1, 0, 0, '{OP_R1, OP_W0});
    prog.set_section(SEC_VERIFY, 6, 10);
    env.load_program(prog);
    env.set_budget(1000);
    env.enable_only('{target});

    run_and_check(CTRL_ARRAY | CTRL_VERIFY, 2_000_000);
    env.board.split(srams[target], sections);
    foreach (sections[k]) begin
      longint unsigned span = sections[k].last_cycle - sections[k].first_cycle + 1;
      if (sections[k].rmode == RMODE_COMMITTED) begin
        real fill = real'(sections[k].op_count) / real'(span);
        $display("[%0d] march fill: %0d operations in %0d cycles (%.4f%%)", cycle, sections[k].op_count, span,
                 100.0 * fill);
        env.check(sections[k].op_count == 10 * 8192, $sformatf("%0d operations in the 10N march", sections[k].op_count));
        env.check(fill >= 0.999, $sformatf("march fill %.4f%% below 99.9%%", 100.0 * fill));
      end
      if (sections[k].rmode == RMODE_ACTIVE) check_pauses(srams[target], sections[k], pauses);
    end
  endtask

  function void check_pauses(tb_sram sram, tb_section_t s, int pauses[$]);
    int gaps[$];
    for (int k = s.first_op + 1; k < s.first_op + s.op_count; k++)
      if (sram.ops[k].cycle != sram.ops[k-1].cycle + 1) gaps.push_back(int'(sram.ops[k].cycle - sram.ops[k-1].cycle - 1));
    env.check(gaps == pauses, $sformatf("idle gaps in the verify section %p, expected %p", gaps, pauses));
    $display("[%0d] pause gaps %p", cycle, gaps);
  endfunction
endclass

// CLOCK RESET IN THE MIDDLE OF A RUN
class test_reset_midrun extends tb_test;
  virtual task body();
    int list[$];
    rmode_e stops[$] = '{RMODE_COMMITTED, RMODE_ACTIVE};

    for (int c = 0; c < N_CLUSTERS; c++)
      for (int m = 0; m < N_MEMS; m++)
        if (env.entry_of(tb_env::number(c, m)).addr_bits <= 11) list.push_back(tb_env::number(c, m));
    process::self().srandom(env.seed);
    foreach (list[k]) random_faults(list[k]);
    foreach (list[k]) void'(env.fault_map(list[k]).add_cell(STUCK1, 2, 1, 0));

    foreach (stops[s]) begin
      longint unsigned reset_end;
      standard_setup();
      env.enable_only(list);
      env.start(CTRL_ALL);
      wait_for_mode(list[0], stops[s]);
      reset_with_access(reset_end);

      // idle after reset: no memory traffic, no repair, busy until release
      env.idle(50);
      env.wait_ready();
      foreach (list[k]) begin
        tb_sram sram = srams[list[k]];
        foreach (sram.ops[n])
          if (sram.ops[n].cycle >= reset_end) begin
            env.fail($sformatf("memory %s operation at cycle %0d after reset", tb_scoreboard::mem_name(list[k]),
                               sram.ops[n].cycle));
            break;
          end
        env.check(env.port_state(list[k]) == '0, $sformatf("memory %s repair port%s after reset",
                                                          tb_scoreboard::mem_name(list[k]),
                                                          tb_env::state_text(env.port_state(list[k]))));
        if (!HAS_OPTIONS) env.check(func_vifs[list[k]].busy === 1'b1, "functional side not busy after reset");
      end
      check_idle_registers();

      // a full run afterwards
      standard_setup();
      env.enable_only(list);
      run_and_check(CTRL_ALL);
      env.reset();
    end

    // reset while the chain shifts its marker, then a clean load
    begin
      longint unsigned reset_end;
      bit [31:0] word;
      repair_state_t load[int];
      repair_state_t st = '0;
      int num = tb_env::number(0, 2);
      env.apb.write(REG_CHAIN_CTRL, 32'd2);
      reset_with_access(reset_end);
      env.apb.read(REG_CHAIN_CTRL, word);
      env.check(!word[0] && !word[1], $sformatf("CHAIN_CTRL 0x%08h after a reset during shifting", word));
      env.wait_ready();
      st.row_en[1] = 1;
      st.row_addr[1] = 33;
      load[num] = st;
      env.chain_load(0, load);
      env.check(env.port_state(num) == tb_env::spares_only(st), $sformatf("memory 0.2 port%s after reload",
                                                                            tb_env::state_text(env.port_state(num))));
    end
  endtask

  task wait_for_mode(int num, rmode_e mode);
    while (srams[num].ops.size() == 0 || srams[num].ops[$].rmode != mode || !srams[num].ops[$].in_group)
      @(env.sys.cb);
    env.idle($urandom_range(1, 40));
  endtask

  // Reset for a few cycles, and begin an APB read of ID in the first cycle out of reset.
  task reset_with_access(output longint unsigned reset_end);
    virtual tb_apb_if vif = env.apb.vif;
    int waits = 0;
    @(env.sys.cb);
    env.sys.rst_n <= 1'b0;
    vif.psel <= 1'b0;
    vif.penable <= 1'b0;
    env.active.delete();
    repeat (3 + $urandom_range(4)) @(env.sys.cb);
    env.sys.rst_n <= 1'b1;
    vif.psel <= 1'b1;
    vif.pwrite <= 1'b0;
    vif.paddr <= REG_ID;
    reset_end = cycle;
    @(vif.cb);
    vif.penable <= 1'b1;
    do begin
      @(vif.cb);
      waits++;
    end while (vif.cb.pready !== 1'b1 && waits < 100);
    env.check(vif.cb.pready === 1'b1, "no PREADY for the first access after reset");
    env.check(vif.cb.prdata === 32'h544A_0100 && vif.cb.pslverr === 1'b0,
              $sformatf("first access after reset read ID 0x%08h, PSLVERR %0d", vif.cb.prdata, vif.cb.pslverr));
    vif.psel <= 1'b0;
    vif.penable <= 1'b0;
  endtask

  task check_idle_registers();
    bit [31:0] word;
    env.apb.read(REG_STATUS, word);
    env.check(word[STATUS_BUSY] == 0 && word[STATUS_DONE] == 0, $sformatf("STATUS 0x%08h after reset", word));
    env.apb.read(REG_POWER, word);
    env.check(word == 0, $sformatf("POWER 0x%08h after reset", word));
    env.apb.read(REG_BUDGET, word);
    env.check(word == 0, $sformatf("BUDGET 0x%08h after reset", word));
    for (int c = 0; c < N_CLUSTERS; c++)
      for (int m = 0; m < N_MEMS; m++) begin
        env.apb.read(result_addr(c, m), word);
        env.check(tb_env::as_result(word).verdict == VERDICT_NOT_TESTED,
                  $sformatf("memory %0d.%0d result 0x%05h after reset", c, m, word));
      end
  endtask
endclass

// ABORT IN EACH PHASE
class test_abort_phases extends tb_test;
  virtual task body();
    int first = tb_env::number(0, 0);
    int group[$] = '{tb_env::number(0, 2), tb_env::number(0, 3)};
    int later = tb_env::number(0, 4);
    rmode_e targets[$] = '{RMODE_ROW_MAP, RMODE_COMMITTED, RMODE_ACTIVE};
    string names[$] = '{"spare", "array", "verify"};

    standard_setup();
    env.enable_only('{first, group[0], group[1], later});
    foreach (group[k]) begin
      void'(env.fault_map(group[k]).add_cell(STUCK1, 5 + k, 2, 9));
      void'(env.fault_map(group[k]).add_cell(STUCK0, 50, 1, 100));
    end

    foreach (targets[t]) begin
      longint unsigned abort_at;
      bit done;
      bit [31:0] word;

      foreach (srams[num]) srams[num].scramble_contents();
      build_model();
      model.predict_all(phase_sel(CTRL_ALL));
      env.start(CTRL_ALL);
      while (srams[group[0]].ops.size() == 0 || srams[group[0]].ops[$].rmode != targets[t] ||
             !srams[group[0]].ops[$].in_group)
        @(env.sys.cb);
      env.idle($urandom_range(1, 20));
      env.abort();
      abort_at = cycle;
      env.wait_done(100_000, done);
      if (!done) return;

      // verdicts, spares and the port after the abort
      env.read_results();
      check_memory(first, CTRL_ALL, 0);
      env.active[first] = model.outcome[0][first%MAX_MEMS].final_state;
      foreach (group[k]) check_aborted(group[k], names[t], abort_at);
      check_aborted(later, names[t], abort_at);
      env.apb.read(REG_POWER, word);
      env.check(word[15:0] == 0, $sformatf("active power %0d after abort", word[15:0]));
      $display("[%0d] abort in the %s phase checked", cycle, names[t]);
    end

    // and a clean run afterwards
    run_and_check(CTRL_ALL);
  endtask

  function longint unsigned abort_arrival(int cluster);
    return abort_arrival_since(cluster, env.run_start);
  endfunction

  task check_aborted(int num, string phase, longint unsigned abort_at);
    tj_mem_outcome out = model.outcome[num/MAX_MEMS][num%MAX_MEMS];
    mem_result_t seen = env.result_of(num);
    tb_sram sram = srams[num];
    string name = tb_scoreboard::mem_name(num);

    env.check(seen.verdict == VERDICT_ABORTED, $sformatf("memory %s: %s after abort in the %s phase", name,
                                                         seen.verdict.name(), phase));
    env.check(env.port_state(num) == tb_env::spares_only(out.start_state),
              $sformatf("memory %s: repair port%s after abort in the %s phase", name,
                        tb_env::state_text(env.port_state(num)), phase));
    // DN_ABORT leaves the hub within four cycles of the write and the cluster stops within five
    // cycles of its arrival, one more to the memory port.
    if (sram.ops.size() != 0 && sram.ops[$].cycle >= env.run_start) begin
      int cluster = num / MAX_MEMS;
      int stages = env.stages_down(cluster);
      longint unsigned arrival = abort_arrival(cluster);
      env.check(arrival != 0, $sformatf("memory %s: operations in the run but no DN_ABORT reached cluster %0d", name,
                                        cluster));
      if (arrival != 0) begin
        env.check(arrival <= abort_at + 4 + longint'(stages), $sformatf(
                  "cluster %0d: DN_ABORT at its port in cycle %0d, abort write done in %0d, %0d stages", cluster,
                  arrival, abort_at, stages));
        env.check(sram.ops[$].cycle <= arrival + 5, $sformatf(
                  "memory %s: operation at cycle %0d, DN_ABORT at the cluster in cycle %0d", name, sram.ops[$].cycle,
                  arrival));
      end
      env.check(sram.ops[$].cycle <= abort_at + 9 + longint'(stages), $sformatf(
                "memory %s: operation at cycle %0d, abort write done in %0d, %0d stages", name, sram.ops[$].cycle,
                abort_at, stages));
    end
    check_sections(num, out, 1);
    env.active[num] = out.start_state;
  endtask
endclass

// First DN_ABORT delivered to a cluster since the run started, 0 if none.
function automatic longint unsigned abort_arrival_since(int cluster, longint unsigned since);
  tb_message_t seen[$];
  messages(down_log[cluster], seen);
  foreach (seen[k]) if (seen[k].op == int'(DN_ABORT) && seen[k].cycle >= since) return seen[k].cycle;
  return 0;
endfunction

// TEST TIME ON THE FIXED MIXES
class test_test_time extends tb_test;
  virtual task body();
    tj_model bound_model = new();
    longint bound;
    bit [31:0] cycles;
    bit [31:0] masks[N_CLUSTERS];
    real ratio;

    if (!IS_MIX) begin
      env.fail($sformatf("configuration %s holds no fixed mix", CONFIG));
      return;
    end
    env.load_program(tb_program::march_c_minus());
    env.set_budget(mix_budget(MIX));
    foreach (masks[c]) masks[c] = mix_enable(MIX, c);
    env.set_enables(masks);
    run_and_check(CTRL_ARRAY, 4_000_000);

    bound_model.load_mix(MIX);
    bound = bound_model.lower_bound_cycles(phase_sel(CTRL_ARRAY));
    env.apb.read(REG_CYCLES, cycles);
    ratio = real'(cycles) / real'(bound);
    $display("[%0d] %s: CYCLES %0d, model lower bound %0d, ratio %.3f (limit 1.150)", cycle, MIX.name(), cycles, bound,
             ratio);
    env.check(bound > 0, "model lower bound is zero");
    env.check(longint'(cycles) * 100 <= bound * 115, $sformatf("%s: CYCLES %0d above 115%% of the bound %0d (%.3f)",
                                                               MIX.name(), cycles, bound, ratio));
  endtask
endclass

// TEST TIME AGAINST THE MODEL BOUND OF THIS CONFIGURATION
// Every memory runs March C- alone under the budget. The run can never beat the model's lower
// bound, and it is held to the same 115% margin as the fixed mixes.
class test_time_bound extends tb_test;
  virtual task body();
    longint bound;
    bit [31:0] cycles;
    real ratio;
    int budget = 60;
    int limit = 115;  // percent of the bound
    void'($value$plusargs("budget=%d", budget));
    void'($value$plusargs("limit=%d", limit));

    env.load_program(tb_program::march_c_minus());
    env.set_budget(budget);
    env.clear_faults();
    run_and_check(CTRL_ARRAY, 4_000_000);

    bound = model.lower_bound_cycles(phase_sel(CTRL_ARRAY));
    env.apb.read(REG_CYCLES, cycles);
    ratio = real'(cycles) / real'(bound);
    $display("[%0d] %s budget %0d: CYCLES %0d, model lower bound %0d, ratio %.3f (limit %0d%%)", cycle, CONFIG, budget,
             cycles, bound, ratio, limit);
    env.check(bound > 0, "model lower bound is zero");
    env.check(longint'(cycles) >= bound, $sformatf("CYCLES %0d below the model lower bound %0d", cycles, bound));
    env.check(longint'(cycles) * 100 <= bound * limit, $sformatf("CYCLES %0d above %0d%% of the bound %0d (%.3f)",
                                                                 cycles, limit, bound, ratio));
  endtask
endclass
