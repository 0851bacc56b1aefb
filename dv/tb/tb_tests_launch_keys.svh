// LAUNCH DECISIONS OF A DIAGNOSIS RUN
typedef struct {
  longint unsigned sent;  // DN_LAUNCH at the hub's pins
  longint unsigned done;  // its UP_DONE at the hub's input, 0 if none came
  int cluster;
  bit [LANES-1:0] lanes;
  bit [LANES-1:0][MEM_IDX_W-1:0] mems;
} tb_single_launch_t;

// With DIAG set a group holds one memory and launches only while no group runs and no power
// waits for release, so every launch is one decision between idle clusters at zero POWER. The
// judge replays the keys of the launch policy on the run's own estimates. D is kept as a range
// of two cycles of draw either way around each group's power span, and a comparison near
// equality may go either way, so a decision can be left open between clusters.
class tb_launch_judge;
  localparam longint SATURATED = (longint'(1) << 24) - 1;
  localparam real TOLERANCE = 1.0 / 4096.0;  // four times the mantissa rounding
  localparam int SPAN_SLACK = 2;  // cycles either way on a group's power span
  localparam int RELEASE_CYCLES = 6;  // UP_DONE at the hub's input to the weight leaving POWER

  int budget;
  bit [3:0] policy;
  longint group_time[TYPES];  // G(t)
  longint weight[TYPES];
  int type_map[N_CLUSTERS][N_MEMS];
  bit pending[N_CLUSTERS][N_MEMS];
  real drawn_low;  // D
  real drawn_high;
  int skipped[$];
  string problems[$];
  int decisions;
  int open_decisions;

  // ESTIMATES
  // O(s) and P(s) of each selected section, from the element words.
  static function longint estimate(type_entry_t e, tb_program prog, bit [31:0] phases);
    longint operations[3];
    longint pauses[3];
    bit selected[3];
    longint words = longint'(1) << e.addr_bits;
    longint columns = longint'(1) << e.col_bits;
    longint total;

    selected[SEC_SPARE] = phases[8];
    selected[SEC_ARRAY] = phases[9];
    selected[SEC_VERIFY] = phases[11];
    for (int s = 0; s < 3; s++) begin
      operations[s] = 0;
      pauses[s] = 0;
      if (!selected[s]) continue;
      for (int k = int'(prog.section[s].first); k <= int'(prog.section[s].last); k++) begin
        bit [31:0] word = prog.elem[k];
        if (word[31]) pauses[s] += longint'(word[23:0]);
        else operations[s] += longint'(word[7:5]);
      end
    end
    total = (operations[SEC_ARRAY] + operations[SEC_VERIFY]) * words + pauses[SEC_SPARE] + pauses[SEC_ARRAY] +
            pauses[SEC_VERIFY] + 32;
    if (e.spare_cols != 0) total += operations[SEC_SPARE] * words;
    if (e.spare_rows != 0) total += operations[SEC_SPARE] * longint'(e.spare_rows >> e.row_seg_bits) * columns;
    return total > SATURATED ? SATURATED : total;
  endfunction

  function void start(tb_env env, bit [31:0] phases, int policy_word);
    budget = env.budget;
    policy = 4'(policy_word);
    foreach (group_time[t]) begin
      group_time[t] = estimate(env.types[t], env.prog, phases);
      weight[t] = longint'(env.types[t].weight);
    end
    for (int c = 0; c < N_CLUSTERS; c++)
      for (int m = 0; m < N_MEMS; m++) begin
        type_map[c][m] = type_of(c, m);
        pending[c][m] = env.enabled(tb_env::number(c, m));
      end
    drawn_low = 0.0;
    drawn_high = 0.0;
    skipped.delete();
    problems.delete();
    decisions = 0;
    open_decisions = 0;
  endfunction

  // FIGURES
  function bit index_order();
    return policy[0] || policy[3];
  endfunction

  function int first_pending(int c);
    for (int m = 0; m < N_MEMS; m++) if (pending[c][m]) return m;
    return -1;
  endfunction

  // R(c)
  function longint time_left(int c);
    int count[TYPES];
    longint total = 0;
    foreach (count[t]) count[t] = 0;
    for (int m = 0; m < N_MEMS; m++) if (pending[c][m]) count[type_map[c][m]]++;
    foreach (count[t]) total += longint'((count[t] + LANES - 1) / LANES) * group_time[t];
    return total;
  endfunction

  // W(c)
  function longint work_left(int c);
    longint total = 0;
    for (int m = 0; m < N_MEMS; m++) if (pending[c][m]) total += weight[type_map[c][m]] * group_time[type_map[c][m]];
    return total;
  endfunction

  // Bit 1 when cluster c can count as critical, bit 0 when it can count as not critical.
  function bit [1:0] critical(int c, real work_low, real work_high);
    real product = real'(time_left(c) + group_time[type_map[c][first_pending(c)]]) * budget;
    bit [1:0] can;
    can[1] = product * (1.0 + TOLERANCE) > work_low;
    can[0] = product <= work_high * (1.0 + TOLERANCE);
    return can;
  endfunction

  // A memory over the budget is skipped before any launch, because the skip key comes first
  // and every cluster is idle when a diagnosis launch is decided.
  function void take_skips();
    for (int c = 0; c < N_CLUSTERS; c++)
      for (int m = first_pending(c); m >= 0 && weight[type_map[c][m]] > budget; m = first_pending(c)) begin
        pending[c][m] = 0;
        skipped.push_back(tb_env::number(c, m));
      end
  endfunction

  // KEYS
  function bit beats(int c, int c_critical, int d, int d_critical);
    longint c_time;
    longint d_time;
    if (c_critical != d_critical) return c_critical > d_critical;
    if (!index_order()) begin
      c_time = time_left(c);
      d_time = time_left(d);
      if (c_time != d_time) return c_time > d_time;
    end
    return c < d;
  endfunction

  // Clusters that win the next decision under some reading of the open comparisons.
  function void winners(ref int out[$], output string text);
    int candidates[$];
    bit [1:0] can[N_CLUSTERS];
    real work_low = drawn_low;
    real work_high = drawn_high;

    out.delete();
    for (int c = 0; c < N_CLUSTERS; c++)
      if (first_pending(c) >= 0) begin
        candidates.push_back(c);
        work_low += real'(work_left(c));
        work_high += real'(work_left(c));
      end
    text = $sformatf("E %.0f to %.0f, budget %0d", work_low, work_high, budget);
    foreach (candidates[i]) begin
      int c = candidates[i];
      string verdict = "open";
      can[c] = index_order() ? 2'b01 : critical(c, work_low, work_high);
      if (can[c] == 2'b10) verdict = "yes";
      if (can[c] == 2'b01) verdict = "no";
      text = {text, $sformatf(", cluster %0d R %0d G %0d", c, time_left(c), group_time[type_map[c][first_pending(c)]])};
      if (!index_order()) text = {text, " critical ", verdict};
    end

    foreach (candidates[i]) begin
      int c = candidates[i];
      bit wins = 0;
      for (int x = 0; x < 2; x++) begin
        bit over_all = can[c][x];
        foreach (candidates[j]) begin
          int d = candidates[j];
          bit some = 0;
          if (d == c) continue;
          for (int y = 0; y < 2; y++) if (can[d][y] && beats(c, x, d, y)) some = 1;
          if (!some) over_all = 0;
        end
        if (over_all) wins = 1;
      end
      if (wins) out.push_back(c);
    end
  endfunction

  // A launch moves its work into D, and the group draws its weight in every cycle of its power
  // span. A span below zero is not known, so the group may have drawn all of it.
  function void commit(int c, int m, longint span);
    longint w = weight[type_map[c][m]];
    real work = real'(w * group_time[type_map[c][m]]);
    pending[c][m] = 0;
    if (span < 0) begin
      drawn_low = 0.0;
      drawn_high += work;
      return;
    end
    drawn_low += work - real'(w * (span + SPAN_SLACK));
    drawn_high += work - real'(w * (span > SPAN_SLACK ? span - SPAN_SLACK : 0));
    if (drawn_low < 0.0) drawn_low = 0.0;
    if (drawn_high < 0.0) drawn_high = 0.0;
  endfunction

  // PREDICTION
  // The launch order the keys give with nothing known of the spans. decisive is clear when some
  // decision is left open.
  function void predict(ref int order[$], output bit decisive);
    bit saved[N_CLUSTERS][N_MEMS] = pending;
    real saved_low = drawn_low;
    real saved_high = drawn_high;
    int saved_skips[$] = skipped;
    int out[$];
    string text;

    order.delete();
    decisive = 1;
    forever begin
      take_skips();
      winners(out, text);
      if (out.size() == 0) break;
      if (out.size() > 1) decisive = 0;
      order.push_back(tb_env::number(out[0], first_pending(out[0])));
      commit(out[0], first_pending(out[0]), -1);
    end
    pending = saved;
    drawn_low = saved_low;
    drawn_high = saved_high;
    skipped = saved_skips;
  endfunction

  // CHECK OF A FINISHED RUN
  function void check(tb_single_launch_t launches[$]);
    foreach (launches[k]) begin
      tb_single_launch_t l = launches[k];
      int out[$];
      string text;
      string label = $sformatf("launch %0d (cluster %0d at cycle %0d)", k, l.cluster, l.sent);
      int first;
      int lane_count = 0;
      bit listed = 0;

      take_skips();
      winners(out, text);
      decisions++;
      if (out.size() > 1) open_decisions++;
      foreach (out[i]) if (out[i] == l.cluster) listed = 1;
      if (!listed) problems.push_back($sformatf("%s: the keys give cluster %s (%s)", label, list_text(out), text));

      first = l.cluster < N_CLUSTERS ? first_pending(l.cluster) : -1;
      if (first < 0) begin
        problems.push_back($sformatf("%s: cluster has no pending memory", label));
        return;
      end
      for (int n = 0; n < LANES; n++)
        if (l.lanes[n]) begin
          lane_count++;
          if (int'(l.mems[n]) != first)
            problems.push_back($sformatf("%s: lane %0d holds memory %0d, expected memory %0d", label, n, l.mems[n],
                                         first));
        end
      if (lane_count != 1) problems.push_back($sformatf("%s: lanes %b, one expected", label, l.lanes));

      if (k > 0 && launches[k-1].done != 0 && l.sent < launches[k-1].done + RELEASE_CYCLES + 1)
        problems.push_back($sformatf("%s: DN_LAUNCH %0d cycles after the previous UP_DONE, power is released after %0d",
                                     label, l.sent - launches[k-1].done, RELEASE_CYCLES));
      if (l.done == 0) problems.push_back($sformatf("%s: no UP_DONE", label));
      commit(l.cluster, first, l.done == 0 ? -1 : longint'(l.done) + RELEASE_CYCLES - longint'(l.sent));
    end
    take_skips();
    for (int c = 0; c < N_CLUSTERS; c++)
      if (first_pending(c) >= 0)
        problems.push_back($sformatf("memory %s never launched", tb_scoreboard::mem_name(tb_env::number(c, first_pending(c)))));
  endfunction

  static function string list_text(int items[$]);
    string text = "";
    foreach (items[i]) text = {text, i == 0 ? "" : " or ", $sformatf("%0d", items[i])};
    return text == "" ? "none" : text;
  endfunction

  // LAUNCHES OF A RUN
  // A cluster has one group at a time, so its UP_DONE messages answer its launches in order.
  static function void collect(longint unsigned since, ref tb_single_launch_t out[$]);
    out.delete();
    for (int c = 0; c < N_CLUSTERS; c++) begin
      tb_message_t down[$];
      tb_message_t up[$];
      longint unsigned dones[$];
      int next = 0;
      messages(hub_log[c], down);
      messages(up_log[c], up);
      foreach (up[k]) if (up[k].op == int'(UP_DONE) && up[k].cycle >= since) dones.push_back(up[k].cycle);
      foreach (down[k]) begin
        dn_launch_t launch;
        tb_single_launch_t entry;
        if (down[k].op != int'(DN_LAUNCH) || down[k].cycle < since) continue;
        launch = dn_launch_t'(down[k].payload[DN_LAUNCH_W-1:0]);
        entry.sent = down[k].cycle;
        entry.done = next < dones.size() ? dones[next] : 0;
        entry.cluster = c;
        entry.lanes = launch.lane_valid;
        entry.mems = launch.lane_mem;
        next++;
        out.push_back(entry);
      end
    end
    for (int i = 1; i < out.size(); i++)
      for (int k = i; k > 0 && out[k].sent < out[k-1].sent; k--) begin
        tb_single_launch_t swap = out[k];
        out[k] = out[k-1];
        out[k-1] = swap;
      end
  endfunction

  static function string order_text(int order[$]);
    string text = "";
    foreach (order[i]) text = {text, i == 0 ? "" : " ", tb_scoreboard::mem_name(order[i])};
    return text;
  endfunction

  static function void launch_order(tb_single_launch_t launches[$], ref int order[$]);
    order.delete();
    foreach (launches[k])
      for (int n = 0; n < LANES; n++)
        if (launches[k].lanes[n]) order.push_back(tb_env::number(launches[k].cluster, int'(launches[k].mems[n])));
  endfunction
endclass

// LAUNCH ORDER OF DIAGNOSIS RUNS
// Cluster 0 holds two memories of one type and two of another, and cluster 1 four of a third.
// The index case takes POLICY = 9 under SPARE and ARRAY, and the full case the whole rule under
// ARRAY, with weights that keep cluster 0 first by the keys at every decision. Each run adds a
// pause of another length to the array section, which moves the cycle in which the released
// power clears against the scheduler's scan. Pauses of 1 to N_CLUSTERS + 9 cycles, the period of
// scans that find no cluster, meet every cycle of such a scan. The random case draws policy, budget, weights,
// enables, phases and the pause for each run, and only the judge checks its decisions.
class test_launch_keys extends tb_test;
  tb_launch_judge judge = new();
  int lows[$];  // cluster 0, first type
  int highs[$];  // cluster 0, second type
  int others[$];  // cluster 1

  virtual task body();
    string which = "index";
    int lengths = N_CLUSTERS + 9;
    int first_pause = 1;

    void'($value$plusargs("case=%s", which));
    void'($value$plusargs("lengths=%d", lengths));
    void'($value$plusargs("first_pause=%d", first_pause));
    process::self().srandom(env.seed);
    if (!HAS_OPTIONS) begin
      env.fail("launch_keys needs the diagnosis log of the default build");
      return;
    end
    if (!pick_memories()) return;
    env.load_program(paused(first_pause));

    for (int n = 0; n < lengths; n++) begin
      int pause = first_pause + n;
      case (which)
        "index": begin
          set_weights(115, 30, 53);
          directed_run(9, 127, CTRL_SPARE | CTRL_ARRAY, pause);
        end
        "full": begin
          set_weights(26, 14, 8);
          directed_run(0, 45, CTRL_ARRAY, pause);
        end
        "random": random_run($urandom_range(1, 9));
        default: begin
          env.fail($sformatf("no launch_keys case %s", which));
          return;
        end
      endcase
      if (env.failures != 0) return;
    end
  endtask

  // Two memories of one type and two of another in cluster 0, four of one type in cluster 1.
  function bit pick_memories();
    int first_type = type_of(0, 0);
    for (int m = 0; m < N_MEMS; m++)
      if (type_of(0, m) == first_type && lows.size() < 2) lows.push_back(m);
    for (int m = 0; m < N_MEMS && highs.size() < 2; m++)
      if (type_of(0, m) != first_type && (highs.size() == 0 || type_of(0, m) == type_of(0, highs[0])))
        highs.push_back(m);
    for (int m = 0; m < N_MEMS && others.size() < 4; m++) begin
      int count = 0;
      for (int k = 0; k < N_MEMS; k++) if (type_of(1, k) == type_of(1, m)) count++;
      if (count >= 4 && (others.size() == 0 || type_of(1, m) == type_of(1, others[0]))) others.push_back(m);
    end
    env.check(N_CLUSTERS >= 2 && lows.size() == 2 && highs.size() == 2 && others.size() == 4 &&
              lows[1] < highs[0] && type_of(0, highs[0]) != type_of(1, others[0]) &&
              first_type != type_of(1, others[0]),
              "configuration lacks two clusters of the scenario's shape");
    return env.failures == 0;
  endfunction

  task set_weights(int low, int high, int other);
    type_entry_t e;
    e = env.types[type_of(0, lows[0])];
    e.weight = 8'(low);
    env.write_type(type_of(0, lows[0]), e);
    e = env.types[type_of(0, highs[0])];
    e.weight = 8'(high);
    env.write_type(type_of(0, highs[0]), e);
    e = env.types[type_of(1, others[0])];
    e.weight = 8'(other);
    env.write_type(type_of(1, others[0]), e);
  endtask

  // Standard program with a pause after the first array element.
  static function tb_program paused(int cycles);
    tb_program p = tb_program::standard();
    for (int k = 13; k > 4; k--) p.elem[k] = p.elem[k-1];
    p.elem[4] = tb_program::pause(cycles);
    p.set_section(SEC_ARRAY, 3, 9);
    p.set_section(SEC_VERIFY, 10, 13);
    return p;
  endfunction

  task directed_run(int policy, int budget, bit [31:0] phases, int pause);
    int expected[$];
    int members[$];
    bit decisive;
    string label = $sformatf("POLICY %0d budget %0d pause %0d", policy, budget, pause);

    foreach (lows[i]) members.push_back(tb_env::number(0, lows[i]));
    foreach (highs[i]) members.push_back(tb_env::number(0, highs[i]));
    foreach (others[i]) members.push_back(tb_env::number(1, others[i]));
    env.set_budget(budget);
    env.enable_only(members);
    env.load_program(paused(pause));
    env.apb.write(REG_POLICY, 32'(policy));

    judge.start(env, phases, policy);
    judge.predict(expected, decisive);
    env.check(decisive, $sformatf("%s: the keys leave a decision open", label));
    for (int i = 0; i < 4; i++)
      env.check(i < expected.size() && expected[i] / MAX_MEMS == 0, $sformatf(
                "%s: keys order %s, so cluster 0 is not first throughout and the case is missed", label,
                tb_launch_judge::order_text(expected)));
    diagnosis_run(label, policy, phases, expected);
  endtask

  task random_run(int pause);
    bit [31:0] masks[N_CLUSTERS];
    bit [TYPES-1:0] used = '0;
    int policy = $urandom_range(15);
    int budget = $urandom_range(20, 120);
    bit [31:0] phases = 0;
    int expected[$];
    bit decisive;
    string label;

    // the march fill memory alone takes longer than every other memory together
    while (used == 0)
      for (int c = 0; c < N_CLUSTERS; c++) begin
        masks[c] = '0;
        for (int m = 0; m < N_MEMS; m++)
          if (env.types[type_of(c, m)].addr_bits < 12 && $urandom_range(3) != 0) begin
            masks[c][m] = 1'b1;
            used[type_of(c, m)] = 1'b1;
          end
      end
    foreach (used[t])
      if (used[t]) begin
        type_entry_t e = env.types[t];
        e.weight = 8'($urandom_range(9) == 0 ? budget + $urandom_range(1, 20) : $urandom_range(1, budget));
        env.write_type(t, e);
      end
    while (phases == 0) begin
      if ($urandom_range(1)) phases |= CTRL_SPARE;
      if ($urandom_range(2) != 0) phases |= CTRL_ARRAY;
      if ($urandom_range(2) == 0) phases |= CTRL_VERIFY | CTRL_REPAIR;
    end
    label = $sformatf("POLICY %0d budget %0d phases 0x%03h pause %0d", policy, budget, phases, pause);
    env.set_budget(budget);
    env.set_enables(masks);
    env.load_program(paused(pause));
    env.apb.write(REG_POLICY, 32'(policy));

    judge.start(env, phases, policy);
    judge.predict(expected, decisive);
    if (!decisive) expected.delete();
    diagnosis_run(label, policy, phases, expected);
  endtask

  // One fault-free diagnosis run, checked against the model by the port scoreboard, with its
  // launch order against expected (when given) and each decision against the keys.
  task diagnosis_run(string label, int policy, bit [31:0] phases, int expected[$]);
    tb_single_launch_t launches[$];
    int order[$];
    longint unsigned started;
    longint limit = 100_000;
    longint gap = -1;
    bit done;

    for (int c = 0; c < N_CLUSTERS; c++)
      for (int m = 0; m < N_MEMS; m++)
        if (env.enabled(tb_env::number(c, m))) limit += 2 * judge.group_time[type_of(c, m)];
    env.clear_faults();
    predict_run(phases);
    tb_link_pkg::clear_logs();
    foreach (srams[num]) srams[num].ops.delete();
    started = cycle;
    env.run_start = started;
    env.apb.write(REG_CTRL, CTRL_START | phases | CTRL_DIAG);
    env.wait_done(limit, done);
    if (!done) return;
    check_results(phases);

    tb_launch_judge::collect(started, launches);
    tb_launch_judge::launch_order(launches, order);
    judge.check(launches);
    foreach (launches[k])
      if (k > 0 && launches[k-1].done != 0 && (gap < 0 || launches[k].sent - launches[k-1].done < gap))
        gap = launches[k].sent - launches[k-1].done;
    $display("[%0d] %s: launched %s, keys %s, %0d decisions (%0d open), skipped %0d, shortest UP_DONE to DN_LAUNCH %0d",
             cycle, label, tb_launch_judge::order_text(order),
             expected.size() != 0 ? tb_launch_judge::order_text(expected) : "open", judge.decisions,
             judge.open_decisions, judge.skipped.size(), gap);
    if (expected.size() != 0 && tb_launch_judge::order_text(order) != tb_launch_judge::order_text(expected))
      env.fail($sformatf("%s: launch order %s, the keys give %s", label, tb_launch_judge::order_text(order),
                         tb_launch_judge::order_text(expected)));
    foreach (judge.problems[i]) if (i < 5) env.fail($sformatf("%s: %s", label, judge.problems[i]));
  endtask
endclass

function automatic tb_test create_launch_keys_test(string name);
  case (name)
    "launch_keys": begin
      test_launch_keys t = new();
      return t;
    end
    default: return null;
  endcase
endfunction
