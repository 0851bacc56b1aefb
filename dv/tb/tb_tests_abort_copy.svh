// ABORT RIGHT AFTER THE PROGRAM COPY
// Cluster 1 is reset alone while cluster 0 runs a long group that holds the power its pending
// memories need. The reset is released so that its link is ready again shortly before that group
// ends, so the launch to cluster 1 comes due while the whole program copy goes out. The launch
// must wait for the copy, and ABORT is written as soon as POWER shows it. The launch cycle comes
// from a reference run from idle with the same registers, and the reset latency from a reset
// outside any run.
class test_abort_after_copy extends tb_link_test;
  int long_mem = tb_env::number(0, 2);  // type 1, weight 20, fault free
  int copied[$];  // type 5 memories of cluster 1, weight 8 each
  int members[$];
  int cluster = 1;

  localparam int BUDGET = 27;  // the long group and one type 5 memory never fit together
  localparam int POLICY_FIRST_COME = 1;
  localparam int READY_LEAD = 30;  // planned cycles from UP_READY to the launch
  localparam int LAUNCH_SLACK = 300;  // wait for a launch later than in the reference run
  localparam int END_LIMIT = 5000;  // hang guard for the end of the aborted run

  virtual task body();
    longint unsigned launch_offset;
    int ready_latency;

    process::self().srandom(env.seed);
    stop_at_failure = 0;
    for (int m = 2; m <= 5; m++) copied.push_back(tb_env::number(cluster, m));
    env.fault_map(long_mem).clear();
    foreach (copied[k]) random_faults(copied[k]);
    members = copied;
    members.push_back(long_mem);
    list = members;

    measure_reset(ready_latency);
    if (env.failures != 0) return;
    reference_run(launch_offset);
    if (env.failures != 0) return;
    $display("[%0d] abort_after_copy: UP_READY %0d cycles after the reset ends, cluster %0d launch %0d cycles after START",
             cycle, ready_latency, cluster, launch_offset);
    reset_run(launch_offset, ready_latency);

    // RUN AFTERWARDS
    env.apb.write(REG_ERROR, 32'h0);
    adopt_repairs();
    checked_run();
    expect_error(ERR_NONE, "the run after the abort");
    expect_faults(32'(1) << cluster, "the run after the abort");
  endtask

  task setup_run();
    standard_setup(BUDGET);
    env.apb.write(REG_POLICY, 32'(POLICY_FIRST_COME));
    env.enable_only(members);
  endtask

  // RESET LATENCY OUTSIDE A RUN
  task measure_reset(output int latency);
    longint unsigned released;
    int losses = tb_link_pkg::link_losses[cluster];

    env.drive_reset(BLOCK_CLUSTER, cluster, 1'b0);
    env.idle(4);
    env.drive_reset(BLOCK_CLUSTER, cluster, 1'b1);
    @(env.sys.cb);
    released = cycle;
    while ((tb_link_pkg::link_losses[cluster] == losses || !tb_link_pkg::ready[cluster]) && cycle < released + 2000)
      @(env.sys.cb);
    env.check(tb_link_pkg::ready[cluster] && tb_link_pkg::link_losses[cluster] == losses + 1, $sformatf(
              "cluster %0d link not back within 2000 cycles of its reset (%0d losses)", cluster,
              tb_link_pkg::link_losses[cluster] - losses));
    latency = int'(tb_link_pkg::ready_since[cluster] - released);
    env.idle(200);
    expect_error(ERR_LINK, "a cluster reset outside a run");
  endtask

  // REFERENCE RUN FROM IDLE
  task reference_run(output longint unsigned offset);
    longint unsigned started;
    longint unsigned sent;
    bit done;

    setup_run();
    predict_run(CTRL_ALL);
    env.start(CTRL_ALL);
    started = cycle;
    env.wait_done(400_000, done);
    if (!done) return;
    check_results(CTRL_ALL);
    sent = first_launch(started);
    env.check(sent != 0, $sformatf("no DN_LAUNCH to cluster %0d in the reference run", cluster));
    offset = sent - 1 - started;
    $display("[%0d] reference: cluster 0 UP_DONE %0d cycles after START", cycle, last_done(0, started) - started);
  endtask

  // RUN WITH THE RESET AND THE ABORT
  task reset_run(longint unsigned offset, int latency);
    longint unsigned started;
    longint unsigned launch_at;
    longint unsigned released;
    longint unsigned hello = 0;
    longint unsigned ready_at;
    longint unsigned seen_launch;
    longint unsigned aborted;
    longint unsigned first_beat;
    longint unsigned last_beat;
    longint unsigned sent;
    longint unsigned limit;
    int losses = tb_link_pkg::link_losses[cluster];
    int timeouts = tb_link_pkg::link_timeouts[cluster];
    int aborts;
    int copy_beats;
    int stages = env.stages_down(cluster);
    dn_launch_t launch;
    tb_message_t seen[$];
    bit found = 0;
    bit [31:0] word;

    setup_run();
    predict_run(CTRL_ALL);
    env.apb.write(REG_ERROR, 32'h0);
    env.apb.write(REG_IRQ_STATUS, 32'h7);
    env.start(CTRL_ALL);
    started = cycle;
    launch_at = started + offset;

    // cluster reset timed so that UP_READY comes READY_LEAD cycles before the launch
    while (cycle + 4 + longint'(latency) + READY_LEAD < launch_at) @(env.sys.cb);
    env.drive_reset(BLOCK_CLUSTER, cluster, 1'b0);
    env.idle(4);
    env.drive_reset(BLOCK_CLUSTER, cluster, 1'b1);
    @(env.sys.cb);
    released = cycle;

    // the reset records its own ERR_LINK at its UP_HELLO
    while (tb_link_pkg::link_losses[cluster] == losses && cycle < released + 500) @(env.sys.cb);
    env.check(tb_link_pkg::link_losses[cluster] == losses + 1, $sformatf(
              "no link loss of cluster %0d within 500 cycles of its reset", cluster));
    hello = cycle;
    env.apb.read(REG_ERROR, word);
    env.check(word[3:0] == ERR_LINK, $sformatf("ERROR %0d after the UP_HELLO of the cluster reset, expected %0d",
                                               word[3:0], ERR_LINK));
    env.apb.write(REG_ERROR, 32'h0);

    // ABORT as soon as POWER shows the launch to cluster 1
    do env.apb.read(REG_POWER, word);
    while ((word[15:0] == 0 || word[15:0] == 16'(env.entry_of(long_mem).weight)) && cycle < launch_at + LAUNCH_SLACK);
    seen_launch = cycle;
    aborts = tb_link_pkg::aborts_at[cluster].size();
    env.abort();
    aborted = cycle;
    $display("[%0d] POWER 0x%08h read in %0d, cluster 0 UP_DONE %0d cycles after START", cycle, word, seen_launch,
             last_done(0, started) - started);
    ready_at = tb_link_pkg::ready_since[cluster];

    // DN_LAUNCH of the aborted group at the hub pins
    env.idle(150 + stages);
    tb_link_pkg::messages(tb_link_pkg::down_log[cluster], seen);
    copy_beats = 0;
    foreach (seen[k]) begin
      longint unsigned at = seen[k].cycle - longint'(stages);
      if (at < ready_at) continue;
      if (seen[k].op == int'(DN_LAUNCH) && !found) begin
        found = 1;
        first_beat = at;
        last_beat = at + longint'(seen[k].beats) - 1;
        launch = dn_launch_t'(seen[k].payload[DN_LAUNCH_W-1:0]);
      end else if (!found && seen[k].op != int'(DN_SYNC)) copy_beats += seen[k].beats;
    end
    $display("[%0d] reset released %0d, UP_HELLO handled by %0d, UP_READY %0d, ABORT done %0d, DN_LAUNCH %0d to %0d after %0d copy beats",
             cycle, released, hello, ready_at, aborted, found ? first_beat : 0, found ? last_beat : 0, copy_beats);
    foreach (tb_link_pkg::aborts_at[cluster][k])
      if (tb_link_pkg::aborts_at[cluster][k] >= started) $display("DN_ABORT in %0d", tb_link_pkg::aborts_at[cluster][k]);

    // The launch waits until the program copy has left, so DN_LAUNCH is never behind it
    env.check(found, $sformatf("no DN_LAUNCH to cluster %0d after its UP_READY", cluster));
    env.check(copy_beats != 0, $sformatf("no program copy to cluster %0d after its UP_READY", cluster));
    foreach (seen[k]) begin
      longint unsigned at = seen[k].cycle - longint'(stages);
      if (found && at > first_beat && seen[k].op inside {int'(DN_ELEM), int'(DN_BG), int'(DN_SECTIONS)}) begin
        env.fail($sformatf("program beat (op %0d) to cluster %0d in cycle %0d, after DN_LAUNCH in %0d", seen[k].op,
                           cluster, at, first_beat));
        break;
      end
    end

    // DN_ABORT by t + 4, then no test operation from t + Sd + 9
    env.check(tb_link_pkg::aborts_at[cluster].size() == aborts + 1, $sformatf(
              "%0d DN_ABORT sent to cluster %0d after the ABORT, expected one",
              tb_link_pkg::aborts_at[cluster].size() - aborts, cluster));
    if (tb_link_pkg::aborts_at[cluster].size() > aborts) begin
      sent = tb_link_pkg::aborts_at[cluster][aborts];
      env.check(sent > aborted && sent <= aborted + 4, $sformatf(
                "DN_ABORT in cycle %0d, ABORT done in %0d, expected by %0d", sent, aborted, aborted + 4));
    end
    if (!found || last_beat < aborted) last_beat = aborted;

    // no test operation from the last beat + Sd + 9 on cmd_o, one cycle later at the memory port
    foreach (copied[k]) begin
      tb_sram sram = srams[copied[k]];
      foreach (sram.ops[n])
        if (sram.ops[n].cycle > last_beat + longint'(stages) + 9) begin
          env.fail($sformatf("memory %s operation at cycle %0d, last DN_LAUNCH beat in %0d, %0d stages",
                             tb_scoreboard::mem_name(copied[k]), sram.ops[n].cycle, last_beat, stages));
          break;
        end
    end

    // the run ends
    limit = last_beat + END_LIMIT;
    do begin
      env.apb.read(REG_STATUS, word);
      if (word[STATUS_BUSY]) env.idle(20);
    end while (word[STATUS_BUSY] && cycle < limit);
    env.check(word[STATUS_DONE] && !word[STATUS_BUSY], $sformatf(
              "STATUS 0x%08h %0d cycles after the last DN_LAUNCH beat", word, cycle - last_beat));
    if (word[STATUS_BUSY]) return;
    env.apb.read(REG_IRQ_STATUS, word);
    env.check(word[0], $sformatf("IRQ_STATUS 0x%08h after the aborted run", word));
    env.apb.read(REG_POWER, word);
    env.check(word[15:0] == 0, $sformatf("active power %0d after the aborted run", word[15:0]));

    // no link lost after the reset's own UP_HELLO
    expect_error(ERR_NONE, "the aborted run");
    expect_faults(32'(1) << cluster, "the aborted run");
    env.check(tb_link_pkg::link_losses[cluster] == losses + 1 && tb_link_pkg::link_timeouts[cluster] == timeouts,
              $sformatf("%0d link losses and %0d time-outs of cluster %0d, expected one loss",
                        tb_link_pkg::link_losses[cluster] - losses, tb_link_pkg::link_timeouts[cluster] - timeouts,
                        cluster));

    // Verdicts. The model predicted cluster 1 before its reset, so its memories are held against
    // the empty repair state that the reset leaves.
    env.read_results();
    check_memory(long_mem, CTRL_ALL, 0);
    env.active[long_mem] = model.outcome[0][long_mem % MAX_MEMS].final_state;
    foreach (copied[k]) begin
      int num = copied[k];
      mem_result_t result = env.result_of(num);
      bit in_group = 0;
      for (int l = 0; l < LANES; l++) if (launch.lane_valid[l] && int'(launch.lane_mem[l]) == num % MAX_MEMS) in_group = 1;
      env.check(result.verdict == VERDICT_ABORTED, $sformatf("memory %s %s after the ABORT (%s)",
                                                             tb_scoreboard::mem_name(num), result.verdict.name(),
                                                             in_group ? "in the aborted group" : "never launched"));
      env.check(env.port_state(num) == tb_env::spares_only(env.active_of(num)), $sformatf(
                "memory %s ABORTED with repair port%s after its cluster's reset", tb_scoreboard::mem_name(num),
                tb_env::state_text(env.port_state(num))));
    end
  endtask

  function longint unsigned last_done(int from, longint unsigned since);
    tb_message_t seen[$];
    longint unsigned at = since;
    tb_link_pkg::messages(tb_link_pkg::up_log[from], seen);
    foreach (seen[k]) if (seen[k].op == int'(UP_DONE) && seen[k].cycle >= since) at = seen[k].cycle;
    return at;
  endfunction

  // Hub cycle of the first DN_LAUNCH to the cluster from the given cycle on, 0 if none.
  function longint unsigned first_launch(longint unsigned since);
    tb_message_t seen[$];
    tb_link_pkg::messages(tb_link_pkg::down_log[cluster], seen);
    foreach (seen[k]) begin
      longint unsigned at = seen[k].cycle - longint'(env.stages_down(cluster));
      if (seen[k].op == int'(DN_LAUNCH) && at >= since) return at;
    end
    return 0;
  endfunction
endclass

function automatic tb_test create_abort_copy_test(string name);
  case (name)
    "abort_after_copy": begin
      test_abort_after_copy t = new();
      return t;
    end
    default: return null;
  endcase
endfunction
