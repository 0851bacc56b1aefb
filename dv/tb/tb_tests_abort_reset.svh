// ABORT WITH A CLUSTER HELD IN RESET
// A group runs on the largest memory of one cluster, the other cluster's memories finish, and
// the first cluster is then held in reset. After ABORT the group's UP_DONE is owed under the
// answer time-out, so the run must end once the time-out takes the link down, or at the
// cluster's UP_HELLO when its reset ends first (case early). In case before the cluster is
// held from before START, so the group's DN_LAUNCH never reaches it. Each case starts with an
// ABORT that meets no reset and ends with a run checked against the model.
class test_abort_in_reset extends tb_link_test;
  int held = N_CLUSTERS - 1;
  int other = 0;
  int big = -1;  // largest memory of the held cluster
  int others[$];  // memories of the other cluster in the held run
  longint unsigned rises[$];  // cycles in which irq was seen rising
  string name = "timeout";

  localparam int QUICK_END = 200;  // ABORT write to irq with every cluster answering
  localparam int END_MARGIN = 64;  // link loss to irq: port, scheduler and irq flops

  virtual task body();
    process::self().srandom(env.seed);
    void'($value$plusargs("case=%s", name));
    if (!(name inside {"timeout", "early", "before"})) begin
      env.fail($sformatf("no abort_in_reset case named %s", name));
      return;
    end
    pick_memories();
    for (int m = 0; m < N_MEMS; m++) begin
      int num = tb_env::number(held, m);
      if (big < 0 || env.entry_of(num).addr_bits > env.entry_of(big).addr_bits) big = num;
    end
    foreach (list[k]) if (list[k] / MAX_MEMS == other) others.push_back(list[k]);
    $display("[%0d] abort_in_reset %s: cluster %0d held, memory %s runs there, %0d memories of cluster %0d", cycle, name,
             held, tb_scoreboard::mem_name(big), others.size(), other);

    fork
      watch_irq();
    join_none
    env.apb.write(REG_IRQ_EN, 32'h1);

    plain_abort();
    if (env.failures != 0) return;
    held_abort(name == "early", name == "before");
    if (env.failures != 0) return;

    // RUN AFTERWARDS
    env.apb.write(REG_ERROR, 32'h0);
    adopt_repairs();
    checked_run();
    expect_faults(32'(1) << held, "the run after the held reset");
  endtask

  // ABORT WITH EVERY CLUSTER ANSWERING
  task plain_abort();
    longint unsigned aborted;
    longint unsigned ended;
    int losses[N_CLUSTERS];
    bit [31:0] word;

    foreach (losses[c]) losses[c] = tb_link_pkg::link_losses[c];
    standard_setup();
    env.enable_only(list);
    predict_run(CTRL_ALL);
    env.apb.write(REG_IRQ_STATUS, 32'h7);
    env.start(CTRL_ALL);
    while (!held_cluster_busy()) @(env.sys.cb);
    env.idle($urandom_range(20, 400));
    env.abort();
    aborted = cycle;

    wait_irq(aborted, aborted + QUICK_END, ended);
    env.check(ended != 0, $sformatf("plain ABORT in cycle %0d: no end of the run within %0d cycles", aborted,
                                    QUICK_END));
    if (ended == 0) return;
    $display("[%0d] plain ABORT: run ended %0d cycles after the write", cycle, ended - aborted);

    env.apb.read(REG_STATUS, word);
    env.check(word[STATUS_DONE] && !word[STATUS_BUSY], $sformatf("STATUS 0x%08h after a plain ABORT", word));
    expect_error(ERR_NONE, "a plain ABORT");
    expect_faults(0, "a plain ABORT");
    foreach (losses[c])
      env.check(tb_link_pkg::link_losses[c] == losses[c], $sformatf("link of cluster %0d lost by a plain ABORT", c));
    env.apb.read(REG_POWER, word);
    env.check(word[15:0] == 0, $sformatf("active power %0d after a plain ABORT", word[15:0]));

    // each memory finished as the model says or was aborted with its start state
    env.read_results();
    foreach (list[k]) begin
      int num = list[k];
      tj_mem_outcome out = model.outcome[num/MAX_MEMS][num%MAX_MEMS];
      mem_result_t seen = env.result_of(num);
      if (seen.verdict == VERDICT_ABORTED) begin
        env.check(env.port_state(num) == tb_env::spares_only(out.start_state), $sformatf(
                  "memory %s ABORTED with repair port%s, start state%s", tb_scoreboard::mem_name(num),
                  tb_env::state_text(env.port_state(num)), tb_env::state_text(out.start_state)));
        env.active[num] = out.start_state;
      end else begin
        check_memory(num, CTRL_ALL, 0);
        env.active[num] = out.final_state;
      end
    end
  endtask

  // ABORT WHILE THE CLUSTER OF A RUNNING GROUP IS HELD IN RESET
  task held_abort(bit early, bit held_first);
    longint unsigned held_from;
    longint unsigned aborted;
    longint unsigned sent;
    longint unsigned released = 0;
    longint unsigned ended;
    longint unsigned limit;
    int timeouts = tb_link_pkg::link_timeouts[held];
    int losses = tb_link_pkg::link_losses[held];
    int aborts = tb_link_pkg::aborts_at[held].size();
    int syncs = tb_link_pkg::syncs_at[held].size();
    int release_after = $urandom_range(100, 4000);
    int members[$] = others;
    bit [31:0] word;
    bit refused;

    members.push_back(big);
    standard_setup();
    env.enable_only(members);
    predict_run(CTRL_ALL);
    env.apb.write(REG_ERROR, 32'h0);
    env.apb.write(REG_IRQ_STATUS, 32'h7);
    in_window = 1;
    if (held_first) begin
      env.drive_reset(BLOCK_CLUSTER, held, 1'b0);
      held_from = cycle;
      env.idle($urandom_range(1, 200));
      env.start(CTRL_ALL);
      do env.apb.read(REG_LINK_STATUS + 16'(4 * held), word); while (!word[1]);
    end else begin
      env.start(CTRL_ALL);
      while (srams[big].ops.size() == 0) @(env.sys.cb);
      env.idle($urandom_range(20, 200));
      env.drive_reset(BLOCK_CLUSTER, held, 1'b0);
      held_from = cycle;
    end
    other_finished();
    env.idle($urandom_range(10, 2000));

    // the run must still wait for the held cluster
    env.apb.read(REG_STATUS, word);
    env.check(word[STATUS_BUSY] && !word[STATUS_DONE], $sformatf(
              "STATUS 0x%08h before the ABORT, so the run did not wait for the held cluster", word));
    env.apb.read(REG_LINK_READY, word);
    env.check(word[held] && tb_link_pkg::link_timeouts[held] == timeouts, $sformatf(
              "link of cluster %0d lost before the ABORT (LINK_READY 0x%08h)", held, word));

    aborts = tb_link_pkg::aborts_at[held].size();
    syncs = tb_link_pkg::syncs_at[held].size();
    env.abort();
    aborted = cycle;
    if (early)
      fork
        begin
          env.idle(release_after);
          env.drive_reset(BLOCK_CLUSTER, held, 1'b1);
          released = cycle;
        end
      join_none

    // DN_ABORT leaves the hub within four cycles of the write
    while (tb_link_pkg::aborts_at[held].size() == aborts && cycle < aborted + 8) @(env.sys.cb);
    env.check(tb_link_pkg::aborts_at[held].size() == aborts + 1, $sformatf(
              "%0d DN_ABORT sent to cluster %0d after the ABORT write in cycle %0d",
              tb_link_pkg::aborts_at[held].size() - aborts, held, aborted));
    sent = tb_link_pkg::aborts_at[held].size() > aborts ? tb_link_pkg::aborts_at[held][aborts] : aborted;
    env.check(sent <= aborted + 4, $sformatf("DN_ABORT left in cycle %0d, ABORT write done in %0d", sent, aborted));

    limit = early ? aborted + longint'(release_after) + longint'(env.stages_up(held)) + 2 + END_MARGIN :
        sent + LINK_TIMEOUT + 1 + END_MARGIN;
    wait_irq(aborted, limit, ended);
    if (ended == 0) begin
      env.apb.read(REG_STATUS, word);
      env.fail($sformatf("ABORT in cycle %0d with cluster %0d held in reset since %0d: run not ended by cycle %0d (%s), STATUS 0x%08h, %0d time-outs",
                         aborted, held, held_from, limit, early ? "reset released" : "DN_ABORT + LINK_TIMEOUT + margin",
                         word, tb_link_pkg::link_timeouts[held] - timeouts));
    end else begin
      $display("[%0d] ABORT with cluster %0d held: DN_ABORT in cycle %0d, run ended %0d cycles after the write", cycle,
               held, sent, ended - aborted);
    end

    // how the link went down
    if (early) begin
      env.check(released != 0 && ended > released, $sformatf("run ended in cycle %0d, reset released in %0d", ended,
                                                             released));
      env.check(tb_link_pkg::link_timeouts[held] == timeouts, "an answer time-out before the reset ended");
      env.check(tb_link_pkg::link_losses[held] == losses + 1, $sformatf("%0d link losses of cluster %0d, expected one",
                                                                         tb_link_pkg::link_losses[held] - losses, held));
    end else begin
      longint unsigned loss = tb_link_pkg::syncs_at[held].size() > syncs ? tb_link_pkg::syncs_at[held][syncs] : 0;
      env.check(tb_link_pkg::link_timeouts[held] == timeouts + 1, $sformatf(
                "%0d answer time-outs of cluster %0d after the ABORT, expected one",
                tb_link_pkg::link_timeouts[held] - timeouts, held));
      if (tb_link_pkg::link_timeouts[held] == timeouts + 1) begin
        env.check(loss == sent + LINK_TIMEOUT + 1, $sformatf(
                  "DN_SYNC of the time-out in cycle %0d, DN_ABORT in %0d, expected %0d cycles later", loss, sent,
                  LINK_TIMEOUT + 1));
        env.check(ended == 0 || ended <= loss + END_MARGIN, $sformatf(
                  "run ended in cycle %0d, link lost in %0d", ended, loss));
      end
    end
    if (ended == 0) return;

    // state the specification gives for a group lost with its link
    env.apb.read(REG_STATUS, word);
    env.check(word[STATUS_DONE] && !word[STATUS_BUSY], $sformatf("STATUS 0x%08h after the run ended", word));
    expect_error(ERR_LINK, "an ABORT with a cluster held in reset");
    expect_faults(32'(1) << held, "an ABORT with a cluster held in reset");
    env.apb.read(REG_POWER, word);
    env.check(word[15:0] == 0, $sformatf("active power %0d after the group was lost", word[15:0]));
    env.apb.read(REG_LINK_STATUS + 16'(4 * held), word);
    env.check(!word[1] && word[2] && word[7] && word[13:8] == 1 && (early || !word[0]), $sformatf(
              "LINK_STATUS[%0d] 0x%04h after the group was lost, expected fault, any_other and one finished lane",
              held, word[15:0]));
    if (!early) begin
      env.apb.access(0, result_addr(held, big % MAX_MEMS), 0, word, refused);
      env.check(refused && env.apb.last_wait == 2, $sformatf(
                "RESULT read of cluster %0d held in reset: PSLVERR %0d after %0d wait states", held, refused,
                env.apb.last_wait));
      expect_error(ERR_LINK, "a RESULT read of a cluster whose link is down");
    end
    foreach (others[k]) begin
      check_memory(others[k], CTRL_ALL, 0);
      env.active[others[k]] = model.outcome[other][others[k]%MAX_MEMS].final_state;
    end

    // the link comes back when the reset ends, without another error
    if (!early) begin
      env.idle($urandom_range(1, 300));
      env.drive_reset(BLOCK_CLUSTER, held, 1'b1);
    end
    env.idle(40);
    wait_links("the held reset");
    in_window = 0;
    expect_error(ERR_NONE, "the end of the held reset");
    env.apb.read(result_addr(held, big % MAX_MEMS), word);
    env.check(tb_env::as_result(word).verdict == VERDICT_NOT_TESTED,
              $sformatf("RESULT of memory %s 0x%08h after its cluster's reset", tb_scoreboard::mem_name(big), word));
  endtask

  // HELPERS
  function bit held_cluster_busy();
    for (int m = 0; m < N_MEMS; m++) begin
      int num = tb_env::number(held, m);
      if (srams[num].ops.size() != 0) return 1;
    end
    return 0;
  endfunction

  // Every memory of the other cluster has its verdict and no group runs there.
  task other_finished();
    bit [31:0] word;
    longint unsigned limit = cycle + 400_000;
    do begin
      env.idle(50);
      env.apb.read(REG_LINK_STATUS + 16'(4 * other), word);
    end while ((word[1] || int'(word[13:8]) != others.size()) && cycle < limit);
    env.check(!word[1] && int'(word[13:8]) == others.size(), $sformatf(
              "LINK_STATUS[%0d] 0x%04h, the other cluster did not finish its %0d memories", other, word[15:0],
              others.size()));
  endtask

  task watch_irq();
    bit was_high = 0;
    forever begin
      @(env.sys.cb);
      if (env.sys.cb.irq === 1'b1 && !was_high) rises.push_back(cycle);
      was_high = env.sys.cb.irq === 1'b1;
    end
  endtask

  // First irq rise after the given cycle, 0 if none came by the limit.
  task wait_irq(longint unsigned after, longint unsigned limit, output longint unsigned rise);
    rise = 0;
    while (cycle <= limit) begin
      foreach (rises[k])
        if (rises[k] > after) begin
          rise = rises[k];
          return;
        end
      @(env.sys.cb);
    end
  endtask
endclass

function automatic tb_test create_abort_reset_test(string name);
  case (name)
    "abort_in_reset": begin
      test_abort_in_reset t = new();
      return t;
    end
    default: return null;
  endcase
endfunction
