// LINK RESTART BEFORE THE COMMIT
// A cluster with records is reset alone after the second read-out's LCH_CLOSE answers have
// reached the hub, and its link is ready again before LCH_COMMIT leaves for it. The pass must
// end with error and commit_lost but not refused, ERROR must hold ERR_LINK, the array must hold
// the pass valid with the model's records, and a reboot must load the merge of the valid passes.
class test_fuse_commit_lost extends tb_meet_fuse_test;
  localparam int RESET_CYCLES = 4;
  localparam int CRC_PULSE = 100;  // long CRC pulses give the link time to come back

  virtual task body();
    bit ok;
    bit seen;
    bit [31:0] status;
    bit stream[$];
    int holders = 0;
    int losses;
    int other;
    longint unsigned reset_at;

    run_new_spares(ok);
    if (!ok) return;
    target = N_CLUSTERS - 1;
    other = 0;
    for (int c = 0; c < N_CLUSTERS; c++) if (records_in(records, c) != 0) holders++;
    $display("[%0d] %0d records in %0d clusters, %0d in cluster %0d", cycle, records.size(), holders,
             records_in(records, target), target);
    if (holders < 2 || records_in(records, target) == 0) begin
      env.fail($sformatf("the run left new spares in %0d clusters and %0d in cluster %0d, the case needs two and some",
                         holders, records_in(records, target), target));
      return;
    end

    set_pulse_width(CRC_PULSE);
    mark_start();
    losses = tb_link_pkg::link_losses[target];

    // reset once every second LCH_CLOSE answer has come up
    fork
      env.apb.write(REG_FUSE_CTRL, 32'h1);
      begin
        for (int c = 0; c < N_CLUSTERS; c++) wait_chain(1, c, LCH_CLOSE, 2, 400_000, seen);
        env.idle(1);
        reset_at = cycle + 1;
        env.drive_reset(BLOCK_CLUSTER, target, 1'b0);
        env.idle(RESET_CYCLES);
        env.drive_reset(BLOCK_CLUSTER, target, 1'b1);
      end
    join
    wait_pass_end(status);
    check_window(reset_at, losses, ok);
    if (!ok) return;

    // outcome of the pass
    check_status(status, 1, 0, 1, records.size(), "link restart before LCH_COMMIT");
    check_error(ERR_LINK, "a link restart before LCH_COMMIT");
    pass_stream(records.size(), records, 0, stream);
    check_written(stream, "link restart before LCH_COMMIT");
    check_decoded();
    commit_all();
    check_ports("after the pass");
    check_uncommitted(other, 0, "link restart before LCH_COMMIT");
    if (env.failures != 0) return;

    // the next boot loads the valid pass everywhere
    wait_links();
    expect_faults(32'(1) << target, $sformatf("a reset of cluster %0d", target));
    check_merge();
    reboot_and_check("reboot after a link restart before LCH_COMMIT");
  endtask

  // The reset must begin after the last second LCH_CLOSE answer and before the first LCH_COMMIT
  // leaves the hub, and the link must be ready again before LCH_COMMIT leaves for the target,
  // which must then accept it.
  task check_window(longint unsigned reset_at, int losses, output bit ok);
    longint unsigned closed_at = 0;
    longint unsigned first_commit = 0;
    longint unsigned target_commit = 0;
    longint unsigned hello = 0;
    longint unsigned ready_at = tb_link_pkg::ready_since[target];
    longint unsigned cycles[$];
    tb_link_pkg::tb_message_t seen[$];
    int refused = -1;

    for (int c = 0; c < N_CLUSTERS; c++) begin
      chain_answers(c, LCH_CLOSE, cycles);
      if (cycles.size() >= 2 && cycles[1] > closed_at) closed_at = cycles[1];
      hub_commands(c, LCH_COMMIT, cycles);
      env.check(cycles.size() == 1, $sformatf("%0d LCH_COMMIT commands left the hub for cluster %0d", cycles.size(), c));
      if (cycles.size() == 0) continue;
      if (first_commit == 0 || cycles[0] < first_commit) first_commit = cycles[0];
      if (c == target) target_commit = cycles[0];
    end
    foreach (tb_link_pkg::up_log[target][k])
      if (hello == 0 && tb_link_pkg::up_log[target][k].cycle >= reset_at &&
          tb_link_pkg::opcode_of(tb_link_pkg::up_log[target][k].beat) == int'(UP_HELLO))
        hello = tb_link_pkg::up_log[target][k].cycle;
    tb_link_pkg::messages(tb_link_pkg::up_log[target], seen);
    foreach (seen[k])
      if (seen[k].op == int'(UP_CHAIN) && seen[k].cycle > target_commit && refused < 0) begin
        up_chain_t answer = up_chain_t'(seen[k].payload[$bits(up_chain_t)-1:0]);
        if (answer.cmd == LCH_COMMIT) refused = int'(answer.refused);
      end
    $display("[%0d] second LCH_CLOSE answers up to cycle %0d, cluster %0d reset from cycle %0d for %0d cycles,",
             cycle, closed_at, target, reset_at, RESET_CYCLES);
    $display("[%0d] UP_HELLO at the hub in cycle %0d, link ready from UP_READY in cycle %0d, first LCH_COMMIT in %0d, to cluster %0d in %0d",
             cycle, hello, ready_at, first_commit, target, target_commit);

    ok = closed_at != 0 && reset_at > closed_at && first_commit != 0 && reset_at < first_commit && hello != 0 &&
         tb_link_pkg::link_losses[target] == losses + 1 && ready_at > hello && target_commit > ready_at &&
         refused == 0;
    if (!ok)
      env.fail($sformatf({"the reset missed its window: second LCH_CLOSE answers up to %0d, reset from %0d, ",
                          "UP_HELLO %0d, ready %0d after %0d link losses, first LCH_COMMIT %0d, LCH_COMMIT to cluster %0d ",
                          "in %0d answered %s"}, closed_at, reset_at, hello, ready_at,
                         tb_link_pkg::link_losses[target] - losses, first_commit, target, target_commit,
                         refused < 0 ? "never" : refused ? "refused" : "accepted"));
  endtask

  // The array read as a fresh image: the new pass is valid and holds the model's records.
  function void check_decoded();
    tj_fuse_model image = new();
    image.set_layout(N_CLUSTERS, N_MEMS, env.types, TYPE_MAP);
    image.image = tb_fuse_pkg::contents;
    image.walk();
    if (image.passes.size() != passes_before + 1) begin
      env.fail($sformatf("the array walks to %0d passes, expected %0d", image.passes.size(), passes_before + 1));
      return;
    end
    env.check(image.passes[passes_before].valid, "the new pass does not decode as valid");
    env.check(image.passes[passes_before].records == records,
              $sformatf("the new pass decodes to %0d records, model %0d", image.passes[passes_before].records.size(),
                        records.size()));
  endfunction

  // The union of the valid passes against the model's repairs of the run.
  function void check_merge();
    repair_state_t merged[int];
    store.merge(merged);
    for (int c = 0; c < N_CLUSTERS; c++)
      for (int m = 0; m < N_MEMS; m++) begin
        int num = tb_env::number(c, m);
        repair_state_t want = model.outcome[c][m].final_state;
        repair_state_t got = merged.exists(num) ? merged[num] : '0;
        want.row_committed = want.row_en;
        want.col_committed = want.col_en;
        env.check(got == want, $sformatf("memory %s fuse union%s differs from the model%s", tb_scoreboard::mem_name(num),
                                         tb_env::state_text(got), tb_env::state_text(want)));
      end
  endfunction
endclass

// UPDATE ACROSS A CLUSTER RESET
// An APB load of one cluster ends with its UPDATE write, and a reset of that cluster alone is
// placed so that its UP_HELLO reaches the hub at every offset from the cycle in which LCH_UPDATE
// leaves the hub, from before the write is taken to after its answer. Every offset must end as a
// finished update, as a refusal with PSLVERR and ERR_LINK, or, with the link back before the
// write is taken, as an UPDATE with no chain open. No chain command may leave the hub for that
// cluster from the fourth cycle after the UP_HELLO until four cycles after the UP_READY that
// brings the link back, and an LCH_UPDATE that had not left by then must never leave. After a
// refusal, LINK_STATUS chain_error must be set exactly when CHAIN_CTRL.error shows that the port
// took the UPDATE.
class test_chain_update_link_lost extends tb_link_test;
  localparam int RESET_CYCLES = 3;
  localparam int LEAD = 40;  // cycles from the edge that places the UPDATE write to its setup phase
  localparam int EARLY = 10;  // offsets before the predicted departure
  localparam int LATE = 6;  // offsets beyond the answer

  int cluster;
  repair_state_t load[int];
  bit in_stream[$];
  int departure;  // UPDATE write's setup edge to LCH_UPDATE on the hub's pins
  int answer;  // and to its UP_CHAIN at the hub's input
  int hello_lag;  // reset release edge to UP_HELLO at the hub's input
  int wait_limit;
  string after_hello;  // offsets whose LCH_UPDATE left after the UP_HELLO reached the hub

  virtual task body();
    int achieved;
    int first;
    int last;
    string outcome;
    string outcomes[int];
    int counts[string];
    string text;

    // every offset runs, so one failure does not hide the outcome of the others
    stop_at_failure = 0;
    process::self().srandom(env.seed);
    cluster = $urandom_range(N_CLUSTERS - 1);
    random_load();
    env.encode_chain(cluster, load, in_stream);
    wait_limit = 23 + 2 * env.round_trip(cluster) + 200;

    // undisturbed load, then a timed reset for the UP_HELLO latency
    calibrate();
    if (env.failures != 0) return;
    first = -EARLY;
    last = answer - departure + LATE;
    $display("[%0d] cluster %0d, %0d chain bits: LCH_UPDATE leaves %0d cycles after the write's setup edge, answer at %0d, UP_HELLO %0d cycles after release",
             cycle, cluster, env.chain_length(cluster), departure, answer, hello_lag);

    // one trial per offset of the UP_HELLO from the predicted departure
    for (int offset = first; offset <= last; offset++) begin
      trial(offset, achieved, outcome);
      if (achieved != offset)
        env.fail($sformatf("offset %0d: UP_HELLO reached the hub at offset %0d, so the reset missed its cycle", offset,
                           achieved));
      if (outcomes.exists(achieved)) env.fail($sformatf("offset %0d reached twice", achieved));
      outcomes[achieved] = outcome;
      if (counts.exists(outcome)) counts[outcome]++;
      else counts[outcome] = 1;
    end

    // every offset reached, and the sweep spans both sides of the race
    for (int offset = first; offset <= last; offset++)
      env.check(outcomes.exists(offset), $sformatf("offset %0d never reached", offset));
    env.check(counts.exists("update") && counts.exists("refused"),
              "the sweep did not reach both a finished update and a refusal");
    text = "";
    foreach (outcomes[offset]) text = {text, $sformatf(" %0d:%s", offset, outcomes[offset])};
    $display("[%0d] outcomes by offset of UP_HELLO from LCH_UPDATE's departure:%s", cycle, text);
    foreach (counts[name]) $display("[%0d] %s: %0d offsets", cycle, name, counts[name]);
    if (after_hello != "")
      $display("[%0d] LCH_UPDATE left after the UP_HELLO reached the hub (offset:cycles after it):%s", cycle,
               after_hello);

    // the chain still loads cleanly, with its wait states once the program copy has gone
    if (env.failures != 0) return;
    wait_links("the last trial");
    env.chain_load(cluster, load);
    for (int m = 0; m < N_MEMS; m++) begin
      int num = tb_env::number(cluster, m);
      env.check(env.port_state(num) == tb_env::spares_only(load[num]),
                $sformatf("memory %s repair port%s after the last load, loaded%s", tb_scoreboard::mem_name(num),
                          tb_env::state_text(env.port_state(num)), tb_env::state_text(load[num])));
    end
  endtask

  // Random spares on every memory of the cluster, at least one of them enabled.
  function void random_load();
    bit any = 0;
    load.delete();
    for (int m = 0; m < N_MEMS; m++) begin
      int num = tb_env::number(cluster, m);
      type_entry_t e = env.entry_of(num);
      repair_state_t st = '0;
      for (int i = 0; i < int'(e.spare_rows); i++) begin
        st.row_en[i] = 1'($urandom);
        st.row_addr[i] = ROW_W'($urandom_range(row_count(e) - 1));
      end
      for (int j = 0; j < int'(e.spare_cols); j++) begin
        st.col_en[j] = 1'($urandom);
        st.col_bit[j] = BIT_W'($urandom_range(int'(e.width) - 1));
      end
      if (!any && (e.spare_rows != 0 || e.spare_cols != 0)) begin
        if (e.spare_rows != 0) st.row_en[0] = 1'b1;
        else st.col_en[0] = 1'b1;
      end
      any = any || st.row_en != 0 || st.col_en != 0;
      load[num] = st;
    end
  endfunction

  function bit ports_loaded();
    for (int m = 0; m < N_MEMS; m++) begin
      int num = tb_env::number(cluster, m);
      if (env.port_state(num) != tb_env::spares_only(load[num])) return 0;
    end
    return 1;
  endfunction

  function bit ports_clear();
    for (int m = 0; m < N_MEMS; m++) if (env.port_state(tb_env::number(cluster, m)) != '0) return 0;
    return 1;
  endfunction

  // OPEN and every data bit, with the link ready and ERROR clear.
  task open_and_shift();
    bit [31:0] word;
    env.apb.write(REG_ERROR, 32'h0);
    tb_link_pkg::clear_logs();
    env.chain_command(cluster, 2);
    for (int k = 0; k < in_stream.size(); k += 32) begin
      bit [31:0] data = '0;
      for (int b = 0; b < 32 && k + b < in_stream.size(); b++) data[b] = in_stream[k+b];
      env.chain_command(cluster, -1, data);
    end
    env.apb.read(REG_CHAIN_CTRL, word);
    env.check(word[1] && !word[2], $sformatf("CHAIN_CTRL 0x%08h after the data writes, expected open without error",
                                             word));
  endtask

  // An UPDATE of an all-zero load clears LINK_STATUS chain_error and leaves the ports clear, so
  // every trial starts from chain_error 0 and a wrong setting shows in that trial.
  task clear_chain_error(string what);
    bit [31:0] word;
    env.apb.read(REG_LINK_STATUS + 16'(4 * cluster), word);
    if (!word[3]) return;
    env.chain_command(cluster, 2);
    for (int k = 0; k < in_stream.size(); k += 32) env.chain_command(cluster, -1, 32'h0);
    env.chain_command(cluster, 4);
    env.apb.read(REG_CHAIN_CTRL, word);
    env.check(!word[1] && !word[2], $sformatf("%s: CHAIN_CTRL 0x%08h after an all-zero load", what, word));
    env.apb.read(REG_LINK_STATUS + 16'(4 * cluster), word);
    env.check(!word[3], $sformatf("%s: LINK_STATUS 0x%04h, chain_error still set after an all-zero load", what,
                                  word[15:0]));
  endtask

  // DN_CHAIN messages on the hub's pins since the logs were cleared.
  function void hub_chain(ref longint unsigned cycles[$], ref link_chain_e commands[$]);
    tb_link_pkg::tb_message_t seen[$];
    cycles.delete();
    commands.delete();
    tb_link_pkg::messages(tb_link_pkg::hub_log[cluster], seen);
    foreach (seen[k])
      if (seen[k].op == int'(DN_CHAIN)) begin
        dn_chain_t command = dn_chain_t'(seen[k].payload[$bits(dn_chain_t)-1:0]);
        cycles.push_back(seen[k].cycle);
        commands.push_back(command.cmd);
      end
  endfunction

  // First UP_CHAIN answering an LCH_UPDATE at the hub's input, 0 when none came.
  function longint unsigned update_answer(output up_chain_t found);
    tb_link_pkg::tb_message_t seen[$];
    found = '0;
    tb_link_pkg::messages(tb_link_pkg::up_log[cluster], seen);
    foreach (seen[k])
      if (seen[k].op == int'(UP_CHAIN)) begin
        up_chain_t reply = up_chain_t'(seen[k].payload[$bits(up_chain_t)-1:0]);
        if (reply.cmd == LCH_UPDATE) begin
          found = reply;
          return seen[k].cycle;
        end
      end
    return 0;
  endfunction

  function longint unsigned first_up(up_op_e op, longint unsigned from);
    foreach (tb_link_pkg::up_log[cluster][k])
      if (tb_link_pkg::up_log[cluster][k].cycle >= from &&
          tb_link_pkg::opcode_of(tb_link_pkg::up_log[cluster][k].beat) == int'(op))
        return tb_link_pkg::up_log[cluster][k].cycle;
    return 0;
  endfunction

  // UPDATE write with its setup phase in cycle write_at, from the bus owner's thread.
  task update_write(longint unsigned write_at, output bit slverr, output int waits, output longint unsigned done_at);
    bit [31:0] rdata;
    while (cycle < write_at) @(env.apb.vif.cb);
    env.apb.transfer(1, REG_CHAIN_CTRL, 32'd4 | (32'(cluster) << 8), 4'hF, rdata, slverr);
    waits = env.apb.last_wait;
    done_at = cycle;
    env.apb.bus.put();
  endtask

  // The next access follows LINK_READY at once, so an answer left over from the lost link would
  // meet the next trial's OPEN.
  task wait_link_back(int losses, string what);
    bit [31:0] word;
    int waited = 0;
    while ((tb_link_pkg::link_losses[cluster] == losses || !tb_link_pkg::ready[cluster]) && waited++ < 4000)
      @(env.sys.cb);
    env.check(tb_link_pkg::ready[cluster] && tb_link_pkg::link_losses[cluster] == losses + 1,
              $sformatf("%s: link of cluster %0d not back once after its reset (%0d losses)", what, cluster,
                        tb_link_pkg::link_losses[cluster] - losses));
    waited = 0;
    do env.apb.read(REG_LINK_READY, word); while (!word[cluster] && waited++ < 200);
    env.check(word[cluster], $sformatf("%s: LINK_READY 0x%08h long after the link came back", what, word));
  endtask

  task calibrate();
    bit slverr;
    int waits;
    int losses;
    bit [31:0] word;
    longint unsigned write_at;
    longint unsigned done_at;
    longint unsigned released;
    longint unsigned cycles[$];
    link_chain_e commands[$];
    up_chain_t reply;
    longint unsigned replied;

    open_and_shift();
    env.apb.bus.get();
    @(env.apb.vif.cb);
    write_at = cycle + LEAD;
    update_write(write_at, slverr, waits, done_at);
    hub_chain(cycles, commands);
    replied = update_answer(reply);
    env.check(!slverr && commands.size() == 2 && commands[1] == LCH_UPDATE && replied != 0 && reply.marker_ok &&
              !reply.refused, $sformatf("undisturbed UPDATE: PSLVERR %0d, %0d chain commands, answer in %0d", slverr,
                                        commands.size(), replied));
    if (env.failures != 0) return;
    departure = int'(cycles[1] - write_at);
    answer = int'(replied - write_at);
    env.check(ports_loaded(), "undisturbed UPDATE did not load the repair ports");
    env.apb.read(REG_CHAIN_CTRL, word);
    env.check(!word[1] && !word[2], $sformatf("CHAIN_CTRL 0x%08h after the undisturbed UPDATE", word));

    // a reset released at a known edge
    losses = tb_link_pkg::link_losses[cluster];
    @(env.sys.cb);
    env.drive_reset(BLOCK_CLUSTER, cluster, 1'b0);
    repeat (RESET_CYCLES) @(env.sys.cb);
    released = cycle;
    env.drive_reset(BLOCK_CLUSTER, cluster, 1'b1);
    wait_link_back(losses, "the calibrating reset");
    hello_lag = int'(first_up(UP_HELLO, released) - released);
    env.check(first_up(UP_HELLO, released) != 0, "no UP_HELLO after the calibrating reset");
    env.check(ports_clear(), "the cluster reset did not clear the repair ports");
    env.apb.write(REG_ERROR, 32'h0);
  endtask

  task trial(int offset, output int achieved, output string outcome);
    bit slverr;
    bit loaded_seen = 0;
    bit finished = 0;
    bit [31:0] ctrl;
    bit [31:0] word;
    bit chain_before;
    bit chain_after;
    int waits;
    int losses;
    longint unsigned write_at;
    longint unsigned released;
    longint unsigned done_at;
    longint unsigned hello;
    longint unsigned ready_at;
    longint unsigned departed = 0;
    longint unsigned replied;
    longint unsigned cycles[$];
    link_chain_e commands[$];
    up_chain_t reply;
    string what = $sformatf("offset %0d", offset);

    clear_chain_error(what);
    open_and_shift();
    env.check(ports_clear(), $sformatf("%s: repair ports not clear before the UPDATE", what));
    env.apb.read(REG_LINK_STATUS + 16'(4 * cluster), word);
    chain_before = word[3];
    losses = tb_link_pkg::link_losses[cluster];

    // UPDATE write and reset, each at its own cycle
    env.apb.bus.get();
    @(env.apb.vif.cb);
    write_at = cycle + LEAD;
    released = write_at + longint'(departure + offset - hello_lag);
    fork
      begin
        fork
          update_write(write_at, slverr, waits, done_at);
          begin
            while (cycle < released - RESET_CYCLES) @(env.sys.cb);
            env.drive_reset(BLOCK_CLUSTER, cluster, 1'b0);
            repeat (RESET_CYCLES) @(env.sys.cb);
            env.drive_reset(BLOCK_CLUSTER, cluster, 1'b1);
          end
        join
        finished = 1;
      end
      while (!finished) begin
        @(env.sys.cb);
        if (ports_loaded()) loaded_seen = 1;
      end
    join
    wait_link_back(losses, what);

    // timing achieved
    hello = first_up(UP_HELLO, released);
    ready_at = tb_link_pkg::ready_since[cluster];
    achieved = int'(longint'(hello) - longint'(write_at) - longint'(departure));
    replied = update_answer(reply);
    hub_chain(cycles, commands);

    // chain commands on the hub's pins
    env.check(commands.size() != 0 && commands[0] == LCH_OPEN && cycles[0] < write_at,
              $sformatf("%s: the load did not begin with LCH_OPEN", what));
    for (int k = 1; k < commands.size(); k++) begin
      if (commands[k] == LCH_UPDATE && departed == 0 && cycles[k] >= write_at) departed = cycles[k];
      else
        env.fail($sformatf("%s: %s left the hub for cluster %0d in cycle %0d, no such command was asked for", what,
                           commands[k].name(), cluster, cycles[k]));
      if (cycles[k] >= hello + 4 && cycles[k] < ready_at + 4)
        env.fail($sformatf("%s: %s left the hub in cycle %0d, link down from UP_HELLO in %0d until UP_READY in %0d",
                           what, commands[k].name(), cycles[k], hello, ready_at));
      else if (cycles[k] >= hello + 4)
        env.fail($sformatf("%s: %s left the hub in cycle %0d, after the link was lost at UP_HELLO in %0d", what,
                           commands[k].name(), cycles[k], hello));
    end

    if (departed != 0 && departed > hello)
      after_hello = {after_hello, $sformatf(" %0d:%0d", achieved, departed - hello)};

    // outcome
    env.apb.read(REG_LINK_STATUS + 16'(4 * cluster), word);
    chain_after = word[3];
    env.apb.read(REG_CHAIN_CTRL, ctrl);
    env.apb.read(REG_ERROR, word);
    env.check(waits <= wait_limit, $sformatf("%s: UPDATE write took %0d wait states", what, waits));
    env.check(!ctrl[1], $sformatf("%s: CHAIN_CTRL 0x%08h, chain still open", what, ctrl));
    env.check(word[3:0] == ERR_LINK, $sformatf("%s: ERROR %0d, expected ERR_LINK from the restart", what, word[3:0]));
    env.check(ports_clear(), $sformatf("%s: repair ports not cleared by the reset", what));
    if (departed != 0 && replied != 0 && replied < hello) begin
      outcome = "update";
      env.check(!slverr && !ctrl[2] && reply.marker_ok && !reply.refused && loaded_seen,
                $sformatf("%s: UPDATE answered in %0d before UP_HELLO in %0d, but PSLVERR %0d, CHAIN_CTRL 0x%08h, marker_ok %0d, refused %0d, ports loaded %0d",
                          what, replied, hello, slverr, ctrl, reply.marker_ok, reply.refused, loaded_seen));
    end else if (departed != 0) begin
      outcome = "refused";
      env.check(slverr && ctrl[2], $sformatf("%s: LCH_UPDATE left in %0d, no answer before UP_HELLO in %0d, but PSLVERR %0d and CHAIN_CTRL 0x%08h, expected a refusal with error",
                                             what, departed, hello, slverr, ctrl));
    end else if (slverr) begin
      outcome = "refused";
    end else begin
      outcome = "no_chain";
      env.check(ctrl[2] && ready_at > hello && ready_at < done_at,
                $sformatf("%s: no LCH_UPDATE left and no PSLVERR, CHAIN_CTRL 0x%08h, link back in %0d, write done in %0d",
                          what, ctrl, ready_at, done_at));
    end

    // LINK_STATUS.chain_error follows the answer to an UPDATE the port took, refused ones included,
    // and CHAIN_CTRL.error reads 1 after a refusal only for such an UPDATE
    if (outcome == "update")
      env.check(!chain_after, $sformatf("%s: LINK_STATUS chain_error set after a finished UPDATE", what));
    else if (outcome == "refused")
      env.check(chain_after == (ctrl[2] ? 1'b1 : chain_before),
                $sformatf("%s: LINK_STATUS chain_error %0d after a refusal with CHAIN_CTRL.error %0d, %0d before it",
                          what, chain_after, ctrl[2], chain_before));
    $display("[%0d] %s: write at %0d, LCH_UPDATE %0d, answer %0d, UP_HELLO %0d, UP_READY %0d, PSLVERR %0d, %0d waits, CHAIN_CTRL 0x%08h, chain_error %0d to %0d: %s",
             cycle, what, write_at, departed, replied, hello, ready_at, slverr, waits, ctrl, chain_before, chain_after,
             outcome);
    env.apb.write(REG_ERROR, 32'h0);
  endtask
endclass

function automatic tb_test create_link_lost_test(string name);
  case (name)
    "fuse_commit_lost": begin
      test_fuse_commit_lost t = new();
      return t;
    end
    "chain_update_link_lost": begin
      test_chain_update_link_lost t = new();
      return t;
    end
    default: return null;
  endcase
endfunction
