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

// ABORT OF A GROUP LAUNCHED TO A CLUSTER ALREADY IN RESET
// The cluster is held in reset before START, so its DN_LAUNCH and DN_ABORT are both lost. The
// group's UP_DONE is owed from DN_ABORT, so the hub must take the link down LINK_TIMEOUT - 1
// cycles after DN_ABORT is on its pins, send DN_SYNC two cycles later, and end the aborted run.
class test_abort_held_bound extends test_link_timeout;
  virtual task body();
    int big = -1;
    longint unsigned held_from;
    longint unsigned written;
    longint unsigned sent = 0;
    longint unsigned sync = 0;
    int timeouts;
    bit done;
    bit [31:0] word;

    process::self().srandom(env.seed);
    void'($value$plusargs("hold=%d", hold_cycles));
    env.check(hold_cycles > 2 * LINK_TIMEOUT, "the reset must outlast two time-outs");
    pick_memories();
    for (int m = 0; m < N_MEMS; m++)
      if (big < 0 || env.entry_of(tb_env::number(held, m)).addr_bits > env.entry_of(big).addr_bits)
        big = tb_env::number(held, m);

    // launch into the held cluster, then ABORT
    standard_setup();
    env.enable_only('{big});
    hold(held_from);
    env.start(CTRL_ALL);
    do env.apb.read(REG_LINK_STATUS + 16'(4 * held), word); while (!word[1]);
    timeouts = tb_link_pkg::link_timeouts[held];
    written = cycle;
    env.abort();
    env.wait_done(LINK_TIMEOUT + 2000, done);
    env.check(done, "the aborted run did not end");
    env.check(cycle < held_from + longint'(hold_cycles), "the aborted run ended only after the reset");
    env.check(tb_link_pkg::link_timeouts[held] == timeouts + 1, $sformatf(
              "%0d time-outs, expected one", tb_link_pkg::link_timeouts[held] - timeouts));

    // DN_SYNC exactly LINK_TIMEOUT + 1 cycles after DN_ABORT at the hub's pins
    foreach (tb_link_pkg::aborts_at[held][k])
      if (sent == 0 && tb_link_pkg::aborts_at[held][k] >= written) sent = tb_link_pkg::aborts_at[held][k];
    foreach (tb_link_pkg::syncs_at[held][k])
      if (sync == 0 && sent != 0 && tb_link_pkg::syncs_at[held][k] > sent) sync = tb_link_pkg::syncs_at[held][k];
    $display("[%0d] DN_ABORT in cycle %0d, next DN_SYNC in cycle %0d", cycle, sent, sync);
    env.check(sent != 0, "no DN_ABORT after the ABORT write");
    env.check(sent != 0 && sync == sent + longint'(LINK_TIMEOUT) + 1, $sformatf(
              "DN_ABORT in cycle %0d, next DN_SYNC in cycle %0d, expected %0d", sent, sync,
              sent + longint'(LINK_TIMEOUT) + 1));

    // the group was lost with its link
    env.apb.read(REG_POWER, word);
    env.check(word[15:0] == 0, $sformatf("active power %0d after the run", word[15:0]));
    env.apb.read(REG_LINK_STATUS + 16'(4 * held), word);
    env.check(!word[1] && word[2] && word[7] && word[13:8] == 1, $sformatf(
              "LINK_STATUS[%0d] 0x%04h, expected fault, any_other and one finished lane, not running", held,
              word[15:0]));
    expect_error(ERR_LINK, "a group lost with its link after ABORT");
    release_held(held_from);

    // RUN AFTERWARDS
    env.apb.write(REG_ERROR, 32'h0);
    adopt_repairs();
    checked_run();
    expect_faults(32'(1) << held, "the run after the held reset");
  endtask
endclass

function automatic tb_test create_timeout_test(string name);
  case (name)
    "link_timeout": begin
      test_link_timeout t = new();
      return t;
    end
    "abort_held_bound": begin
      test_abort_held_bound t = new();
      return t;
    end
    default: return null;
  endcase
endfunction
