// LINK TEST HELPERS
class tb_link_test extends tb_test;
  int list[$];  // memories the runs of the test enable
  bit in_window;  // resets under way, so refusals are allowed

  // Small memories of every cluster, each with a random fault scenario.
  function void pick_memories(int max_addr_bits = 10);
    list.delete();
    for (int c = 0; c < N_CLUSTERS; c++)
      for (int m = 0; m < N_MEMS; m++)
        if (env.entry_of(tb_env::number(c, m)).addr_bits <= max_addr_bits) list.push_back(tb_env::number(c, m));
    foreach (list[k]) random_faults(list[k]);
  endfunction

  // The collars' repairs as read back over the chain become the start state of the next run.
  // Nothing here is committed, because no test of this file updates a chain before a run.
  task adopt_repairs();
    for (int c = 0; c < N_CLUSTERS; c++) begin
      repair_state_t seen[int];
      env.chain_read(c, seen);
      foreach (seen[num]) env.active[num] = state_clean(env.entry_of(num), seen[num]);
    end
  endtask

  task checked_run();
    standard_setup();
    env.enable_only(list);
    run_and_check(CTRL_ALL);
  endtask

  task expect_error(error_e code, string what);
    bit [31:0] word;
    env.apb.read(REG_ERROR, word);
    env.check(word[3:0] == code, $sformatf("ERROR %0d after %s, expected %0d", word[3:0], what, code));
    env.apb.write(REG_ERROR, 32'h0);
  endtask

  task expect_faults(bit [31:0] mask, string what);
    bit [31:0] word;
    env.apb.read(REG_LINK_FAULT, word);
    env.check(word == mask, $sformatf("LINK_FAULT 0x%08h after %s, expected 0x%08h", word, what, mask));
  endtask

  // A refusal is allowed only while a reset is under way or the link of that cluster is down.
  task read_in_flight(int cluster, int mem, output bit refused);
    bit [31:0] word;
    int losses = tb_link_pkg::link_losses[cluster];
    bit was_ready = tb_link_pkg::ready[cluster];
    bit window = in_window;
    env.apb.access(0, result_addr(cluster, mem), 32'h0, word, refused);
    if (refused && !window && !in_window && was_ready && tb_link_pkg::ready[cluster] &&
        losses == tb_link_pkg::link_losses[cluster])
      env.fail($sformatf("RESULT[%0d][%0d] refused while its link was ready", cluster, mem));
  endtask

  // APB read whose setup phase is in the cycle after the calling edge, for an access in the
  // first cycle after a reset ends. The agent's own gap would come too late.
  task read_now(bit [15:0] addr, output bit [31:0] data, output bit slverr, output int waits);
    virtual tb_apb_if vif = env.apb.vif;
    env.apb.bus.get();
    vif.psel <= 1'b1;
    vif.penable <= 1'b0;
    vif.pwrite <= 1'b0;
    vif.paddr <= addr;
    vif.pstrb <= 4'h0;
    @(vif.cb);
    vif.penable <= 1'b1;
    waits = 0;
    do begin
      @(vif.cb);
      waits++;
    end while (vif.cb.pready !== 1'b1 && waits < 2000);
    env.check(vif.cb.pready === 1'b1, $sformatf("no PREADY for the read of 0x%04h in the first cycle after a reset",
                                                addr));
    data = vif.cb.prdata;
    slverr = vif.cb.pslverr;
    waits--;
    vif.psel <= 1'b0;
    vif.penable <= 1'b0;
    env.apb.bus.put();
  endtask

  task wait_links(string what);
    bit [31:0] word;
    env.wait_ready();
    env.apb.read(REG_LINK_READY, word);
    env.check(word == 32'((64'd1 << N_CLUSTERS) - 1), $sformatf("LINK_READY 0x%08h after %s", word, what));
  endtask

  // First beat of a downstream message of one opcode, as the cluster takes it, at the falling
  // edge after it was taken, so a hook set there acts on the next beat.
  task wait_down_message(int cluster, down_op_e op, int max_cycles, output bit seen);
    int start = tb_link_pkg::down_log[cluster].size();
    seen = 0;
    repeat (max_cycles) begin
      @(negedge env.links.clk);
      for (int k = start; k < tb_link_pkg::down_log[cluster].size(); k++)
        if (tb_link_pkg::opcode_of(tb_link_pkg::down_log[cluster][k].beat) == int'(op)) begin
          seen = 1;
          return;
        end
      start = tb_link_pkg::down_log[cluster].size();
    end
  endtask

  // After an UP_HELLO on a ready link the hub sends nothing but DN_SYNC from the fourth cycle
  // after it until four cycles after the UP_READY that answers its latest DN_SYNC. Cycles of the
  // logs are taken back to the hub's ports.
  function void check_quiet_after_hello(int cluster, longint unsigned since, string what);
    int sd = env.stages_down(cluster);
    longint unsigned hello = 0;
    longint unsigned ready_at = 0;

    foreach (tb_link_pkg::up_log[cluster][k])
      if (hello == 0 && tb_link_pkg::up_log[cluster][k].cycle >= since &&
          tb_link_pkg::opcode_of(tb_link_pkg::up_log[cluster][k].beat) == int'(UP_HELLO))
        hello = tb_link_pkg::up_log[cluster][k].cycle;
    env.check(hello != 0, $sformatf("%s: no UP_HELLO from cluster %0d", what, cluster));
    if (hello == 0) return;

    foreach (tb_link_pkg::up_log[cluster][k]) begin
      int latest = -1;
      if (ready_at != 0 || tb_link_pkg::up_log[cluster][k].cycle <= hello ||
          tb_link_pkg::opcode_of(tb_link_pkg::up_log[cluster][k].beat) != int'(UP_READY))
        continue;
      foreach (tb_link_pkg::down_log[cluster][n])
        if (tb_link_pkg::down_log[cluster][n].cycle - longint'(sd) < tb_link_pkg::up_log[cluster][k].cycle &&
            tb_link_pkg::opcode_of(tb_link_pkg::down_log[cluster][n].beat) == int'(DN_SYNC))
          latest = int'(tb_link_pkg::down_log[cluster][n].beat.data[EPOCH_W-1:0]);
      if (latest == int'(tb_link_pkg::up_log[cluster][k].beat.data[EPOCH_W-1:0]))
        ready_at = tb_link_pkg::up_log[cluster][k].cycle;
    end
    env.check(ready_at != 0, $sformatf("%s: no UP_READY of cluster %0d answers the hub's latest DN_SYNC", what,
                                       cluster));
    if (ready_at == 0) return;

    foreach (tb_link_pkg::down_log[cluster][k]) begin
      longint unsigned sent = tb_link_pkg::down_log[cluster][k].cycle - longint'(sd);
      int op = tb_link_pkg::opcode_of(tb_link_pkg::down_log[cluster][k].beat);
      if (sent >= hello + 4 && sent < ready_at + 4 && op != int'(DN_SYNC))
        env.fail($sformatf("%s: opcode %0d sent to cluster %0d in cycle %0d, UP_HELLO in %0d, UP_READY in %0d", what,
                           op, cluster, sent, hello, ready_at));
    end
    foreach (tb_link_pkg::shift_log[cluster][k]) begin
      longint unsigned sent = tb_link_pkg::shift_log[cluster][k] - longint'(sd);
      if (sent >= hello + 4 && sent < ready_at + 4)
        env.fail($sformatf("%s: shift sent to cluster %0d in cycle %0d, UP_HELLO in %0d, UP_READY in %0d", what,
                           cluster, sent, hello, ready_at));
    end
    $display("[%0d] %s: cluster %0d UP_HELLO in cycle %0d, UP_READY in %0d", cycle, what, cluster, hello, ready_at);
  endfunction

  static function link_beat_t beat(bit first, int op, bit [LINK_DATA_W-1:0] data = '0);
    link_beat_t b;
    b.first = first;
    b.data = data;
    if (first) b.data[LINK_DATA_W-1-:LINK_OP_W] = LINK_OP_W'(op);
    return b;
  endfunction
endclass

// PER-BLOCK RESETS WITH TRAFFIC
// Each round puts a run or an open chain on the links, resets the whole chip block by block,
// the hub alone or one cluster alone, with delays of 0 to 6 cycles and pulses of 1 to 10, and
// reads in the first cycle after the reset. The links must come back without a fault that no
// cluster reset explains, and a run afterwards must match the model.
class test_link_resets extends tb_link_test;
  typedef enum {
    CHIP,
    HUB,
    CLUSTER
  } reset_kind_e;

  bit [31:0] fault_mask;

  virtual task body();
    int rounds = 6;
    void'($value$plusargs("rounds=%d", rounds));
    process::self().srandom(env.seed);
    pick_memories();
    for (int r = 0; r < rounds; r++) round(r);
  endtask

  task round(int r);
    reset_kind_e kind = reset_kind_e'(r % 3);
    bit chain_traffic = $urandom_range(3) == 0;
    int cluster = $urandom_range(N_CLUSTERS - 1);
    bit hub_first = r[1];
    bit first_read = kind != CLUSTER || $urandom_range(1);
    int hub_end = 0;
    int cluster_end = 0;
    bit [31:0] word;
    bit refused;
    int waits;
    bit done;
    longint unsigned round_start;
    int losses;

    $display("[%0d] round %0d: %s reset, cluster %0d, %s traffic", cycle, r, kind.name(), cluster,
             chain_traffic ? "chain" : "run");
    round_start = cycle;
    losses = tb_link_pkg::link_losses[cluster];

    // TRAFFIC
    if (chain_traffic) begin
      env.chain_command(cluster, 2);
    end else begin
      standard_setup();
      env.enable_only(list);
      env.start(CTRL_ALL);
      env.idle($urandom_range(50, 3000));
    end

    // RESETS
    in_window = 1;
    case (kind)
      CHIP: begin
        int hub_delay = hub_first ? 0 : $urandom_range(1, 6);
        int hub_length = $urandom_range(1, 10);
        env.pulse_reset(BLOCK_HUB, 0, hub_delay, hub_length);
        hub_end = hub_delay + hub_length;
        for (int c = 0; c < N_CLUSTERS; c++) begin
          int delay = hub_first ? $urandom_range(1, 6) : 0;
          env.pulse_reset(BLOCK_CLUSTER, c, delay, $urandom_range(1, 10));
          env.pulse_reset(BLOCK_DOWN_PIPE, c, $urandom_range(6), $urandom_range(1, 10));
          env.pulse_reset(BLOCK_UP_PIPE, c, $urandom_range(6), $urandom_range(1, 10));
        end
        env.active.delete();
        fault_mask = '0;
      end
      HUB: begin
        int hub_delay = $urandom_range(6);
        int hub_length = $urandom_range(1, 10);
        env.pulse_reset(BLOCK_HUB, 0, hub_delay, hub_length);
        hub_end = hub_delay + hub_length;
        fault_mask = '0;
      end
      default: begin
        int delay = $urandom_range(6);
        int length = $urandom_range(1, 10);
        env.pulse_reset(BLOCK_CLUSTER, cluster, delay, length);
        if ($urandom_range(1)) begin
          env.pulse_reset(BLOCK_DOWN_PIPE, cluster, $urandom_range(6), $urandom_range(1, 10));
          env.pulse_reset(BLOCK_UP_PIPE, cluster, $urandom_range(6), $urandom_range(1, 10));
        end
        cluster_end = delay + length;
        fault_mask[cluster] = 1'b1;
        if (!first_read) begin
          // a request waiting on the link when the cluster goes
          env.idle($urandom_range(delay + length));
          if (chain_traffic) begin
            bit [31:0] rdata;
            env.apb.access(1, REG_CHAIN_DATA, $urandom, rdata, refused);
          end else read_in_flight(cluster, $urandom_range(N_MEMS - 1), refused);
        end
      end
    endcase

    // FIRST ACCESS AFTER THE RESET
    if (first_read) begin
      repeat (kind == CLUSTER ? cluster_end : hub_end) @(env.sys.cb);
      read_now(result_addr(cluster, 0), word, refused, waits);
      env.check(refused, $sformatf("RESULT[%0d][0] read in the first cycle after a %s reset not refused", cluster,
                                   kind.name()));
    end
    env.idle(40);
    wait_links($sformatf("a %s reset", kind.name()));
    in_window = 0;
    if (kind == CLUSTER && tb_link_pkg::link_losses[cluster] != losses)
      check_quiet_after_hello(cluster, round_start, $sformatf("round %0d", r));

    // STATE AFTER THE RESET
    expect_faults(fault_mask, $sformatf("a %s reset", kind.name()));
    env.apb.read(REG_ERROR, word);
    env.check(word[3:0] == ERR_NONE || word[3:0] == ERR_LINK, $sformatf("ERROR %0d after a %s reset", word[3:0],
                                                                      kind.name()));
    if (kind == CLUSTER) env.check(word[3:0] == ERR_LINK, "no ERR_LINK after a cluster reset alone");
    env.apb.write(REG_ERROR, 32'h0);
    env.apb.read(REG_CHAIN_CTRL, word);
    env.check(!word[1] || (kind == CLUSTER && cluster != int'(word[12:8])),
              $sformatf("chain still open after a %s reset (CHAIN_CTRL 0x%08h)", kind.name(), word));
    if (word[1]) env.chain_command(int'(word[12:8]), 5);

    // A cluster reset alone lets the run go on without that cluster.
    env.apb.read(REG_STATUS, word);
    if (word[STATUS_BUSY]) env.wait_done(2_000_000, done);

    // RUN AFTERWARDS
    adopt_repairs();
    checked_run();
    expect_faults(fault_mask, "the run after the reset");
  endtask
endclass

// HUB RESET TWICE WHILE A GROUP RUNS
// The cluster keeps running its group through the first hub reset. The second one comes just
// after the first DN_SYNC of the new hub has left, so the cluster's answer to that DN_SYNC
// carries epoch 0 like the answer the hub now waits for. Only LINK_DRAIN keeps it out.
class test_link_double_hub_reset extends tb_link_test;
  virtual task body();
    int big = tb_env::number(N_CLUSTERS - 1, N_MEMS - 1);  // the largest memory, a long group
    bit [31:0] word;
    int ops_start;

    process::self().srandom(env.seed);
    standard_setup();
    list = '{big};
    env.enable_only(list);
    env.start(CTRL_ALL);
    while (srams[big].ops.size() == 0) @(env.sys.cb);
    env.idle($urandom_range(20, 400));

    // first hub reset, then a second as soon as the first DN_SYNC is out
    ops_start = srams[big].ops.size();
    env.drive_reset(BLOCK_HUB, 0, 1'b0);
    env.idle(1);
    env.drive_reset(BLOCK_HUB, 0, 1'b1);
    env.idle(2);
    while (!tb_link_pkg::sync_sent[N_CLUSTERS-1]) @(negedge env.links.clk);
    env.drive_reset(BLOCK_HUB, 0, 1'b0);
    @(negedge env.links.clk);
    env.drive_reset(BLOCK_HUB, 0, 1'b1);
    env.check(srams[big].ops.size() > ops_start + LINK_DRAIN / 2,
              "the group did not run on through the first hub reset, so the case was missed");

    env.idle(40);
    wait_links("two hub resets");
    expect_faults('0, "two hub resets while a group ran");
    env.apb.read(REG_ERROR, word);
    env.check(word[3:0] == ERR_NONE, $sformatf("ERROR %0d after two hub resets", word[3:0]));

    // the aborted group left no stale answer behind
    env.apb.read(result_addr(N_CLUSTERS - 1, N_MEMS - 1), word);
    env.check(tb_env::as_result(word).verdict inside {VERDICT_ABORTED, VERDICT_NOT_TESTED},
              $sformatf("memory %s reads %s after the hub resets", tb_scoreboard::mem_name(big),
                        tb_env::as_result(word).verdict.name()));
    pick_memories();
    adopt_repairs();
    checked_run();
    expect_faults('0, "the run after two hub resets");
  endtask
endclass

// LATEST ANSWER TO A DN_SYNC ACROSS A HUB RESET
// The new hub's first DN_SYNC is on link_dn_valid in the first cycle of a second hub reset of one
// cycle, the latest a DN_SYNC can leave before the drain starts again. The testbench removes the
// clusters' own answers during the drain and puts an UP_READY with that DN_SYNC's epoch on the
// hub's input as if a cluster had answered +answer cycles after the DN_SYNC reached it. The hub
// must drop it, refuse a RESULT read in the first cycle after the reset, and come up on the
// answer to its own DN_SYNC without a fault.
class test_link_late_ready extends tb_link_test;
  int answer_bound = 20;  // the specification's LINK_ANSWER
  int answer;

  virtual task body();
    int big = tb_env::number(N_CLUSTERS - 1, N_MEMS - 1);  // the largest memory, a long group
    int sync_due = LINK_DRAIN + 1;  // cycles from the end of a hub reset to its first DN_SYNC
    longint unsigned first_end;
    longint unsigned second_start;
    bit [31:0] word;
    bit refused;
    int waits;
    int ops_start;

    process::self().srandom(env.seed);
    answer = answer_bound;
    void'($value$plusargs("answer=%d", answer));
    if (answer > answer_bound)
      $display("[%0d] answer after %0d cycles, beyond the bound of %0d, so the hub may take it", cycle, answer,
               answer_bound);

    // a group runs through both resets until the first DN_SYNC aborts it
    standard_setup();
    list = '{big};
    env.enable_only(list);
    env.start(CTRL_ALL);
    while (srams[big].ops.size() == 0) @(env.sys.cb);
    env.idle($urandom_range(20, 400));
    ops_start = srams[big].ops.size();

    // FIRST HUB RESET
    @(negedge env.links.clk);
    env.drive_reset(BLOCK_HUB, 0, 1'b0);
    @(negedge env.links.clk);
    env.drive_reset(BLOCK_HUB, 0, 1'b1);
    @(posedge env.links.clk);
    first_end = cycle;

    // SECOND HUB RESET
    // Low in the cycle the first DN_SYNC is due, so that DN_SYNC still leaves and the drain
    // starts one cycle later.
    repeat (sync_due) @(negedge env.links.clk);
    env.drive_reset(BLOCK_HUB, 0, 1'b0);
    for (int c = 0; c < N_CLUSTERS; c++) env.links.up_drop[c] = 1'b1;
    fork
      late_answers(second_start);
      begin
        @(env.sys.cb);
        read_now(result_addr(N_CLUSTERS - 1, 0), word, refused, waits);
      end
    join
    env.check(second_start == first_end + longint'(sync_due), $sformatf(
              "second hub reset began in cycle %0d, %0d after the first ended, expected %0d", second_start,
              second_start - first_end, sync_due));
    env.check(srams[big].ops.size() > ops_start + LINK_DRAIN / 2,
              "the group did not run on through the first hub reset, so the case was missed");
    env.check(refused, "RESULT read in the first cycle after the second hub reset not refused");
    expect_error(ERR_LINK, "a RESULT read in the first cycle after a hub reset");

    // LINK AFTER THE RESETS
    env.idle(40);
    wait_links("a late answer across two hub resets");
    expect_faults('0, "a late answer across two hub resets");
    env.apb.read(REG_ERROR, word);
    env.check(word[3:0] == ERR_NONE, $sformatf("ERROR %0d after a late answer across two hub resets", word[3:0]));
    for (int c = 0; c < N_CLUSTERS; c++) check_session(c, second_start);

    // the aborted group left no stale answer behind
    env.apb.read(result_addr(N_CLUSTERS - 1, N_MEMS - 1), word);
    env.check(tb_env::as_result(word).verdict inside {VERDICT_ABORTED, VERDICT_NOT_TESTED},
              $sformatf("memory %s reads %s after the hub resets", tb_scoreboard::mem_name(big),
                        tb_env::as_result(word).verdict.name()));
    pick_memories();
    adopt_repairs();
    checked_run();
    expect_faults('0, "the run after a late answer");
  endtask

  // Called at the falling edge before the first cycle of the second reset. Upstream beats are
  // removed at the hub's input while the drain lasts, and the late UP_READY replaces whatever is
  // there in its own cycle.
  task late_answers(output longint unsigned reset_start);
    int inject_at[N_CLUSTERS];
    int last = LINK_DRAIN - 1;
    @(posedge env.links.clk);
    reset_start = cycle;
    for (int c = 0; c < N_CLUSTERS; c++) begin
      inject_at[c] = env.stages_down(c) + answer + env.stages_up(c);
      if (inject_at[c] > last) last = inject_at[c];
    end
    for (int i = 1; i <= last + 1; i++) begin
      @(negedge env.links.clk);
      if (i == 1) env.drive_reset(BLOCK_HUB, 0, 1'b1);
      for (int c = 0; c < N_CLUSTERS; c++) begin
        env.links.up_drop[c] = i <= LINK_DRAIN - 1;
        env.links.up_inject[c] = i == inject_at[c];
        if (i == inject_at[c]) env.links.up_beat[c] = beat(1, int'(UP_READY), sync_epoch(c, reset_start));
      end
    end
  endtask

  // Epoch of the DN_SYNC that left the hub in the first cycle of the second reset.
  function bit [LINK_DATA_W-1:0] sync_epoch(int cluster, longint unsigned sent);
    foreach (tb_link_pkg::down_log[cluster][k])
      if (tb_link_pkg::down_log[cluster][k].cycle == sent + longint'(env.stages_down(cluster)) &&
          tb_link_pkg::opcode_of(tb_link_pkg::down_log[cluster][k].beat) == int'(DN_SYNC))
        return LINK_DATA_W'(tb_link_pkg::down_log[cluster][k].beat.data[EPOCH_W-1:0]);
    env.fail($sformatf("cluster %0d: no DN_SYNC on link_dn_valid in cycle %0d, the first of the second hub reset",
                       cluster, sent));
    return '0;
  endfunction

  // Cycles of the logs are those at the hub's ports, less the stages on the way.
  task check_session(int cluster, longint unsigned reset_start);
    int sd = env.stages_down(cluster);
    int su = env.stages_up(cluster);
    longint unsigned reset_end = reset_start + 1;
    longint unsigned late = reset_start + longint'(sd + answer + su);
    longint unsigned sync_at = 0;
    longint unsigned ready_at = 0;
    bit late_seen = 0;
    bit program_seen = 0;

    foreach (tb_link_pkg::up_log[cluster][k])
      if (tb_link_pkg::up_log[cluster][k].cycle == late &&
          tb_link_pkg::opcode_of(tb_link_pkg::up_log[cluster][k].beat) == int'(UP_READY))
        late_seen = 1;
    env.check(late_seen, $sformatf("cluster %0d: the late UP_READY never reached the hub", cluster));

    foreach (tb_link_pkg::down_log[cluster][k])
      if (sync_at == 0 && tb_link_pkg::down_log[cluster][k].cycle >= reset_end + longint'(sd) &&
          tb_link_pkg::opcode_of(tb_link_pkg::down_log[cluster][k].beat) == int'(DN_SYNC))
        sync_at = tb_link_pkg::down_log[cluster][k].cycle - longint'(sd);
    env.check(sync_at == reset_end + longint'(LINK_DRAIN) + 1, $sformatf(
              "cluster %0d: first DN_SYNC after the second reset in cycle %0d, %0d after the reset ended", cluster,
              sync_at, sync_at - reset_end));

    foreach (tb_link_pkg::up_log[cluster][k])
      if (ready_at == 0 && tb_link_pkg::up_log[cluster][k].cycle > sync_at + longint'(sd + su) &&
          tb_link_pkg::opcode_of(tb_link_pkg::up_log[cluster][k].beat) == int'(UP_READY))
        ready_at = tb_link_pkg::up_log[cluster][k].cycle;
    env.check(ready_at != 0, $sformatf("cluster %0d: no answer to the hub's own DN_SYNC", cluster));
    if (ready_at == 0) return;
    env.check(ready_at - sync_at - longint'(sd + su) <= longint'(answer_bound), $sformatf(
              "cluster %0d answered its DN_SYNC after %0d cycles, more than %0d", cluster,
              ready_at - sync_at - longint'(sd + su), answer_bound));

    // nothing but DN_SYNC leaves the hub until four cycles after the answer to its own DN_SYNC
    foreach (tb_link_pkg::down_log[cluster][k]) begin
      longint unsigned sent = tb_link_pkg::down_log[cluster][k].cycle - longint'(sd);
      int op = tb_link_pkg::opcode_of(tb_link_pkg::down_log[cluster][k].beat);
      if (sent < reset_end) continue;
      if (sent < ready_at + 4)
        env.check(op == int'(DN_SYNC), $sformatf(
                  "cluster %0d: beat of opcode %0d left the hub in cycle %0d, its DN_SYNC was answered in %0d",
                  cluster, op, sent, ready_at));
      else program_seen = 1;
    end
    foreach (tb_link_pkg::shift_log[cluster][k]) begin
      longint unsigned sent = tb_link_pkg::shift_log[cluster][k] - longint'(sd);
      if (sent >= reset_end && sent < ready_at + 4)
        env.fail($sformatf("cluster %0d: chain shift left the hub in cycle %0d, its DN_SYNC was answered in %0d",
                           cluster, sent, ready_at));
    end
    env.check(program_seen, $sformatf("cluster %0d: no program sent after the link came up", cluster));
    $display("[%0d] cluster %0d: late UP_READY in cycle %0d, DN_SYNC in %0d, its answer in %0d (reset ended in %0d)",
             cycle, cluster, late, sync_at, ready_at, reset_end);
  endtask
endclass

// CLUSTER RESET WITH COMPARED READS IN FLIGHT
// Each round resets the last cluster while its collars compare reads, for 1 to 10 cycles. No
// collar may put a failing word on resp_o without a compared read of its own 2 + LATENCY
// cycles before, whatever its memory port holds after the reset.
class test_link_reset_compare extends tb_link_test;
  virtual task body();
    int cluster = N_CLUSTERS - 1;
    int read_fails = 0;
    bit done;

    process::self().srandom(env.seed);
    pick_memories();
    foreach (list[k]) void'(env.fault_map(list[k]).add_cell(STUCK1, 2, 1, 0));
    standard_setup();
    env.enable_only(list);

    for (int round = 0; round < 3; round++) begin
      int waited = 0;
      env.start(CTRL_ALL);
      while (!(cmd_now[cluster].op_valid && cmd_now[cluster].op_compare && !cmd_now[cluster].op_write) &&
             waited++ < 200_000)
        @(env.sys.cb);
      env.check(waited < 200_000, $sformatf("no compared read on cluster %0d", cluster));
      in_window = 1;
      env.pulse_reset(BLOCK_CLUSTER, cluster, $urandom_range(0, 3), $urandom_range(1, 10));
      env.wait_done(400_000, done);
      if (!done) return;
      wait_links("a cluster reset during compared reads");
      in_window = 0;
      expect_error(ERR_LINK, "a cluster reset during compared reads");
    end
    expect_faults(32'(1) << cluster, "cluster resets during compared reads");

    foreach (srams[num]) begin
      read_fails += srams[num].read_fails;
      if (srams[num].stray_fails != 0)
        env.fail($sformatf("memory %s: %0d failing words on resp_o without a compared read, the first in cycle %0d",
                           tb_scoreboard::mem_name(num), srams[num].stray_fails, srams[num].first_stray));
    end
    env.check(read_fails > 0, "no failing word on any resp_o");
    $display("[%0d] %0d failing words on resp_o, each after a compared read", cycle, read_fails);
    checked_run();
  endtask
endclass

// CHAIN WRITE ACROSS A CLUSTER RESET
// The shifts of a CHAIN_DATA write are lost in the reset cluster, so the write must end with a
// refusal once UP_HELLO arrives, never by waiting for bits that will not come.
class test_link_chain_reset extends tb_link_test;
  virtual task body();
    bit [31:0] rdata;
    bit refused;
    int cluster;

    process::self().srandom(env.seed);
    for (int k = 0; k < 4; k++) begin
      cluster = k % N_CLUSTERS;
      env.chain_command(cluster, 2);
      fork
        env.apb.access(1, REG_CHAIN_DATA, $urandom, rdata, refused);
        env.pulse_reset(BLOCK_CLUSTER, cluster, $urandom_range(2, 12), $urandom_range(1, 10));
      join
      env.check(refused, $sformatf("CHAIN_DATA write across a reset of cluster %0d not refused", cluster));
      env.idle(40);
      wait_links("a cluster reset during a chain write");
      expect_error(ERR_LINK, "a chain write across a cluster reset");
      env.apb.read(REG_CHAIN_CTRL, rdata);
      env.check(!rdata[1], $sformatf("chain of cluster %0d still open after its reset", cluster));
    end

    // the chain works again
    pick_memories();
    adopt_repairs();
    checked_run();
  endtask
endclass

// CHAIN LOADS WITH PAD SEGMENTS
// Random loads through both clusters, whose lengths plus the marker are not multiples of 32,
// and whose chains pass the one-bit pad of a memory with no spares.
class test_link_chain_pad extends tb_link_test;
  virtual task body();
    repair_state_t load[int];
    repair_state_t seen[int];
    bit [31:0] word;
    int pads = 0;

    process::self().srandom(env.seed);
    for (int c = 0; c < N_CLUSTERS; c++) begin
      int length = env.chain_length(c);
      $display("[%0d] cluster %0d chain length %0d, marker ends at %0d mod 32", cycle, c, length, (length + 16) % 32);
      env.check((length + 16) % 32 != 0, $sformatf("cluster %0d chain of %0d bits does not test an uneven load", c,
                                                   length));
      for (int m = 0; m < N_MEMS; m++) if (env.segment_length(tb_env::number(c, m)) == 1) pads++;
    end
    env.check(pads != 0, "no memory with a pad segment in this configuration");

    repeat (3) begin
      for (int c = 0; c < N_CLUSTERS; c++) begin
        load.delete();
        for (int m = 0; m < N_MEMS; m++) load[tb_env::number(c, m)] = random_state(tb_env::number(c, m));
        env.chain_load(c, load);
        env.apb.read(REG_CHAIN_CTRL, word);
        env.check(int'(word[27:16]) == env.chain_length(c), $sformatf("CHAIN_CTRL length %0d, expected %0d",
                                                                      word[27:16], env.chain_length(c)));
        for (int m = 0; m < N_MEMS; m++) begin
          int num = tb_env::number(c, m);
          env.check(env.port_state(num) == tb_env::spares_only(load[num]),
                    $sformatf("memory %s repair port%s after the load, loaded%s", tb_scoreboard::mem_name(num),
                              tb_env::state_text(env.port_state(num)), tb_env::state_text(load[num])));
        end
        env.chain_read(c, seen);
        foreach (load[num])
          env.check(tb_env::spares_only(seen[num]) == tb_env::spares_only(load[num]),
                    $sformatf("memory %s reads back%s, loaded%s", tb_scoreboard::mem_name(num),
                              tb_env::state_text(seen[num]), tb_env::state_text(load[num])));
      end
    end

    // committed spares from the last load in a run
    pick_memories();
    checked_run();
  endtask

  // Any enable and address pattern the segment can hold, spares beyond the type left off.
  function repair_state_t random_state(int num);
    type_entry_t e = env.entry_of(num);
    repair_state_t st = '0;
    int rows = row_count(e);
    for (int i = 0; i < int'(e.spare_rows); i++) begin
      st.row_en[i] = 1'($urandom);
      st.row_addr[i] = ROW_W'($urandom_range(rows - 1));
    end
    for (int j = 0; j < int'(e.spare_cols); j++) begin
      st.col_en[j] = 1'($urandom);
      st.col_bit[j] = BIT_W'($urandom_range(int'(e.width) - 1));
    end
    return st;
  endfunction
endclass

// PROGRAM COPY ACROSS A CLUSTER RESET
// A new program is written while one cluster is reset, so that cluster must get the whole
// program again once its link is up. The scoreboard's port check then proves both clusters run
// the hub's current program.
class test_link_program extends tb_link_test;
  virtual task body();
    tb_program next;
    int cluster;

    process::self().srandom(env.seed);
    pick_memories();
    checked_run();

    for (int k = 0; k < 3; k++) begin
      cluster = $urandom_range(N_CLUSTERS - 1);
      next = tb_program::random(env.seed + k);
      fork
        env.load_program(next);
        env.pulse_reset(BLOCK_CLUSTER, cluster, $urandom_range(0, 60), $urandom_range(1, 10));
      join
      env.idle(40);
      wait_links("a cluster reset during program writes");
      expect_error(ERR_LINK, "a cluster reset during program writes");
      env.set_budget(1000);
      env.enable_only(list);
      run_and_check(CTRL_ALL);
    end

    // a hub reset puts the program back to its reset value, then a fresh load
    env.pulse_reset(BLOCK_HUB, 0, 0, $urandom_range(1, 10));
    env.idle(12);
    env.idle(40);
    wait_links("a hub reset");
    adopt_repairs();
    env.load_program(tb_program::random(env.seed + 7));
    env.set_budget(1000);
    env.enable_only(list);
    run_and_check(CTRL_ALL);
  endtask
endclass

// LINK FAULTS
// Beats put on a ready link in place of idle cycles: an unknown opcode and a stray later beat in
// each direction, an UP_DONE with no launch outstanding, and an upstream message cut off after
// its first beat. Each must set the cluster's fault bit and record ERR_LINK, the link must
// stay up, and a run afterwards must match the model.
class test_link_faults extends tb_link_test;
  virtual task body();
    int cluster = N_CLUSTERS - 1;
    link_beat_t beats[$];
    bit [31:0] word;

    process::self().srandom(env.seed);
    pick_memories();
    for (int k = 0; k < 6; k++) begin
      bit up = k >= 2;
      beats.delete();
      case (k)
        0: beats.push_back(beat(1, 31));  // no such downstream opcode
        1: beats.push_back(beat(0, 0, 39'h5A5A5A5A5A));
        2: beats.push_back(beat(1, 30));  // no such upstream opcode
        3: beats.push_back(beat(0, 0, 39'h123456789));
        4: beats.push_back(beat(1, int'(UP_DONE)));
        default: beats.push_back(beat(1, int'(UP_DIAG)));  // five beats long, cut after one
      endcase
      env.inject_beats(up, cluster, beats);
      env.idle(20 + 2 * env.round_trip(cluster));
      env.check(tb_link_pkg::ready[cluster], $sformatf("link %0d went down after fault %0d", cluster, k));
      env.apb.read(REG_LINK_STATUS + 16'(4 * cluster), word);
      env.check(word[0] && word[2], $sformatf("LINK_STATUS[%0d] 0x%04h after fault %0d, expected ready and fault",
                                              cluster, word[15:0], k));
      expect_error(ERR_LINK, $sformatf("link fault %0d", k));
    end
    expect_faults(32'(1) << cluster, "the injected faults");
    checked_run();
  endtask
endclass

// LAUNCH CUT OFF
// The second beat of a DN_LAUNCH is removed, so the cluster drops the launch as cut off. The
// hub holds the group's power until an UP_DONE comes, so the run must still end.
class test_link_cut_launch extends tb_link_test;
  virtual task body();
    int cluster = N_CLUSTERS - 1;
    bit seen;
    bit done;
    bit [31:0] word;

    process::self().srandom(env.seed);
    pick_memories();
    standard_setup();
    env.enable_only(list);
    env.start(CTRL_ALL);
    wait_down_message(cluster, DN_LAUNCH, 200_000, seen);
    env.check(seen, "no DN_LAUNCH reached the cluster");
    env.links.down_drop[cluster] = 1'b1;
    @(negedge env.links.clk);
    env.links.down_drop[cluster] = 1'b0;

    env.wait_done(400_000, done);
    env.check(done, "run did not end after a cut-off DN_LAUNCH");
    expect_faults(32'(1) << cluster, "a cut-off DN_LAUNCH");
    env.apb.read(REG_POWER, word);
    env.check(word[15:0] == 0, $sformatf("active power %0d after the run", word[15:0]));
  endtask
endclass
