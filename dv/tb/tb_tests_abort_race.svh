// ABORT AND RESTART RACES
typedef struct {
  longint unsigned                 at;  // cycles after the START write, as the hub sent it
  int                              cluster;
  bit [LANES-1:0]                  lanes;
  bit [LANES-1:0][MEM_IDX_W-1:0]   mems;
  phase_sel_t                      phases;
} tb_launch_t;

// One run configuration with the record of its run from idle.
class tb_race_config;
  string name;
  bit [31:0] masks[N_CLUSTERS];
  int budget;
  bit [31:0] phases;
  tj_model model;
  longint unsigned length;  // CYCLES
  longint unsigned end_offset;  // cycle of the end, counted from the START write
  int peak;
  tb_launch_t launches[$];

  function new(string name, int members[$], int budget, bit [31:0] phases);
    this.name = name;
    this.budget = budget;
    this.phases = phases;
    foreach (masks[c]) masks[c] = '0;
    foreach (members[k]) masks[members[k]/MAX_MEMS][members[k]%MAX_MEMS] = 1'b1;
  endfunction

  function bit member(int num);
    return masks[num/MAX_MEMS][num%MAX_MEMS];
  endfunction
endclass

class tb_race_test extends tb_test;
  longint unsigned rises[$];  // cycles in which irq was seen rising
  int delta = -1;  // irq rise minus START write minus CYCLES, the same for every run
  int length_slack = 0;  // cycles a restarted run may differ from its run from idle
  int members[$];  // every memory used by a configuration

  localparam int STOP_LEAD = 9;  // ABORT write to the last memory port operation, plus Sd

  // No operation reaches a memory port after t + Sd + 9, one cycle after cmd_o.
  task check_operations(longint unsigned written, string label);
    foreach (srams[num]) begin
      longint unsigned last = written + longint'(env.stages_down(num / MAX_MEMS) + STOP_LEAD);
      if (srams[num].ops.size() != 0 && srams[num].ops[$].cycle > last)
        env.fail($sformatf("%s: memory %s operation at the port in t+%0d, last allowed t+%0d", label,
                           tb_scoreboard::mem_name(num), srams[num].ops[$].cycle - written, last - written));
    end
  endtask

  // IRQ MONITOR
  task watch_irq();
    bit was_high = 0;
    forever begin
      @(env.sys.cb);
      if (env.sys.cb.irq === 1'b1 && !was_high) rises.push_back(cycle);
      was_high = env.sys.cb.irq === 1'b1;
    end
  endtask

  function int rises_between(longint unsigned first, longint unsigned last);
    int count = 0;
    foreach (rises[k]) if (rises[k] >= first && rises[k] <= last) count++;
    return count;
  endfunction

  // Rise cycles after a START, as text for a failure message.
  function string rise_text(longint unsigned started);
    string text = "";
    foreach (rises[k]) if (rises[k] > started) text = {text, $sformatf(" +%0d", rises[k] - started)};
    return text == "" ? " none" : text;
  endfunction

  function longint unsigned first_rise(longint unsigned first);
    foreach (rises[k]) if (rises[k] >= first) return rises[k];
    return 0;
  endfunction

  // TIMED APB WRITE
  task timed_write(bit [15:0] addr, bit [31:0] data, longint unsigned at, output longint unsigned completed,
                   output bit slverr);
    env.apb.write_at(addr, data, at, slverr);
    completed = cycle;
    if (env.apb.last_wait != 2)
      env.fail($sformatf("write 0x%04h took %0d wait states, expected 2", addr, env.apb.last_wait));
  endtask

  // START at the given cycle, repeated at the earliest cycle while it is refused as busy.
  task start_at(bit [31:0] phases, longint unsigned at, output longint unsigned started, output int refused);
    bit slverr;
    refused = 0;
    forever begin
      timed_write(REG_CTRL, CTRL_START | (phases & CTRL_ALL), at, started, slverr);
      if (!slverr) break;
      refused++;
      at = 0;
      if (refused > 500) begin
        env.fail("START refused 500 times in a row");
        return;
      end
    end
    foreach (srams[num]) srams[num].ops.delete();
    env.run_start = started;
  endtask

  task abort_at(longint unsigned at, output longint unsigned completed);
    bit slverr;
    timed_write(REG_CTRL, CTRL_ABORT, at, completed, slverr);
    env.check(!slverr, "ABORT write refused");
  endtask

  task clear_irq(output longint unsigned completed);
    bit slverr;
    timed_write(REG_IRQ_STATUS, 32'h7, 0, completed, slverr);
    env.check(!slverr, "IRQ_STATUS clear refused");
  endtask

  // CONFIGURATION
  task use_config(tb_race_config cfg);
    bit slverr;
    int tries = 0;
    env.set_enables(cfg.masks);
    if (env.budget == cfg.budget) return;
    do begin
      env.apb.write_status(REG_BUDGET, 32'(cfg.budget), slverr);
      tries++;
    end while (slverr && tries < 200);
    env.check(!slverr, "BUDGET still locked 200 writes after the abort");
    env.budget = cfg.budget;
  endtask

  task predict(tb_race_config cfg);
    use_config(cfg);
    build_model();
    model.predict_all(phase_sel(cfg.phases));
    cfg.model = model;
  endtask

  // RUN END
  // STATUS is polled back to back. done with busy, or neither at the end, is allowed in one
  // read only, because the two bits need not change in the same cycle.
  task wait_end(string label, longint unsigned max_cycles = 200_000);
    bit [31:0] status;
    bit done_busy = 0;
    longint unsigned limit = cycle + max_cycles;
    forever begin
      env.apb.read(REG_STATUS, status);
      if (status[STATUS_DONE] && status[STATUS_BUSY]) begin
        env.check(!done_busy, $sformatf("%s: STATUS.done set while the run is still busy", label));
        done_busy = 1;
      end else done_busy = 0;
      if (!status[STATUS_BUSY] && !status[STATUS_DONE]) env.apb.read(REG_STATUS, status);
      if (!status[STATUS_BUSY]) break;
      if (cycle > limit) begin
        env.fail($sformatf("%s: run still busy after %0d cycles", label, max_cycles));
        return;
      end
    end
    env.check(status[STATUS_DONE], $sformatf("%s: run ended without STATUS.done", label));
    env.idle(4);
  endtask

  // LAUNCHES
  // Every DN_LAUNCH since a START, ordered by the cycle it left the hub.
  function void launches_since(longint unsigned since, ref tb_launch_t out[$]);
    tb_message_t seen[$];
    out.delete();
    for (int c = 0; c < N_CLUSTERS; c++) begin
      messages(down_log[c], seen);
      foreach (seen[k]) begin
        dn_launch_t launch;
        tb_launch_t entry;
        longint unsigned sent = seen[k].cycle - longint'(env.stages_down(c));
        if (seen[k].op != int'(DN_LAUNCH) || sent < since) continue;
        launch = dn_launch_t'(seen[k].payload[DN_LAUNCH_W-1:0]);
        entry.at = sent - since;
        entry.cluster = c;
        entry.lanes = launch.lane_valid;
        entry.mems = launch.lane_mem;
        entry.phases = launch.phases;
        out.push_back(entry);
      end
    end
    for (int i = 1; i < out.size(); i++)
      for (int k = i; k > 0 && order_key(out[k]) < order_key(out[k-1]); k--) begin
        tb_launch_t swap = out[k];
        out[k] = out[k-1];
        out[k-1] = swap;
      end
  endfunction

  static function longint unsigned order_key(tb_launch_t l);
    return l.at * N_CLUSTERS + longint'(l.cluster);
  endfunction

  static function string launch_text(tb_launch_t l);
    string text = $sformatf("+%0d cluster %0d phases %04b lanes", l.at, l.cluster, l.phases);
    for (int k = 0; k < LANES; k++) if (l.lanes[k]) text = {text, $sformatf(" %0d", l.mems[k])};
    return text;
  endfunction

  static function bit memory_in(tb_launch_t l, int num);
    if (l.cluster != num / MAX_MEMS) return 0;
    for (int k = 0; k < LANES; k++) if (l.lanes[k] && int'(l.mems[k]) == num % MAX_MEMS) return 1;
    return 0;
  endfunction

  // Cycle at the hub's input of the UP_DONE that answers a memory's launch since a START, 0 if
  // none came. A cluster has one group at a time, so its answers come in launch order.
  function longint unsigned done_arrival(int num, longint unsigned since, ref longint unsigned launched);
    tb_launch_t all[$];
    tb_message_t seen[$];
    int index = 0;
    int cluster = num / MAX_MEMS;
    launched = 0;
    launches_since(since, all);
    foreach (all[k])
      if (all[k].cluster == cluster) begin
        if (memory_in(all[k], num)) begin
          launched = since + all[k].at;
          break;
        end
        index++;
      end
    if (launched == 0) return 0;
    messages(up_log[cluster], seen);
    foreach (seen[k])
      if (seen[k].op == int'(UP_DONE) && seen[k].cycle >= since) begin
        if (index == 0) return seen[k].cycle;
        index--;
      end
    return 0;
  endfunction

  // REFERENCE RUN FROM IDLE
  task reference(tb_race_config cfg);
    longint unsigned started;
    longint unsigned cleared;
    longint unsigned rise;
    int refused;
    bit [31:0] word;

    predict(cfg);
    clear_irq(cleared);
    foreach (srams[num]) srams[num].scramble_contents();
    start_at(cfg.phases, 0, started, refused);
    env.check(refused == 0, $sformatf("%s: START from idle refused", cfg.name));
    wait_end({cfg.name, " from idle"});
    env.apb.read(REG_CYCLES, word);
    cfg.length = word;
    rise = first_rise(started + 1);
    env.check(rise != 0 && rises_between(started + 1, cycle) == 1,
              $sformatf("%s from idle: irq rose %0d times", cfg.name, rises_between(started + 1, cycle)));
    if (delta < 0) delta = int'(rise - started - cfg.length);
    env.check(int'(rise - started - cfg.length) == delta,
              $sformatf("%s from idle: irq rose %0d cycles after START and CYCLES is %0d, expected a difference of %0d",
                        cfg.name, rise - started, cfg.length, delta));
    cfg.end_offset = rise - 1 - started;
    env.apb.read(REG_POWER, word);
    cfg.peak = int'(word[31:16]);
    env.check(word[15:0] == 0, $sformatf("%s from idle: active power %0d after the run", cfg.name, word[15:0]));
    launches_since(started, cfg.launches);
    env.check(cfg.launches.size() != 0, $sformatf("%s from idle: nothing launched", cfg.name));
    check_results(cfg.phases);
    foreach (cfg.launches[k]) $display("[%0d] %s from idle: launch %s", cycle, cfg.name, launch_text(cfg.launches[k]));
    $display("[%0d] %s from idle: CYCLES %0d, end %0d cycles after START, peak power %0d", cycle, cfg.name,
             cfg.length, cfg.end_offset, cfg.peak);
  endtask

  // RESTARTED RUN
  // The run started at started after an abort must equal its run from idle.
  task check_restart(tb_race_config cfg, longint unsigned started, int refused, string label);
    longint unsigned cleared;
    longint unsigned rise;
    tb_launch_t seen[$];
    bit [31:0] word;
    bit any_bad = 0;

    clear_irq(cleared);
    env.apb.read(REG_ERROR, word);
    env.check(word[3:0] == (refused != 0 ? ERR_BUSY : ERR_NONE), $sformatf(
              "%s: ERROR %0d after %0d refused STARTs", label, word[3:0], refused));
    if (word != 0) env.apb.write(REG_ERROR, 32'h0);
    wait_end(label);

    env.apb.read(REG_CYCLES, word);
    env.check(rises_between(started + 2, cycle) == 1, $sformatf("%s: irq rose %0d times in the restarted run", label,
                                                                rises_between(started + 2, cycle)));
    rise = first_rise(started + 2);
    env.check(int'(rise - started - word) == delta, $sformatf(
              "%s: irq rose %0d cycles after START and CYCLES is %0d, expected a difference of %0d", label,
              rise - started, word, delta));
    env.check(word + length_slack >= cfg.length && word <= cfg.length + length_slack, $sformatf(
              "%s: CYCLES %0d, the same run from idle took %0d", label, word, cfg.length));

    launches_since(started, seen);
    if (seen.size() != cfg.launches.size())
      env.fail($sformatf("%s: %0d launches, %0d from idle", label, seen.size(), cfg.launches.size()));
    foreach (seen[k]) begin
      tb_launch_t expected;
      if (k >= cfg.launches.size()) break;
      expected = cfg.launches[k];
      if (seen[k].cluster != expected.cluster || seen[k].lanes != expected.lanes || seen[k].phases != expected.phases ||
          !same_mems(seen[k], expected) || seen[k].at + length_slack < expected.at ||
          seen[k].at > expected.at + length_slack) begin
        env.fail($sformatf("%s: launch %0d is %s, from idle %s", label, k, launch_text(seen[k]),
                           launch_text(expected)));
        break;
      end
    end

    env.apb.read(REG_POWER, word);
    env.check(word[15:0] == 0 && int'(word[31:16]) == cfg.peak, $sformatf(
              "%s: POWER active %0d peak %0d, from idle peak %0d", label, word[15:0], word[31:16], cfg.peak));
    model = cfg.model;
    for (int c = 0; c < N_CLUSTERS; c++)
      for (int m = 0; m < N_MEMS; m++) begin
        int num = tb_env::number(c, m);
        check_memory(num, cfg.phases, 0);
        if (model.outcome[c][m].verdict inside {VERDICT_UNREPAIRABLE, VERDICT_VERIFY_FAIL}) any_bad = 1;
      end
    env.apb.read(REG_STATUS, word);
    env.check(word[8] == any_bad && !word[STATUS_ERROR], $sformatf("%s: STATUS 0x%08h after the run", label, word));

    // no late end
    clear_irq(cleared);
    env.idle(40);
    env.check(rises_between(started + 2, cycle) == 1, $sformatf("%s: irq rose again after the run's end was cleared",
                                                                label));
  endtask

  static function bit same_mems(tb_launch_t a, tb_launch_t b);
    for (int k = 0; k < LANES; k++) if (a.lanes[k] && a.mems[k] != b.mems[k]) return 0;
    return 1;
  endfunction

  // ABORTED RUN
  // Checked after the end of a run that was aborted in cycle aborted. A memory whose group was
  // answered before the abort keeps the model's verdict, a memory never launched reads ABORTED
  // with every other field zero, and one whose group was still out may end either way.
  task check_aborted_run(tb_race_config cfg, longint unsigned started, longint unsigned aborted, string label);
    longint unsigned rise;
    bit [31:0] word;
    int kept = 0;
    int either = 0;
    int stopped = 0;

    env.apb.read(REG_STATUS, word);
    env.check(word[STATUS_DONE] && !word[STATUS_BUSY], $sformatf("%s: STATUS 0x%08h after the abort", label, word));
    env.apb.read(REG_CYCLES, word);
    rise = first_rise(started + 1);
    env.check(rises_between(started + 1, cycle) == 1, $sformatf("%s: irq rose %0d times", label,
                                                               rises_between(started + 1, cycle)));
    env.check(int'(rise - started - word) == delta, $sformatf(
              "%s: irq rose %0d cycles after START and CYCLES is %0d, expected a difference of %0d", label,
              rise - started, word, delta));
    env.apb.read(REG_POWER, word);
    env.check(word[15:0] == 0, $sformatf("%s: active power %0d after the run", label, word[15:0]));

    model = cfg.model;
    for (int c = 0; c < N_CLUSTERS; c++)
      for (int m = 0; m < N_MEMS; m++) begin
        int num = tb_env::number(c, m);
        tj_mem_outcome out = model.outcome[c][m];
        longint unsigned launched;
        longint unsigned answered = done_arrival(num, started, launched);
        mem_result_t seen;
        string name = tb_scoreboard::mem_name(num);

        if (!cfg.member(num) || out.verdict == VERDICT_SKIPPED || (answered != 0 && answered <= aborted)) begin
          check_memory(num, cfg.phases, 0);
          kept++;
          continue;
        end
        env.read_result(num, seen);
        if (launched == 0) begin
          mem_result_t expected = '0;
          expected.verdict = VERDICT_ABORTED;
          env.check(seen == expected, $sformatf("%s: memory %s never launched, result 0x%05h", label, name, seen));
          stopped++;
          continue;
        end
        either++;
        if (seen.verdict != VERDICT_ABORTED) begin
          check_memory(num, cfg.phases, 0);
          continue;
        end
        env.check(seen.new_rows == 0 && seen.new_cols == 0, $sformatf("%s: memory %s ABORTED with new spares %b/%b",
                                                                      label, name, seen.new_rows, seen.new_cols));
        env.check(env.port_state(num) == tb_env::spares_only(out.start_state), $sformatf(
                  "%s: memory %s repair port%s after the abort", label, name, tb_env::state_text(env.port_state(num))));
        check_sections(num, out, 1);
        stopped++;
      end
    $display("[%0d] %s: %0d memories kept their verdicts, %0d ABORTED, %0d could end either way", cycle, label, kept,
             stopped, either);
  endtask

  // COMMON SETUP
  // A short program keeps each run to a few thousand cycles: 2N spare test, 4N array test and
  // a 2N verify with a pause.
  static function tb_program race_program();
    tb_program p = new();
    p.bg[1] = '{invert_odd_col: 1'b1, invert_odd_row: 1'b0, tile: 32'h3C3C_A5A5};
    p.elem[0] = tb_program::march(0, 0, 0, '{OP_W0});
    p.elem[1] = tb_program::march(0, 0, 0, '{OP_R0});
    p.elem[2] = tb_program::march(0, 0, 1, '{OP_W0});
    p.elem[3] = tb_program::march(0, 0, 1, '{OP_R0, OP_W1});
    p.elem[4] = tb_program::march(1, 0, 1, '{OP_R1});
    p.elem[5] = tb_program::march(1, 1, 0, '{OP_W1});
    p.elem[6] = tb_program::pause(5);
    p.elem[7] = tb_program::march(0, 1, 0, '{OP_R1});
    p.set_section(SEC_SPARE, 0, 1);
    p.set_section(SEC_ARRAY, 2, 4);
    p.set_section(SEC_VERIFY, 5, 7);
    return p;
  endfunction

  task race_setup(int budget);
    env.apb.max_gap = 0;
    fork
      watch_irq();
    join_none
    env.load_program(race_program());
    env.set_budget(budget);
    env.apb.write(REG_IRQ_EN, 32'h1);
    process::self().srandom(env.seed);
    foreach (members[k]) random_faults(members[k]);
  endtask

  task clear_and_start(tb_race_config cfg, output longint unsigned started);
    longint unsigned cleared;
    int refused;
    clear_irq(cleared);
    foreach (srams[num]) srams[num].scramble_contents();
    start_at(cfg.phases, 0, started, refused);
    env.check(refused == 0, $sformatf("%s: START refused", cfg.name));
  endtask

  static function string at_end(longint offset);
    if (offset == 0) return "end";
    return offset > 0 ? $sformatf("end+%0d", offset) : $sformatf("end-%0d", -offset);
  endfunction

  // Sorted, without repeats.
  static function void add_offset(ref int offsets[$], input int value);
    foreach (offsets[k]) begin
      if (offsets[k] == value) return;
      if (offsets[k] > value) begin
        offsets.insert(k, value);
        return;
      end
    end
    offsets.push_back(value);
  endfunction
endclass

// ABORT WHILE A RUN IS PREPARED
// START makes the scheduler estimate group times from the program before the first launch. With
// +sweep=abort an ABORT at every cycle of that window (or every stride-th, from a seed-chosen
// phase, and always the cycles around each first launch) is followed at once by a START with
// other phases, and a few cycles later by a START with other enables, budget and phases. With
// +sweep=restart the ABORT comes as early as it can and the new START is placed in every cycle
// of the window. The immediate restarts keep the enables of the aborted run, because ENABLE is
// sampled at START. Each restarted run must equal its run from idle.
class test_abort_prepare extends tb_race_test;
  tb_race_config prepare;
  tb_race_config restart;
  tb_race_config changed;
  tb_race_config quick;

  virtual task body();
    int first_launch[N_CLUSTERS];
    int window = 0;
    int stride = 4;
    string sweep = "abort";
    int offsets[$];
    int first[$];

    void'($value$plusargs("sweep=%s", sweep));
    void'($value$plusargs("stride=%d", stride));
    members = '{tb_env::number(0, 0), tb_env::number(0, 1), tb_env::number(0, 4), tb_env::number(0, 5),
                tb_env::number(1, 1), tb_env::number(1, 2), tb_env::number(1, 3)};
    first = '{tb_env::number(0, 0), tb_env::number(0, 4), tb_env::number(1, 1), tb_env::number(1, 2)};
    prepare = new("prepare", first, 30, CTRL_SPARE | CTRL_VERIFY);
    restart = new("restart", first, 30, CTRL_ARRAY);
    quick = new("quick", first, 30, CTRL_SPARE);
    changed = new("changed", '{tb_env::number(0, 1), tb_env::number(0, 5), tb_env::number(1, 3)}, 28,
                  CTRL_ARRAY | CTRL_VERIFY);
    race_setup(30);
    if (sweep == "restart") reference(quick);
    else begin
      reference(restart);
      reference(changed);
    end
    reference(prepare);

    // window from the START write to the first launch of every cluster
    foreach (first_launch[c]) first_launch[c] = -1;
    foreach (prepare.launches[k])
      if (first_launch[prepare.launches[k].cluster] < 0)
        first_launch[prepare.launches[k].cluster] = int'(prepare.launches[k].at);
    foreach (first_launch[c]) if (first_launch[c] > window) window = first_launch[c];
    window += 4;

    if (sweep == "restart") begin
      for (int at = 10; at <= window + 10; at++) restart_at(at);
      $display("[%0d] abort_prepare: restart at every cycle from +10 to +%0d checked", cycle, window + 10);
      return;
    end

    begin
      int phase = $urandom_range(stride - 1);
      for (int offset = 5; offset <= window; offset++) if ((offset - 5) % stride == phase) add_offset(offsets, offset);
      foreach (first_launch[c])
        for (int k = -2; k <= 2; k++) if (first_launch[c] + k >= 5) add_offset(offsets, first_launch[c] + k);
      add_offset(offsets, window);
    end
    $display("[%0d] preparation window: first launches at %p, abort offsets %p", cycle, first_launch, offsets);
    foreach (offsets[n]) abort_once(offsets[n], n % 3 == 0);
    $display("[%0d] abort_prepare: %0d abort offsets checked", cycle, offsets.size());
  endtask

  task abort_once(int offset, bit alone);
    longint unsigned started;
    longint unsigned aborted;
    longint unsigned restarted;
    int refused;

    // restart at once with other phases
    use_config(prepare);
    clear_and_start(prepare, started);
    abort_at(started + offset, aborted);
    env.check(aborted == started + offset, $sformatf("ABORT completed %0d cycles after START, aimed at %0d",
                                                     aborted - started, offset));
    start_at(restart.phases, 0, restarted, refused);
    env.idle(2);  // the aborted run's irq may rise in the cycle after the START
    env.check(rises_between(started + 1, restarted + 1) == 1, $sformatf(
              "abort at +%0d, restart at +%0d: irq rose %0d times for the aborted run (at%s)", offset,
              restarted - started,
              rises_between(started + 1, restarted + 1), rise_text(started)));
    check_restart(restart, restarted, refused, $sformatf("abort at +%0d, restart at +%0d", offset,
                                                         restarted - started));

    // restart a few cycles later with other enables, budget and phases
    use_config(prepare);
    clear_and_start(prepare, started);
    abort_at(started + offset, aborted);
    use_config(changed);
    start_at(changed.phases, 0, restarted, refused);
    env.idle(2);  // the aborted run's irq may rise in the cycle after the START
    env.check(rises_between(started + 1, restarted + 1) == 1, $sformatf(
              "abort at +%0d, restart at +%0d: irq rose %0d times for the aborted run (at%s)", offset,
              restarted - started,
              rises_between(started + 1, restarted + 1), rise_text(started)));
    check_restart(changed, restarted, refused, $sformatf("abort at +%0d, changed restart at +%0d", offset,
                                                         restarted - started));

    // the aborted run alone
    if (!alone) return;
    use_config(prepare);
    clear_and_start(prepare, started);
    abort_at(started + offset, aborted);
    wait_end($sformatf("abort at +%0d", offset));
    check_aborted_run(prepare, started, aborted, $sformatf("abort at +%0d", offset));
  endtask

  task restart_at(int at);
    longint unsigned started;
    longint unsigned aborted;
    longint unsigned restarted;
    int refused;

    use_config(prepare);
    clear_and_start(prepare, started);
    abort_at(started + 5, aborted);
    start_at(quick.phases, started + at, restarted, refused);
    env.idle(2);  // the aborted run's irq may rise in the cycle after the START
    env.check(rises_between(started + 1, restarted + 1) == 1, $sformatf(
              "abort at +5, restart at +%0d: irq rose %0d times for the aborted run (at%s)", restarted - started,
              rises_between(started + 1, restarted + 1), rise_text(started)));
    check_restart(quick, restarted, refused, $sformatf("abort at +5, restart at +%0d (aimed at +%0d)",
                                                       restarted - started, at));
  endtask
endclass

// ESTIMATE OF AN ABORTED RUN
// Two programs differ only in the count of one pause element. The pause adds to every group
// time, so the cluster with two short groups has the most time left under the long pause and the
// cluster with one long group under the short one, and the first launch goes to a different
// cluster. A run of one program is aborted while its estimate runs, the pause is rewritten, and
// a START follows as early as the hub takes it. The restarted run must launch and end exactly as
// the new program's run from idle, so nothing of the aborted run's estimate may be used.
class test_abort_estimate extends tb_race_test;
  tb_race_config configs[2];
  int pauses[2] = '{1, 2000};

  virtual task body();
    int window = 0;
    int stride = 1;

    void'($value$plusargs("stride=%d", stride));
    members = '{tb_env::number(0, 0), tb_env::number(0, 4), tb_env::number(1, 0)};
    configs[0] = new("short pause", members, 30, CTRL_ARRAY);
    configs[1] = new("long pause", members, 30, CTRL_ARRAY);
    race_setup(30);
    env.load_program(pause_program(pauses[0]));
    use_config(configs[0]);
    foreach (configs[k]) begin
      set_pause(pauses[k]);
      reference(configs[k]);
    end

    // the two programs must order the first launches differently, or a stale estimate goes unseen
    env.check(configs[0].launches[0].cluster != configs[1].launches[0].cluster, $sformatf(
              "both programs launch cluster %0d first, so the case was missed", configs[0].launches[0].cluster));
    foreach (configs[k])
      if (configs[k].launches[0].at + 4 > longint'(window)) window = int'(configs[k].launches[0].at) + 4;

    for (int offset = 2 + $urandom_range(stride - 1); offset <= window; offset += stride)
      foreach (configs[k]) switch_program(k, offset);
    $display("[%0d] abort_estimate: aborts every %0d cycles up to +%0d, both ways", cycle, stride, window);
  endtask

  // Spare and verify sections are never selected, but stay valid.
  static function tb_program pause_program(int pause);
    tb_program p = new();
    p.elem[0] = tb_program::march(0, 0, 0, '{OP_W0});
    p.elem[1] = tb_program::march(0, 0, 0, '{OP_R0});
    p.elem[2] = tb_program::pause(pause);
    p.set_section(SEC_SPARE, 0, 1);
    p.set_section(SEC_ARRAY, 0, 2);
    p.set_section(SEC_VERIFY, 0, 1);
    return p;
  endfunction

  // The element is locked until the aborted run has ended, so the write is repeated until taken.
  // A refused write to a locked register records no error code.
  task set_pause(int pause);
    bit slverr;
    int refused = 0;
    march_elem_t elem = tb_program::pause(pause);
    do begin
      env.apb.write_status(REG_ELEM + 16'(4 * 2), elem, slverr);
      if (slverr) refused++;
    end while (slverr && refused < 200);
    env.check(!slverr, "pause element still locked 200 writes after the abort");
    env.prog.elem[2] = elem;
  endtask

  task switch_program(int from, int offset);
    int to = 1 - from;
    longint unsigned started;
    longint unsigned aborted;
    longint unsigned restarted;
    int refused;
    string label;

    set_pause(pauses[from]);
    clear_and_start(configs[from], started);
    abort_at(started + longint'(offset), aborted);
    set_pause(pauses[to]);
    start_at(configs[to].phases, 0, restarted, refused);
    label = $sformatf("%s aborted at +%0d, %s started at +%0d", configs[from].name, offset, configs[to].name,
                      restarted - started);
    $display("[%0d] %s", cycle, label);
    env.idle(2);  // the aborted run's irq may rise in the cycle after the START
    env.check(rises_between(started + 1, restarted + 1) == 1, $sformatf(
              "%s: irq rose %0d times for the aborted run (at%s)", label, rises_between(started + 1, restarted + 1),
              rise_text(started)));
    check_restart(configs[to], restarted, refused, label);
  endtask
endclass

// ABORT AT THE END OF A RUN
// The end cycle, in which IRQ_STATUS[0] is set, comes from the same run from idle. ABORT is
// written in every cycle around it and followed by a START aimed at the end cycle itself, at the
// cycle after it or three cycles later, or by nothing, when the aborted run's own results are
// checked. A START that meets a busy run is repeated at the earliest cycle.
class test_abort_end extends tb_race_test;
  virtual task body();
    tb_race_config ending;
    tb_race_config next;
    int offsets[$];
    int span;
    int extra = 6;
    int checked = 0;
    int lates[$] = '{0, 1, 4};

    members = '{tb_env::number(0, 0), tb_env::number(0, 1), tb_env::number(0, 4), tb_env::number(1, 2),
                tb_env::number(1, 4)};
    ending = new("ending", '{tb_env::number(0, 0), tb_env::number(0, 1), tb_env::number(1, 2)}, 30,
                 CTRL_ARRAY | CTRL_VERIFY);
    next = new("next", '{tb_env::number(0, 4), tb_env::number(1, 4)}, 30, CTRL_ARRAY);
    race_setup(30);
    reference(next);
    reference(ending);

    // every offset near the end, and a seed-chosen few further out
    span = 10 + 2 * (env.stages_down() + env.stages_up());
    void'($value$plusargs("extra=%d", extra));
    for (int k = -3; k <= 3; k++) add_offset(offsets, k);
    for (int k = 0; k < extra; k++) add_offset(offsets, -int'($urandom_range(4, span)));
    $display("[%0d] end of the run %0d cycles after START, abort offsets %p", cycle, ending.end_offset, offsets);

    foreach (offsets[n]) begin
      int offset = offsets[n];
      longint unsigned started;
      longint unsigned aborted;
      longint unsigned restarted;
      longint unsigned cleared;
      longint unsigned rise;
      int refused;

      foreach (lates[l]) begin
        int late = lates[l];
        string label = $sformatf("abort at %s, restart aimed at %s", at_end(offset), at_end(late));
        use_config(ending);
        clear_and_start(ending, started);
        env.set_enables(next.masks);
        abort_at(started + ending.end_offset + longint'(offset), aborted);
        env.check(aborted == started + ending.end_offset + longint'(offset), $sformatf(
                  "%s: ABORT completed at %s", label, at_end(longint'(aborted - started - ending.end_offset))));
        start_at(next.phases, started + ending.end_offset + longint'(late), restarted, refused);
        env.idle(2);  // the aborted run's irq may rise in the cycle after the START
        env.check(rises_between(started + 1, restarted + 1) == 1, $sformatf(
                  "%s: irq rose %0d times for the aborted run (at%s)", label,
                  rises_between(started + 1, restarted + 1), rise_text(started)));
        check_restart(next, restarted, refused, $sformatf("%s (restart at %s)", label,
                                                  at_end(longint'(restarted - started - ending.end_offset))));
      end

      // no restart: a second end would raise irq again after the first was cleared
      begin
        string label = $sformatf("abort at %s", at_end(offset));
        longint unsigned limit;
        use_config(ending);
        clear_and_start(ending, started);
        abort_at(started + ending.end_offset + longint'(offset), aborted);
        limit = cycle + 100_000;
        while (first_rise(started + 1) == 0 && cycle < limit) @(env.sys.cb);
        clear_irq(cleared);
        wait_end(label);
        env.idle(60);
        check_aborted_run(ending, started, aborted, label);
      end
      checked++;
    end
    $display("[%0d] abort_end: %0d abort offsets checked", cycle, checked);
  endtask
endclass
