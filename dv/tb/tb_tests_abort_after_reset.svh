// ABORT AFTER A CLUSTER RESET
// Cluster 1 is reset alone while its first group and a group of cluster 0 run, each of weight 10
// under a budget of 20, so cluster 1 is idle with power to spare once its link is back. ABORT is
// written as soon as LINK_STATUS[1] shows running again, or at a fixed cycle after the UP_READY,
// over the program copy and over the launch that follows it. Every expected cycle is counted from
// the write's completion t on the hub's pins.
class test_abort_after_reset extends tb_race_test;
  tb_race_config cfg;
  int lengths[$] = '{1, 6, 40};
  int ends = 22;  // reset ends swept per length in the rise points, one scan period and more
  int copy_leads[$] = '{30, 50, 70};  // UP_READY to t while the copy is out
  int launch_first = 92;  // UP_READY to t around the launch after the copy
  int launch_last = 130;
  int points;
  int failed_points;
  int relaunched;  // points with a DN_LAUNCH to the reset cluster after its UP_READY
  int launched_at_write;  // points where that launch was in cycle t
  int array_ops;  // operations of the array section per word

  localparam int TARGET = 1;  // cluster reset alone
  localparam int OTHER = 0;
  localparam int BUDGET = 20;
  localparam int WEIGHT = 10;  // every member's type
  localparam int LAUNCH_LEAD = 2;  // launch to DN_LAUNCH's first beat
  localparam int ABORT_LEAD = 3;  // t to the latest DN_ABORT, one more after a launch in t
  localparam int RESET_AFTER = 60;  // first DN_LAUNCH to the earliest reset end
  localparam int WINDOW = 600;  // reset end to the latest ABORT
  localparam int END_LIMIT = 20_000;
  localparam int READ_CYCLES = 10;  // a LINK_STATUS read and the setup of the write after it

  typedef struct {
    longint unsigned at;  // cycle the read samples, the one before PREADY
    bit running;
  } poll_t;

  poll_t polls[$];

  virtual task body();
    void'($value$plusargs("ends=%d", ends));
    void'($value$plusargs("launch_first=%d", launch_first));
    void'($value$plusargs("launch_last=%d", launch_last));
    stop_at_failure = 0;

    // one memory of each type per cluster, so every group holds one memory
    members = '{tb_env::number(OTHER, 0), tb_env::number(OTHER, 2), tb_env::number(OTHER, 4),
                tb_env::number(TARGET, 0), tb_env::number(TARGET, 1), tb_env::number(TARGET, 2)};
    cfg = new("abort after reset", members, BUDGET, CTRL_ARRAY);
    race_setup(BUDGET);
    foreach (members[k]) begin
      type_entry_t entry = env.entry_of(members[k]);
      env.fault_map(members[k]).clear();
      entry.weight = 8'(WEIGHT);
      env.write_type(type_of(members[k] / MAX_MEMS, members[k] % MAX_MEMS), entry);
    end
    for (int e = int'(env.prog.section[SEC_ARRAY].first); e <= int'(env.prog.section[SEC_ARRAY].last); e++)
      if (!env.prog.elem[e].pause) array_ops += int'(env.prog.elem[e].op_count);
    predict(cfg);

    // ABORT on the rise of running
    foreach (lengths[l]) for (int offset = 0; offset < ends; offset++) sweep_point(lengths[l], offset, -1);

    // ABORT while the copy is out
    foreach (lengths[l])
      if (l != 1)
        for (int offset = 0; offset < ends; offset++)
          foreach (copy_leads[k]) sweep_point(lengths[l], offset, copy_leads[k]);

    // ABORT around the launch after the copy, at two phases of the scan
    foreach (lengths[l])
      if (l != 1)
        for (int lead = launch_first; lead <= launch_last; lead++) begin
          sweep_point(lengths[l], 0, lead);
          sweep_point(lengths[l], ends / 2, lead);
        end

    $display("[%0d] abort_after_reset: %0d points, %0d failed, %0d with a launch to cluster %0d after its UP_READY (%0d of them in t)",
             cycle, points, failed_points, relaunched, TARGET, launched_at_write);
    env.check(relaunched != 0, $sformatf("no point launched to cluster %0d after its UP_READY, so the case was missed",
                                         TARGET));
  endtask

  // ONE POINT
  // LINK_STATUS[1] is read back to back from the UP_HELLO. With lead < 0 ABORT is written after
  // the first read that sees running high again, otherwise the write completes lead cycles after
  // the UP_READY on the hub's pins and the reads stop in time for it.
  task sweep_point(int length, int offset, int lead);
    longint unsigned started;
    longint unsigned first_launch;
    longint unsigned reset_end;
    longint unsigned written = 0;
    longint unsigned ready_at = 0;
    longint unsigned limit;
    int losses = tb_link_pkg::link_losses[TARGET];
    int failures = env.failures;
    bit armed = 0;
    bit slverr;
    string label;

    env.wait_ready();
    tb_link_pkg::clear_logs();
    polls.delete();
    env.apb.write(REG_ERROR, 32'h0);
    clear_and_start(cfg, started);

    // reset while the first group of the cluster runs
    limit = cycle + 5000;
    do begin
      @(env.sys.cb);
      first_launch = test_launch_after_reset::first_beat(hub_log[TARGET], int'(DN_LAUNCH), started);
    end while (first_launch == 0 && cycle < limit);
    reset_end = first_launch + RESET_AFTER + longint'(offset);
    label = $sformatf("reset of %0d ending L+%0d, ABORT %s", length, RESET_AFTER + offset,
                      lead < 0 ? "on running" : $sformatf("at UP_READY+%0d", lead));
    if (first_launch == 0) begin
      env.fail($sformatf("%s: no DN_LAUNCH to cluster %0d within 5000 cycles of START", label, TARGET));
      timed_write(REG_CTRL, CTRL_ABORT, 0, written, slverr);
      end_run(started, label);
      return;
    end
    while (cycle + longint'(length) < reset_end) @(env.sys.cb);
    env.drive_reset(BLOCK_CLUSTER, TARGET, 1'b0);
    while (cycle < reset_end) @(env.sys.cb);
    env.drive_reset(BLOCK_CLUSTER, TARGET, 1'b1);

    // link taken down at the UP_HELLO
    limit = reset_end + WINDOW;
    while (tb_link_pkg::link_losses[TARGET] == losses && cycle < limit) @(env.sys.cb);
    env.check(tb_link_pkg::link_losses[TARGET] == losses + 1, $sformatf(
              "%s: %0d link losses of cluster %0d after its reset, expected one", label,
              tb_link_pkg::link_losses[TARGET] - losses, TARGET));

    if (lead < 0) begin
      // running must be seen low after the UP_HELLO before its rise counts
      while (cycle < limit) begin
        poll_status();
        if (!polls[$].running) armed = 1;
        else if (armed) break;
      end
      timed_write(REG_CTRL, CTRL_ABORT, 0, written, slverr);
    end else begin
      while (!tb_link_pkg::ready[TARGET] && cycle < limit) poll_status();
      ready_at = tb_link_pkg::ready_since[TARGET];
      while (cycle + READ_CYCLES < ready_at + longint'(lead)) poll_status();
      timed_write(REG_CTRL, CTRL_ABORT, ready_at + longint'(lead), written, slverr);
      env.check(!tb_link_pkg::ready[TARGET] || written == ready_at + longint'(lead), $sformatf(
                "%s: ABORT completed %0d cycles after the UP_READY", label, written - ready_at));
    end
    env.check(!slverr, $sformatf("%s: ABORT refused", label));

    end_run(started, label);
    check_point(started, reset_end, written, label);
    points++;
    if (env.failures != failures) failed_points++;
  endtask

  task poll_status();
    poll_t entry;
    bit [31:0] word;
    env.apb.read(REG_LINK_STATUS + 16'(4 * TARGET), word);
    entry.at = cycle - 1;
    entry.running = word[1];
    polls.push_back(entry);
  endtask

  // First poll with running high after one with it low, so after the lost link cleared it.
  function bit running_rise(output longint unsigned low, output longint unsigned high);
    bit armed = 0;
    low = 0;
    high = 0;
    foreach (polls[k]) begin
      if (!polls[k].running) begin
        armed = 1;
        low = polls[k].at;
      end else if (armed) begin
        high = polls[k].at;
        return 1;
      end
    end
    return 0;
  endfunction

  // RUN END
  // irq is cleared at its first rise, so a second end would show as a second rise.
  task end_run(longint unsigned started, string label);
    longint unsigned cleared;
    longint unsigned limit = cycle + END_LIMIT;

    while (first_rise(started + 1) == 0 && cycle < limit) @(env.sys.cb);
    env.check(first_rise(started + 1) != 0, $sformatf("%s: no irq within %0d cycles", label, END_LIMIT));
    clear_irq(cleared);
    wait_end(label);
    env.idle(60);
    env.check(rises_between(started + 1, cycle) == 1, $sformatf("%s: irq rose %0d times in the run", label,
                                                               rises_between(started + 1, cycle)));
  endtask

  // CHECKS OF ONE POINT
  task check_point(longint unsigned started, longint unsigned reset_end, longint unsigned written, string label);
    tb_message_t down[$];
    tb_message_t up[$];
    longint unsigned hello = 0;
    longint unsigned sync_at = 0;
    longint unsigned ready_at = 0;
    longint unsigned copy_first = 0;
    longint unsigned copy_end = 0;
    longint unsigned rise_low = 0;  // sample of the last poll with running low
    longint unsigned rise_high = 0;  // sample of the first poll with running high after it
    longint unsigned target_launch;
    longint unsigned target_abort;
    longint unsigned other_launch;
    longint unsigned other_abort;
    bit [N_MEMS-1:0] lost = '0;  // memories of groups launched before the new link
    bit rose;
    bit [31:0] word;

    rose = running_rise(rise_low, rise_high);

    messages(hub_log[TARGET], down);
    messages(up_log[TARGET], up);
    foreach (up[k])
      if (up[k].op == int'(UP_HELLO) && up[k].cycle >= reset_end) begin
        hello = up[k].cycle;
        break;
      end
    foreach (down[k])
      if (down[k].cycle > hello && down[k].op == int'(DN_SYNC) && hello != 0) begin
        sync_at = down[k].cycle;
        break;
      end
    foreach (up[k])
      if (up[k].op == int'(UP_READY) && up[k].cycle > sync_at && sync_at != 0) begin
        ready_at = up[k].cycle;
        break;
      end
    if (hello == 0 || sync_at == 0 || ready_at == 0) begin
      env.fail($sformatf("%s: link of cluster %0d not back (UP_HELLO in %0d, DN_SYNC in %0d, UP_READY in %0d)", label,
                         TARGET, hello, sync_at, ready_at));
      return;
    end
    foreach (down[k])
      if (down[k].cycle >= started && down[k].cycle < sync_at && down[k].op == int'(DN_LAUNCH)) begin
        dn_launch_t launch = dn_launch_t'(down[k].payload[DN_LAUNCH_W-1:0]);
        for (int l = 0; l < LANES; l++) if (launch.lane_valid[l]) lost[launch.lane_mem[l]] = 1'b1;
      end

    // program copy ahead of the first DN_LAUNCH on the new link
    foreach (down[k]) begin
      if (down[k].cycle <= sync_at) continue;
      if (down[k].op == int'(DN_LAUNCH)) break;
      if (!(down[k].op inside {int'(DN_ELEM), int'(DN_BG), int'(DN_SECTIONS)})) continue;
      if (copy_first == 0) copy_first = down[k].cycle;
      copy_end = down[k].cycle + longint'(down[k].beats) - 1;
    end

    // a launch seen in LINK_STATUS before t
    if (rose)
      env.check(copy_end != 0 && rise_high > copy_end, $sformatf(
                "%s: LINK_STATUS[%0d].running high in t%s while the program copy ran to t%s, so a launch was taken before the copy had left",
                label, TARGET, rel(rise_high, written), rel(copy_end, written)));

    check_links(TARGET, sync_at, written, rose, rise_low, rise_high, copy_end, label, target_launch, target_abort);
    check_links(OTHER, started, written, 0, 0, 0, 0, label, other_launch, other_abort);
    if (target_launch != 0) begin
      relaunched++;
      if (target_launch == written + LAUNCH_LEAD) launched_at_write++;
    end
    check_operations(written, label);
    check_memories(started, sync_at, written, lost, label);

    // power, error and status words
    env.apb.read(REG_POWER, word);
    env.check(word[15:0] == 0 && int'(word[31:16]) <= BUDGET, $sformatf(
              "%s: POWER active %0d peak %0d after the run, budget %0d", label, word[15:0], word[31:16], BUDGET));
    env.apb.read(REG_ERROR, word);
    env.check(word[3:0] == ERR_LINK, $sformatf("%s: ERROR %0d after the run, expected ERR_LINK from the UP_HELLO", label,
                                               word[3:0]));
    env.apb.write(REG_ERROR, 32'h0);
    env.apb.read(REG_STATUS, word);
    env.check(word[STATUS_DONE] && !word[STATUS_BUSY] && !word[8], $sformatf("%s: STATUS 0x%08h after the run", label,
                                                                             word));
    for (int c = 0; c < N_CLUSTERS; c++) begin
      int enabled = 0;
      foreach (members[k]) if (members[k] / MAX_MEMS == c) enabled++;
      env.apb.read(REG_LINK_STATUS + 16'(4 * c), word);
      env.check(word[0] && !word[1] && word[2] == (c == TARGET) && word[7] && int'(word[13:8]) == enabled, $sformatf(
                "%s: LINK_STATUS[%0d] 0x%04h after the run, expected ready, not running, fault %0d, ABORTED seen and %0d finished",
                label, c, word[15:0], c == TARGET, enabled));
    end

    $display("[%0d] %s: reset end %0d, UP_HELLO h = %0d, UP_READY h+%0d, copy h+%0d to h+%0d, t = h+%0d, cluster %0d DN_LAUNCH %s DN_ABORT %s, cluster %0d DN_ABORT %s%s",
             cycle, label, reset_end, hello, ready_at - hello, copy_first - hello, copy_end - hello, written - hello,
             TARGET, at_text(target_launch, written), at_text(target_abort, written), OTHER,
             at_text(other_abort, written),
             rose ? $sformatf(", running low t%s high t%s", rel(rise_low, written), rel(rise_high, written)) : "");
  endtask

  // LINK MESSAGES AT THE HUB'S PINS
  // Messages of cluster c from cycle from on, the cluster's present link. The k-th UP_DONE after
  // from answers the k-th DN_LAUNCH. A launch is two cycles before its DN_LAUNCH, or for the
  // reset cluster's first launch, no later than one cycle before the poll that saw running rise.
  function void check_links(int c, longint unsigned from, longint unsigned written, bit rose, longint unsigned rise_low,
                            longint unsigned rise_high, longint unsigned copy_end, string label,
                            output longint unsigned launch_at, output longint unsigned abort_at);
    tb_message_t down[$];
    tb_message_t up[$];
    tb_message_t launches[$];
    longint unsigned dones[$];
    int running = -1;
    bit launched_in_t = 0;

    launch_at = 0;
    abort_at = 0;
    messages(hub_log[c], down);
    messages(up_log[c], up);
    foreach (down[k]) begin
      if (down[k].cycle <= from) continue;
      if (down[k].op == int'(DN_LAUNCH)) launches.push_back(down[k]);
      if (down[k].op == int'(DN_ABORT) && abort_at == 0) abort_at = down[k].cycle;
    end
    foreach (up[k]) if (up[k].op == int'(UP_DONE) && up[k].cycle > from) dones.push_back(up[k].cycle);
    if (c == TARGET && launches.size() != 0) launch_at = launches[0].cycle;

    foreach (launches[k]) begin
      longint unsigned sent = launches[k].cycle;
      bit by_poll = c == TARGET && k == 0 && rose;
      bit done = k < dones.size() && dones[k] <= written;

      // DN_LAUNCH two cycles after its launch, and no launch after t
      if (by_poll) begin
        env.check(sent >= rise_low + LAUNCH_LEAD && sent <= rise_high + LAUNCH_LEAD - 1, $sformatf(
                  "%s: cluster %0d DN_LAUNCH in t%s, but LINK_STATUS running was low in t%s and high in t%s, so it belongs in t%s to t%s",
                  label, c, rel(sent, written), rel(rise_low, written), rel(rise_high, written),
                  rel(rise_low + LAUNCH_LEAD, written), rel(rise_high + LAUNCH_LEAD - 1, written)));
      end else
        env.check(sent <= written + LAUNCH_LEAD, $sformatf(
                  "%s: cluster %0d DN_LAUNCH in t%s, so either it was launched after the ABORT write or it left later than two cycles after its launch",
                  label, c, rel(sent, written)));
      if (c == TARGET && k == 0)
        env.check(copy_end != 0 && sent >= copy_end + LAUNCH_LEAD, $sformatf(
                  "%s: cluster %0d DN_LAUNCH in t%s, %0d cycles after the program copy's last beat in t%s, so it was launched before the copy had left",
                  label, c, rel(sent, written), longint'(sent) - longint'(copy_end), rel(copy_end, written)));
      if ((by_poll || sent <= written + LAUNCH_LEAD) && !done) begin
        running = k;
        launched_in_t = !by_poll && sent == written + LAUNCH_LEAD;
      end
    end

    // DN_ABORT after its group's DN_LAUNCH, by t+3 or by t+4 after a launch in t
    if (running >= 0) begin
      longint unsigned bound = written + ABORT_LEAD + (launched_in_t ? 1 : 0);
      longint unsigned last_beat = launches[running].cycle + longint'(launches[running].beats) - 1;
      env.check(abort_at != 0 && abort_at <= bound, $sformatf(
                "%s: cluster %0d has a group running at t (DN_LAUNCH in t%s%s), DN_ABORT %s, bound t+%0d", label, c,
                rel(launches[running].cycle, written),
                c == TARGET && running == 0 && rose ? $sformatf(", running high in t%s", rel(rise_high, written)) : "",
                abort_at == 0 ? "never" : $sformatf("in t%s", rel(abort_at, written)), bound - written));
      env.check(abort_at == 0 || abort_at > last_beat, $sformatf(
                "%s: cluster %0d DN_ABORT in t%s, ahead of its group's DN_LAUNCH ending in t%s", label, c,
                rel(abort_at, written), rel(last_beat, written)));
    end
  endfunction

  // VERDICTS
  // Cluster 1's reset clears its records, so the memory of the group lost at the UP_HELLO reads
  // NOT_TESTED, a memory launched on the new link reads ABORTED, and one never launched is marked
  // ABORTED while the link is ready. A group that cannot have finished its array section by its
  // DN_ABORT has not begun its end step, so its lanes must read ABORTED.
  task check_memories(longint unsigned started, longint unsigned sync_at, longint unsigned written,
                      bit [N_MEMS-1:0] lost, string label);
    bit ready_at_write = 0;

    foreach (hub_log[TARGET][k])
      if (hub_log[TARGET][k].cycle > sync_at && hub_log[TARGET][k].cycle <= written &&
          opcode_of(hub_log[TARGET][k].beat) != int'(DN_SYNC))
        ready_at_write = 1;

    model = cfg.model;
    foreach (members[n]) begin
      int num = members[n];
      int c = num / MAX_MEMS;
      int m = num % MAX_MEMS;
      tb_message_t down[$];
      tb_message_t up[$];
      longint unsigned sent = 0;
      longint unsigned answered = 0;
      int index = 0;
      int groups = 0;
      mem_result_t seen;
      mem_result_t expected = '0;
      string name = tb_scoreboard::mem_name(num);

      messages(hub_log[c], down);
      messages(up_log[c], up);
      foreach (down[k]) begin
        dn_launch_t launch;
        if (down[k].op != int'(DN_LAUNCH) || down[k].cycle < started || (c == TARGET && down[k].cycle <= sync_at))
          continue;
        launch = dn_launch_t'(down[k].payload[DN_LAUNCH_W-1:0]);
        for (int l = 0; l < LANES; l++)
          if (launch.lane_valid[l] && int'(launch.lane_mem[l]) == m && sent == 0) begin
            sent = down[k].cycle;
            index = groups;
          end
        groups++;
      end
      foreach (up[k])
        if (up[k].op == int'(UP_DONE) && up[k].cycle > (c == TARGET ? sync_at : started)) begin
          if (index == 0 && sent != 0) begin
            answered = up[k].cycle;
            break;
          end
          index--;
        end
      env.read_result(num, seen);

      if (c == TARGET && lost[m] && sent == 0) begin
        env.check(seen == '0, $sformatf("%s: memory %s, lost at the UP_HELLO, reads 0x%05h, expected NOT_TESTED with every field zero",
                                        label, name, seen));
        continue;
      end
      if (sent == 0) begin
        expected.verdict = VERDICT_ABORTED;
        env.check(seen == expected || (!ready_at_write && c == TARGET && seen == '0), $sformatf(
                  "%s: memory %s never launched, reads 0x%05h, expected ABORTED with every other field zero", label,
                  name, seen));
        continue;
      end
      if (answered != 0 && answered <= written) begin
        check_memory(num, cfg.phases, 0);
        continue;
      end
      if (written + ABORT_LEAD + 1 < sent + longint'(array_ops) * (64'd1 << env.entry_of(num).addr_bits))
        env.check(seen.verdict == VERDICT_ABORTED, $sformatf(
                  "%s: memory %s, launched with DN_LAUNCH in t%s and stopped long before its end step, reads %s", label,
                  name, rel(sent, written), seen.verdict.name()));
      else if (seen.verdict != VERDICT_ABORTED) begin
        check_memory(num, cfg.phases, 0);
        continue;
      end
      env.check(seen.new_rows == 0 && seen.new_cols == 0, $sformatf("%s: memory %s ABORTED with new spares %b/%b", label,
                                                                    name, seen.new_rows, seen.new_cols));
      env.check(env.port_state(num) == tb_env::spares_only(env.active_of(num)), $sformatf(
                "%s: memory %s repair port%s after the abort", label, name, tb_env::state_text(env.port_state(num))));
    end
  endtask

  // Cycle relative to t, as text.
  static function string rel(longint unsigned at, longint unsigned written);
    longint offset = longint'(at) - longint'(written);
    return offset >= 0 ? $sformatf("+%0d", offset) : $sformatf("%0d", offset);
  endfunction

  static function string at_text(longint unsigned at, longint unsigned written);
    return at == 0 ? "none" : $sformatf("in %0d (t%s)", at, rel(at, written));
  endfunction
endclass

function automatic tb_test create_abort_after_reset_test(string name);
  case (name)
    "abort_after_reset": begin
      test_abort_after_reset t = new();
      return t;
    end
    default: return null;
  endcase
endfunction
