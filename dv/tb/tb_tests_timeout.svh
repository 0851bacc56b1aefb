// CLUSTER HELD IN RESET
// One cluster is kept in reset for several answer time-outs while APB reads its RESULT, writes
// a chain command to it and shifts into its open chain, and while it runs a group. Each access
// must end with PSLVERR and ERR_LINK once the hub gives up the answer, the other cluster must
// run on as the model predicts, and the link must come back when the reset ends.
class test_link_timeout extends tb_link_test;
  int held = N_CLUSTERS - 1;
  int other = 0;
  int hold_cycles = 3 * LINK_TIMEOUT;

  // Wait states of an access ended by the time-out, from the interface specification.
  localparam int RESULT_WAITS = LINK_TIMEOUT + 6;
  localparam int OPEN_WAITS = N_MEMS + LINK_TIMEOUT + 8;
  localparam int CHAIN_WAITS = LINK_TIMEOUT + 7;  // SHIFT, UPDATE and CLOSE

  virtual task body();
    process::self().srandom(env.seed);
    void'($value$plusargs("hold=%d", hold_cycles));
    env.check(hold_cycles > 2 * LINK_TIMEOUT, "the reset must outlast two time-outs");
    pick_memories();

    result_during_run();
    chain_open_held();
    for (int command = 3; command <= 5; command++) chain_write_held(command);
    group_held();

    // RUN AFTERWARDS
    env.apb.write(REG_ERROR, 32'h0);
    adopt_repairs();
    checked_run();
    expect_faults(32'(1) << held, "the run after the held resets");
  endtask

  // RESULT READ DURING A RUN OF THE OTHER CLUSTER
  task result_during_run();
    int others[$];
    bit done;
    bit refused;
    int waits;
    bit [31:0] word;
    longint unsigned held_from;

    foreach (list[k]) if (list[k] / MAX_MEMS == other) others.push_back(list[k]);
    hold(held_from);
    standard_setup();
    env.enable_only(others);
    predict_run(CTRL_ALL);
    fork
      env.run(CTRL_ALL, 1_000_000, done);
      begin
        env.idle(8);
        timed_access(0, result_addr(held, $urandom_range(N_MEMS - 1)), 0, refused, waits, word);
        check_ended("RESULT read", refused, waits, RESULT_WAITS);
        env.check(word == 0, $sformatf("refused RESULT read returned 0x%08h", word));
        after_timeout("a RESULT read");
        env.apb.read(REG_STATUS, word);
        env.check(word[STATUS_BUSY], "the run of the other cluster ended before the time-out, so the case was missed");
      end
    join
    env.check(done, "run of the other cluster did not end");
    if (done) begin
      foreach (others[k]) begin
        check_memory(others[k], CTRL_ALL, 0);
        env.active[others[k]] = model.outcome[other][others[k]%MAX_MEMS].final_state;
      end
      env.apb.read(REG_POWER, word);
      env.check(word[15:0] == 0, $sformatf("active power %0d after the run", word[15:0]));
    end
    expect_error(ERR_LINK, "a RESULT read of a cluster held in reset");
    release_held(held_from);

    // the link serves reads again, and the reset cleared the records
    env.apb.access(0, result_addr(held, 0), 0, word, refused);
    env.check(!refused && tb_env::as_result(word).verdict == VERDICT_NOT_TESTED,
              $sformatf("RESULT[%0d][0] after the reset: PSLVERR %0d, 0x%08h", held, refused, word));
    env.check_waits("RESULT read after the held reset", 14 + env.round_trip(held));
  endtask

  // OPEN_ALL TO A CLUSTER HELD IN RESET
  task chain_open_held();
    bit refused;
    int waits;
    bit [31:0] word;
    repair_state_t seen[int];
    longint unsigned held_from;

    hold(held_from);
    timed_access(1, REG_CHAIN_CTRL, 32'(held) << 8, refused, waits, word);
    check_ended("CHAIN_CTRL OPEN_ALL", refused, waits, OPEN_WAITS);
    after_timeout("a CHAIN_CTRL write");
    env.apb.read(REG_CHAIN_CTRL, word);
    env.check(!word[0] && !word[1] && int'(word[12:8]) == held,
              $sformatf("CHAIN_CTRL 0x%08h after a refused OPEN_ALL to cluster %0d", word, held));
    expect_error(ERR_LINK, "a CHAIN_CTRL write to a cluster held in reset");
    release_held(held_from);

    // the chain works again, with the wait states of a live link
    env.chain_read(held, seen);
  endtask

  // SHIFT, UPDATE OR CLOSE ON AN OPEN CHAIN WHOSE CLUSTER IS THEN HELD IN RESET
  task chain_write_held(int command);
    string what = command == 3 ? "CHAIN_DATA write" : command == 4 ? "CHAIN_CTRL UPDATE" : "CHAIN_CTRL CLOSE";
    bit refused;
    int waits;
    bit [31:0] word;
    longint unsigned held_from;

    env.chain_command(held, 2);
    env.apb.read(REG_CHAIN_CTRL, word);
    env.check(word[1], $sformatf("chain of cluster %0d not open before its reset", held));
    hold(held_from);
    if (command == 3) timed_access(1, REG_CHAIN_DATA, $urandom, refused, waits, word);
    else timed_access(1, REG_CHAIN_CTRL, 32'(command) | (32'(held) << 8), refused, waits, word);
    check_ended(what, refused, waits, CHAIN_WAITS);
    after_timeout(what);
    env.apb.read(REG_CHAIN_CTRL, word);
    env.check(!word[1], $sformatf("chain of cluster %0d still open after the time-out", held));
    expect_error(ERR_LINK, $sformatf("a %s to a cluster held in reset", what));
    release_held(held_from);
  endtask

  // GROUP LOST WITH ITS LINK
  // A RESULT read to the held cluster takes its link down, and its group must end with every lane
  // ABORTED while the cluster is still in reset, so the run ends and its power is released.
  task group_held();
    int big = -1;
    bit done;
    bit refused;
    int waits;
    bit [31:0] word;
    longint unsigned held_from;

    for (int m = 0; m < N_MEMS; m++)
      if (big < 0 || env.entry_of(tb_env::number(held, m)).addr_bits > env.entry_of(big).addr_bits)
        big = tb_env::number(held, m);
    standard_setup();
    env.enable_only('{big});
    env.start(CTRL_ALL);
    while (srams[big].ops.size() == 0) @(env.sys.cb);
    env.idle($urandom_range(20, 200));

    hold(held_from);
    timed_access(0, result_addr(held, 0), 0, refused, waits, word);
    check_ended("RESULT read with a group running", refused, waits, RESULT_WAITS);
    env.wait_done(4000, done);
    env.check(done, "the run did not end after the time-out took its group's link down");
    env.check(cycle < held_from + longint'(hold_cycles), "the run ended only after the held reset");
    env.apb.read(REG_POWER, word);
    env.check(word[15:0] == 0, $sformatf("active power %0d after the group was lost", word[15:0]));
    env.apb.read(REG_LINK_STATUS + 16'(4 * held), word);
    env.check(!word[0] && !word[1] && word[2] && word[7] && word[13:8] == 1, $sformatf(
              "LINK_STATUS[%0d] 0x%04h after the group was lost, expected fault, any_other and one finished lane",
              held, word[15:0]));
    expect_error(ERR_LINK, "a group lost with its link");
    release_held(held_from);
  endtask

  // HELPERS
  task hold(output longint unsigned from);
    in_window = 1;
    env.drive_reset(BLOCK_CLUSTER, held, 1'b0);
    from = cycle;
    env.idle(20);
  endtask

  // The reset ends hold_cycles after it began, and the link must then come back by itself.
  // DN_SYNC is repeated every LINK_RETRY + 1 cycles while the cluster stays silent.
  task release_held(longint unsigned from);
    int syncs = tb_link_pkg::syncs_sent[held];
    int timeouts = tb_link_pkg::link_timeouts[held];
    longint unsigned release_at = from + longint'(hold_cycles);
    longint unsigned counted_from = cycle;
    while (cycle < release_at) @(env.sys.cb);
    syncs = tb_link_pkg::syncs_sent[held] - syncs;
    env.check(syncs >= int'((release_at - counted_from) / (LINK_RETRY + 1)) - 1, $sformatf(
              "%0d DN_SYNC sent to cluster %0d in the last %0d cycles of its reset", syncs, held,
              release_at - counted_from));
    env.drive_reset(BLOCK_CLUSTER, held, 1'b1);
    env.idle(40);
    wait_links($sformatf("a reset of %0d cycles", hold_cycles));
    in_window = 0;
    env.check(tb_link_pkg::link_timeouts[held] == timeouts, "a time-out while the link came back");
    expect_error(ERR_NONE, "the end of a held reset");
  endtask

  // One access allowed to wait past the agent's hang limit.
  task timed_access(bit write, bit [15:0] addr, bit [31:0] data, output bit refused, output int waits,
                    output bit [31:0] rdata);
    int limit = env.apb.max_wait;
    int timeouts_seen = tb_link_pkg::link_timeouts[held];
    env.apb.max_wait = 2 * LINK_TIMEOUT;
    env.apb.access(write, addr, data, rdata, refused);
    waits = env.apb.last_wait;
    env.apb.max_wait = limit;
    env.check(tb_link_pkg::link_timeouts[held] == timeouts_seen + 1, $sformatf(
              "cluster %0d: %0d time-outs seen at the link during the access, expected one", held,
              tb_link_pkg::link_timeouts[held] - timeouts_seen));
  endtask

  function void check_ended(string what, bit refused, int waits, int expected);
    $display("[%0d] %s to cluster %0d held in reset: PSLVERR %0d after %0d wait states", cycle, what, held, refused,
             waits);
    env.check(refused, $sformatf("%s to a cluster held in reset not refused", what));
    env.check(waits == expected, $sformatf("%s ended by the time-out after %0d wait states, expected %0d", what, waits,
                                           expected));
  endfunction

  // Other registers are served at once, and the held cluster's requests are refused at once.
  task after_timeout(string what);
    bit [31:0] word;
    env.apb.read(REG_ID, word);
    env.check(word == 32'h544A0100 && env.apb.last_wait == 2,
              $sformatf("ID 0x%08h after %0d wait states after %s", word, env.apb.last_wait, what));
    env.apb.read(REG_LINK_READY, word);
    env.check(!word[held] && word[other], $sformatf("LINK_READY 0x%08h after the time-out of %s", word, what));
    env.apb.read(REG_LINK_FAULT, word);
    env.check(word[held], $sformatf("LINK_FAULT 0x%08h after the time-out of %s", word, what));
    env.apb.read(result_addr(held, 1), word, 1);
    env.check_waits("RESULT read of a cluster whose link timed out", 2);
    env.apb.read(result_addr(other, 0), word);
  endtask
endclass

// ABORT OF A GROUP ON A CLUSTER HELD IN RESET
// The group's UP_DONE is owed from DN_ABORT. With the cluster held in reset the hub takes the link
// down LINK_TIMEOUT - 1 cycles after DN_ABORT is on its pins, so the aborted run ends. This is run
// with the reset from after the launch and from before it, and once with a reset that ends
// before the time-out, where the UP_HELLO ends the group.
class test_abort_held extends test_link_timeout;
  virtual task body();
    process::self().srandom(env.seed);
    void'($value$plusargs("hold=%d", hold_cycles));
    env.check(hold_cycles > 2 * LINK_TIMEOUT, "the reset must outlast two time-outs");
    pick_memories();

    abort_held(0);
    abort_held(1);
    abort_short_reset();

    // RUN AFTERWARDS
    env.apb.write(REG_ERROR, 32'h0);
    adopt_repairs();
    checked_run();
    expect_faults(32'(1) << held, "the run after the held resets");
  endtask

  function int biggest();
    int big = -1;
    for (int m = 0; m < N_MEMS; m++)
      if (big < 0 || env.entry_of(tb_env::number(held, m)).addr_bits > env.entry_of(big).addr_bits)
        big = tb_env::number(held, m);
    return big;
  endfunction

  // Start a run of the held cluster's largest memory and return once its group is launched.
  task launch_big(bit held_first, output longint unsigned held_from);
    int big = biggest();
    bit [31:0] word;
    standard_setup();
    env.enable_only('{big});
    if (held_first) hold(held_from);
    env.start(CTRL_ALL);
    if (held_first) begin
      do env.apb.read(REG_LINK_STATUS + 16'(4 * held), word); while (!word[1]);
    end else begin
      while (srams[big].ops.size() == 0) @(env.sys.cb);
      env.idle($urandom_range(20, 200));
      hold(held_from);
    end
  endtask

  // DN_ABORT on the hub's pins after a given cycle.
  function longint unsigned abort_sent(longint unsigned since);
    foreach (tb_link_pkg::aborts_at[held][k]) if (tb_link_pkg::aborts_at[held][k] >= since)
      return tb_link_pkg::aborts_at[held][k];
    return 0;
  endfunction

  function longint unsigned sync_sent(longint unsigned since);
    foreach (tb_link_pkg::syncs_at[held][k]) if (tb_link_pkg::syncs_at[held][k] > since)
      return tb_link_pkg::syncs_at[held][k];
    return 0;
  endfunction

  task check_lost(string what);
    bit [31:0] word;
    env.apb.read(REG_POWER, word);
    env.check(word[15:0] == 0, $sformatf("%s: active power %0d after the run", what, word[15:0]));
    env.apb.read(REG_LINK_STATUS + 16'(4 * held), word);
    env.check(!word[1] && word[2] && word[7] && word[13:8] == 1, $sformatf(
              "%s: LINK_STATUS[%0d] 0x%04h, expected fault, any_other and one finished lane, not running", what,
              held, word[15:0]));
    expect_error(ERR_LINK, what);
  endtask

  task abort_held(bit held_first);
    string what = held_first ? "ABORT of a group launched to a cluster in reset" :
        "ABORT of a group whose cluster was then reset";
    longint unsigned held_from;
    longint unsigned written;
    longint unsigned sent;
    longint unsigned sync;
    int timeouts;
    bit done;

    launch_big(held_first, held_from);
    timeouts = tb_link_pkg::link_timeouts[held];
    written = cycle;
    env.abort();
    env.wait_done(LINK_TIMEOUT + 2000, done);
    env.check(done, $sformatf("%s: the run did not end", what));
    env.check(cycle < held_from + longint'(hold_cycles), $sformatf("%s: the run ended only after the reset", what));
    env.check(tb_link_pkg::link_timeouts[held] == timeouts + 1, $sformatf(
              "%s: %0d time-outs, expected one", what, tb_link_pkg::link_timeouts[held] - timeouts));

    sent = abort_sent(written);
    sync = sync_sent(sent);
    env.check(sent != 0, $sformatf("%s: no DN_ABORT after the write", what));
    env.check(sent != 0 && sync == sent + longint'(LINK_TIMEOUT) + 1, $sformatf(
              "%s: DN_ABORT in cycle %0d, next DN_SYNC in cycle %0d, expected %0d", what, sent, sync,
              sent + longint'(LINK_TIMEOUT) + 1));
    $display("[%0d] %s: DN_ABORT in cycle %0d, DN_SYNC in cycle %0d", cycle, what, sent, sync);
    check_lost(what);
    release_held(held_from);
  endtask

  task abort_short_reset();
    string what = "ABORT of a group whose cluster reset ended before the time-out";
    longint unsigned held_from;
    longint unsigned written;
    int timeouts;
    bit done;

    launch_big(0, held_from);
    timeouts = tb_link_pkg::link_timeouts[held];
    written = cycle;
    env.abort();
    env.idle($urandom_range(100, 2000));
    env.drive_reset(BLOCK_CLUSTER, held, 1'b1);
    env.wait_done(4000, done);
    env.check(done, $sformatf("%s: the run did not end", what));
    env.check(cycle < written + longint'(LINK_TIMEOUT), $sformatf("%s: the run ended only after a time-out", what));
    env.check(tb_link_pkg::link_timeouts[held] == timeouts, $sformatf("%s: a time-out was taken", what));
    check_lost(what);
    wait_links(what);
    in_window = 0;
    expect_error(ERR_NONE, what);
  endtask
endclass

function automatic tb_test create_timeout_test(string name);
  case (name)
    "link_timeout": begin
      test_link_timeout t = new();
      return t;
    end
    "abort_held": begin
      test_abort_held t = new();
      return t;
    end
    default: return null;
  endcase
endfunction
