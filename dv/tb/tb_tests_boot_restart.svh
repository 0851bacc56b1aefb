// LINK RESTART AFTER AN UPDATE DURING BOOT
// A cluster reset alone after the cluster's UPDATE answer, with the boot still running and the
// link ready again before the release. The image is one pass that names every spare of the
// chip, so the loaded merge differs from the empty registers that the reset leaves.
class tb_boot_restart_test extends tb_fuse_test;
  localparam int RESET_CYCLES = 3;
  localparam int SETTLE = 50;  // repair_done or a RELEASE write to the collars' busy flags
  localparam int LINK_WAIT = 2000;

  repair_state_t merged[int];
  longint unsigned done_at;  // cycle repair_done was seen high, 0 before

  // FUSE IMAGE
  function void every_spare(ref repair_state_t states[int]);
    states.delete();
    for (int c = 0; c < N_CLUSTERS; c++)
      for (int m = 0; m < N_MEMS; m++) begin
        int num = tb_env::number(c, m);
        type_entry_t e = env.entry_of(num);
        repair_state_t st = '0;
        for (int i = 0; i < int'(e.spare_rows); i++) begin
          st.row_en[i] = 1'b1;
          st.row_addr[i] = ROW_W'($urandom_range(row_count(e) - 1));
        end
        for (int j = 0; j < int'(e.spare_cols); j++) begin
          st.col_en[j] = 1'b1;
          st.col_bit[j] = BIT_W'($urandom_range(int'(e.width) - 1));
        end
        states[num] = st;
      end
  endfunction

  // With swap_cluster set, two records of that cluster that stand next to each other in the pass
  // change places. The merge takes the higher key first and drops the other in every load.
  function void write_image(int swap_cluster, output tj_fuse_record_t dropped);
    repair_state_t states[int];
    tj_fuse_record_t records[$];
    int pairs[$];
    dropped = '{default: 0};
    new_store();
    every_spare(states);
    store.records_of(states, records);
    if (swap_cluster >= 0) begin
      int k;
      for (int p = 0; p + 1 < records.size(); p++)
        if (records[p].cluster == swap_cluster && records[p+1].cluster == swap_cluster) pairs.push_back(p);
      if (pairs.size() == 0) begin
        env.fail($sformatf("no two neighbouring records of cluster %0d to swap", swap_cluster));
        return;
      end
      k = pairs[$urandom_range(pairs.size() - 1)];
      dropped = records[k];
      records[k] = records[k+1];
      records[k+1] = dropped;
    end
    if (store.append(records) < 0) env.fail($sformatf("a pass of %0d records does not fit", records.size()));
    preset(store.image);
    env.check(store.passes.size() == 1 && store.valid_passes() == 1 && store.valid_records() == records.size(),
              $sformatf("the image walks to %0d passes, %0d valid with %0d records, expected one with %0d",
                        store.passes.size(), store.valid_passes(), store.valid_records(), records.size()));
    store.merge(merged);
  endfunction

  // SWEEP
  // Every offset runs, so a failure at one does not hide the outcome of the others.
  virtual task trial(int offset);
  endtask

  task sweep(int offsets[$]);
    string text = "";
    stop_at_failure = 0;
    foreach (offsets[k]) begin
      int failures = env.failures;
      trial(offsets[k]);
      text = {text, $sformatf(" %0d:%0d", offsets[k], env.failures - failures)};
    end
    $display("[%0d] failed checks by reset offset:%s", cycle, text);
  endtask

  // BOOT
  // A chip reset with fresh logs, and a thread that notes the cycle repair_done rises.
  task start_boot();
    tb_fuse_pkg::clear_logs();
    tb_link_pkg::clear_logs();
    done_at = 0;
    reset_pulse();
    fork
      for (int k = 0; k < 4 * BOOT_LIMIT && done_at == 0; k++) begin
        @(env.sys.cb);
        if (env.sys.cb.repair_done === 1'b1) done_at = cycle;
      end
    join_none
  endtask

  task wait_boot_end(string when, output bit ok);
    longint unsigned stop = cycle + 4 * BOOT_LIMIT;
    while (done_at == 0 && cycle < stop) @(env.sys.cb);
    ok = done_at != 0;
    if (!ok) begin
      env.fail($sformatf("%s: repair_done not raised within %0d cycles of reset release", when, 4 * BOOT_LIMIT));
      return;
    end
    boot_cycles = int'(done_at - release_cycle);
    env.idle(SETTLE);
  endtask

  task wait_update_answer(int cluster, string when, output longint unsigned at, output up_chain_t reply);
    at = 0;
    for (int k = 0; k < 4 * BOOT_LIMIT && at == 0; k++) begin
      @(negedge env.links.clk);
      at = answer_at(cluster, LCH_UPDATE, reply);
    end
    if (at == 0) env.fail($sformatf("%s: no answer to LCH_UPDATE from cluster %0d", when, cluster));
  endtask

  task wait_link_back(int cluster, int losses, string when, output bit ok);
    int waited = 0;
    while ((tb_link_pkg::link_losses[cluster] == losses || !tb_link_pkg::ready[cluster]) && waited++ < LINK_WAIT)
      @(env.sys.cb);
    ok = tb_link_pkg::ready[cluster] && tb_link_pkg::link_losses[cluster] == losses + 1;
    if (!ok)
      env.fail($sformatf("%s: link of cluster %0d not back once after its reset (%0d losses)", when, cluster,
                         tb_link_pkg::link_losses[cluster] - losses));
  endtask

  task wait_all_links(string when);
    int waited = 0;
    while (!tb_link_pkg::all_ready(N_CLUSTERS) && waited++ < LINK_WAIT) @(env.sys.cb);
    env.check(tb_link_pkg::all_ready(N_CLUSTERS), $sformatf("%s: links not ready again", when));
  endtask

  // LINK LOGS
  // Chain commands on the hub's pins since the logs were cleared, by name in order.
  function string hub_chain_text(int cluster);
    tb_link_pkg::tb_message_t seen[$];
    string text = "";
    tb_link_pkg::messages(tb_link_pkg::hub_log[cluster], seen);
    foreach (seen[k])
      if (seen[k].op == int'(DN_CHAIN)) begin
        dn_chain_t command = dn_chain_t'(seen[k].payload[$bits(dn_chain_t)-1:0]);
        link_chain_e kind = command.cmd;
        text = {text, text == "" ? "" : " ", kind.name()};
      end
    return text;
  endfunction

  // Cycle of the first command of a kind on the hub's pins, 0 when none left.
  function longint unsigned hub_chain_at(int cluster, link_chain_e cmd);
    tb_link_pkg::tb_message_t seen[$];
    tb_link_pkg::messages(tb_link_pkg::hub_log[cluster], seen);
    foreach (seen[k])
      if (seen[k].op == int'(DN_CHAIN)) begin
        dn_chain_t command = dn_chain_t'(seen[k].payload[$bits(dn_chain_t)-1:0]);
        if (command.cmd == cmd) return seen[k].cycle;
      end
    return 0;
  endfunction

  function void hub_opcodes(int cluster, down_op_e op, longint unsigned from, ref longint unsigned cycles[$]);
    tb_link_pkg::tb_message_t seen[$];
    cycles.delete();
    tb_link_pkg::messages(tb_link_pkg::hub_log[cluster], seen);
    foreach (seen[k]) if (seen[k].op == int'(op) && seen[k].cycle >= from) cycles.push_back(seen[k].cycle);
  endfunction

  function void hub_releases(int cluster, longint unsigned from, ref longint unsigned cycles[$]);
    hub_opcodes(cluster, DN_RELEASE, from, cycles);
  endfunction

  // First answer to a command of a kind at the hub's input, 0 when none came.
  function longint unsigned answer_at(int cluster, link_chain_e cmd, output up_chain_t reply);
    tb_link_pkg::tb_message_t seen[$];
    reply = '0;
    tb_link_pkg::messages(tb_link_pkg::up_log[cluster], seen);
    foreach (seen[k])
      if (seen[k].op == int'(UP_CHAIN)) begin
        up_chain_t answer = up_chain_t'(seen[k].payload[$bits(up_chain_t)-1:0]);
        if (answer.cmd == cmd) begin
          reply = answer;
          return seen[k].cycle;
        end
      end
    return 0;
  endfunction

  function longint unsigned first_up(int cluster, up_op_e op, longint unsigned from);
    foreach (tb_link_pkg::up_log[cluster][k])
      if (tb_link_pkg::up_log[cluster][k].cycle >= from &&
          tb_link_pkg::opcode_of(tb_link_pkg::up_log[cluster][k].beat) == int'(op))
        return tb_link_pkg::up_log[cluster][k].cycle;
    return 0;
  endfunction

  function void check_commands(int cluster, string expected, string when);
    string seen = hub_chain_text(cluster);
    env.check(seen == expected, $sformatf("%s: chain commands to cluster %0d were \"%s\", expected \"%s\"", when,
                                          cluster, seen, expected));
  endfunction

  // OUTCOME
  task check_status(bit [31:0] chain_errors, error_e code, string when);
    bit [31:0] word;
    env.apb.read(REG_BOOT_STATUS, word);
    env.check(!word[0] && word[1] && !word[2] && word[3] == (chain_errors != 0) &&
              int'(word[6:4]) == store.passes.size() && int'(word[10:8]) == store.bad_passes() &&
              int'(word[31:16]) == store.applied_records(),
              $sformatf("%s: BOOT_STATUS 0x%08h, expected done, %0d passes, %0d bad, %0d records applied, chain error %0d",
                        when, word, store.passes.size(), store.bad_passes(), store.applied_records(),
                        chain_errors != 0));
    env.apb.read(REG_BOOT_CHAIN_ERR, word);
    env.check(word == chain_errors, $sformatf("%s: BOOT_CHAIN_ERR 0x%08h, expected 0x%08h", when, word, chain_errors));
    check_error(code, when);
  endtask

  function void check_busy(int cluster, bit busy, string when);
    for (int m = 0; m < N_MEMS; m++) begin
      int num = tb_env::number(cluster, m);
      env.check(func_vifs[num].busy === busy, $sformatf("%s: memory %s %s", when, tb_scoreboard::mem_name(num),
                                                        busy ? "released, expected busy" :
                                                               "busy, expected released"));
    end
  endfunction

  // Both clusters failed: no DN_RELEASE since the reset release, empty repair ports, busy
  // collars, and repair_done high all the same.
  task check_failed_boot(bit [31:0] faults, error_e code, string when);
    bit [31:0] word;
    longint unsigned cycles[$];
    repair_state_t none[int];
    check_status(32'(1 << N_CLUSTERS) - 1, code, when);
    env.apb.read(REG_LINK_FAULT, word);
    env.check(word == faults, $sformatf("%s: LINK_FAULT 0x%08h, expected 0x%08h", when, word, faults));
    env.check(env.sys.repair_done === 1'b1, $sformatf("%s: repair_done fell after the boot", when));
    for (int c = 0; c < N_CLUSTERS; c++) begin
      hub_releases(c, 0, cycles);
      if (cycles.size() != 0)
        env.fail($sformatf("%s: DN_RELEASE left the hub for cluster %0d in cycle %0d, the boot ended in cycle %0d",
                           when, c, cycles[0], done_at));
      check_busy(c, 1, when);
    end
    check_registers(none, when);
  endtask

  // End of a boot in which cluster 0 alone was reset near its end. The loss records ERR_LINK, and
  // a failed boot records ERR_CHAIN as it ends. When the link is lost in the loader's last busy
  // cycle the two can arrive together, and then ERR_CHAIN is kept.
  task check_restart_end(bit [31:0] chain_errors, longint unsigned hello, longint unsigned end_at, int releases_1,
                         string when);
    bit [31:0] word;
    repair_state_t loaded[int] = merged;
    env.check(hello != 0 && hello > end_at, $sformatf("%s: no UP_HELLO from cluster 0 after its reset", when));
    env.apb.read(REG_ERROR, word);
    if (chain_errors == 32'h1 && word[3:0] == ERR_CHAIN) check_status(chain_errors, ERR_CHAIN, when);
    else check_status(chain_errors & 32'h1, ERR_LINK, when);
    env.apb.read(REG_LINK_FAULT, word);
    env.check(word == 32'h1, $sformatf("%s: LINK_FAULT 0x%08h, expected 0x00000001", when, word));
    env.check(releases_1 == 1, $sformatf("%s: %0d DN_RELEASE to cluster 1", when, releases_1));
    check_commands(1, "LCH_OPEN_PACED LCH_UPDATE", when);
    check_busy(0, 1, when);
    check_busy(1, 0, when);
    for (int m = 0; m < N_MEMS; m++) loaded[tb_env::number(0, m)] = '0;
    check_registers(loaded, when);
  endtask

  // Software loads every chain with the merge over APB and writes RELEASE.
  task reload_and_release(string when);
    longint unsigned written;
    longint unsigned cycles[$];
    wait_all_links(when);
    restore_setup();
    for (int c = 0; c < N_CLUSTERS; c++) env.chain_load(c, merged);
    written = cycle;
    env.apb.write(REG_CTRL, CTRL_RELEASE);
    env.idle(SETTLE);
    for (int c = 0; c < N_CLUSTERS; c++) begin
      hub_releases(c, written, cycles);
      env.check(cycles.size() == 1, $sformatf("%s: %0d DN_RELEASE to cluster %0d after the RELEASE write", when,
                                              cycles.size(), c));
      check_busy(c, 0, when);
    end
    check_registers(merged, when, '{0});
    check_error(ERR_NONE, when);
  endtask
endclass

// CLUSTER RESET DURING A SECOND LOAD
// Cluster 1's pass has two neighbouring records swapped, so cluster 1 is closed after the first
// load, loaded again and fails, while cluster 0 is updated in the first load. A reference boot
// gives the cycles from cluster 0's UPDATE answer to the end of the boot, and cluster 0 is then
// reset alone at offsets across that gap, the last leaving room for the link to come back.
class test_boot_restart_second_load extends tb_boot_restart_test;
  localparam int MARGIN = 150;  // link restart and the ERROR check before the boot ends

  virtual task body();
    bit ok;
    tj_fuse_record_t dropped;
    int answer;
    int reopen;
    int last;
    int offsets[$];

    require_fuse(ok);
    if (!ok) return;
    process::self().srandom(env.seed);
    write_image(1, dropped);
    if (env.failures != 0) return;
    $display("[%0d] %0d records, chains of %0d and %0d bits, record %s follows its neighbour", cycle,
             store.valid_records(), env.chain_length(0), env.chain_length(1), tj_fuse_model::record_text(dropped));

    reference(answer, reopen);
    if (env.failures != 0) return;

    // offsets after the UPDATE answer: before and at the second load's OPEN, then across it
    last = boot_cycles - answer - MARGIN;
    offsets.push_back(1);
    if (reopen - answer + 2 > offsets[$]) offsets.push_back(reopen - answer + 2);
    if ((offsets[$] + last) / 2 > offsets[$]) offsets.push_back((offsets[$] + last) / 2);
    if (last > offsets[$]) offsets.push_back(last);
    sweep(offsets);
  endtask

  task reference(output int answer, output int reopen);
    bit ok;
    up_chain_t reply;
    longint unsigned at;
    longint unsigned cycles[$];
    repair_state_t loaded[int] = merged;

    start_boot();
    wait_boot_end("reference boot", ok);
    if (!ok) return;
    at = answer_at(0, LCH_UPDATE, reply);
    env.check(at != 0 && reply.marker_ok && !reply.refused,
              $sformatf("reference boot: cluster 0 UPDATE answered in cycle %0d, marker_ok %0d, refused %0d", at,
                        reply.marker_ok, reply.refused));
    answer = int'(at - release_cycle);
    reopen = int'(hub_chain_at(1, LCH_OPEN) - release_cycle);
    $display("[%0d] reference boot: cluster 0 UPDATE answer %0d cycles after reset release, second LCH_OPEN to cluster 1 at %0d, repair_done at %0d",
             cycle, answer, reopen, boot_cycles);
    check_commands(0, "LCH_OPEN_PACED LCH_UPDATE", "reference boot");
    check_commands(1, "LCH_OPEN_PACED LCH_CLOSE LCH_OPEN LCH_CLOSE", "reference boot");
    check_status(32'h2, ERR_CHAIN, "reference boot");
    for (int c = 0; c < N_CLUSTERS; c++) begin
      hub_releases(c, 0, cycles);
      env.check(cycles.size() == (c == 0), $sformatf("reference boot: %0d DN_RELEASE to cluster %0d", cycles.size(),
                                                     c));
    end
    check_busy(0, 0, "reference boot");
    check_busy(1, 1, "reference boot");
    for (int m = 0; m < N_MEMS; m++) loaded[tb_env::number(1, m)] = '0;
    check_registers(loaded, "reference boot");
  endtask

  virtual task trial(int offset);
    bit ok;
    up_chain_t reply;
    longint unsigned answered;
    longint unsigned reset_at;
    longint unsigned hello;
    longint unsigned ready_at;
    longint unsigned reopened;
    int losses;
    string when = $sformatf("reset %0d cycles after the UPDATE answer", offset);

    start_boot();
    losses = tb_link_pkg::link_losses[0];
    wait_update_answer(0, when, answered, reply);
    if (answered == 0) return;
    repeat (offset) @(env.sys.cb);
    reset_at = cycle;
    env.drive_reset(BLOCK_CLUSTER, 0, 1'b0);
    env.idle(RESET_CYCLES);
    env.drive_reset(BLOCK_CLUSTER, 0, 1'b1);
    wait_link_back(0, losses, when, ok);
    if (!ok) return;

    // the restart records ERR_LINK, cleared so the end of the boot shows its ERR_CHAIN
    check_error(ERR_LINK, {when, ", link back"});
    wait_boot_end(when, ok);
    if (!ok) return;

    // the reset fell inside the boot, with the link back before the release
    hello = first_up(0, UP_HELLO, reset_at);
    ready_at = tb_link_pkg::ready_since[0];
    reopened = hub_chain_at(1, LCH_OPEN);
    $display("[%0d] %s: answer %0d, reset %0d, UP_HELLO %0d, UP_READY %0d, second LCH_OPEN to cluster 1 %0d, repair_done %0d (cycles after reset release)",
             cycle, when, answered - release_cycle, reset_at - release_cycle, hello - release_cycle,
             ready_at - release_cycle, reopened - release_cycle, boot_cycles);
    if (!(reply.marker_ok && !reply.refused && hello > answered && ready_at > hello && ready_at + 1 < done_at)) begin
      env.fail($sformatf("%s: the reset missed its window: UPDATE answer %0d (marker_ok %0d), UP_HELLO %0d, UP_READY %0d, repair_done %0d",
                         when, answered, reply.marker_ok, hello, ready_at, done_at));
      return;
    end

    check_failed_boot(32'h1, ERR_CHAIN, when);
    check_commands(0, "LCH_OPEN_PACED LCH_UPDATE", when);
    check_commands(1, "LCH_OPEN_PACED LCH_CLOSE LCH_OPEN LCH_CLOSE", when);
    reload_and_release({when, ", reload"});
  endtask
endclass

// CLUSTER RESET WHILE AN UPDATE ANSWER IS OWED
// One pass in key order, so every chain is loaded once. Cluster 1 goes into reset before its last
// shifts and is held there, so its UPDATE answer is owed until its UP_HELLO. Cluster 0 is reset
// alone at offsets after its own UPDATE answer, and cluster 1's reset ends once cluster 0's link
// is back, so the release comes after that.
class test_boot_restart_answer_owed extends tb_boot_restart_test;
  localparam int LOST_SHIFTS = 4;  // of cluster 1, which its reset takes
  localparam int HOLD = 20;  // cycles from cluster 0's link back to the end of cluster 1's reset

  virtual task body();
    bit ok;
    tj_fuse_record_t dropped;
    int offsets[$] = '{1, 2, 5, 12, 40};

    require_fuse(ok);
    if (!ok) return;
    process::self().srandom(env.seed);
    write_image(-1, dropped);
    if (env.failures != 0) return;
    $display("[%0d] %0d records, chains of %0d and %0d bits", cycle, store.valid_records(), env.chain_length(0),
             env.chain_length(1));

    reference();
    if (env.failures != 0) return;
    sweep(offsets);
  endtask

  task reference();
    bit ok;
    up_chain_t reply;
    longint unsigned cycles[$];
    longint unsigned at[N_CLUSTERS];

    start_boot();
    wait_boot_end("reference boot", ok);
    if (!ok) return;
    for (int c = 0; c < N_CLUSTERS; c++) begin
      at[c] = answer_at(c, LCH_UPDATE, reply);
      env.check(at[c] != 0 && reply.marker_ok && !reply.refused,
                $sformatf("reference boot: cluster %0d UPDATE answered in cycle %0d, marker_ok %0d, refused %0d", c,
                          at[c], reply.marker_ok, reply.refused));
      check_commands(c, "LCH_OPEN_PACED LCH_UPDATE", "reference boot");
      hub_releases(c, 0, cycles);
      env.check(cycles.size() == 1, $sformatf("reference boot: %0d DN_RELEASE to cluster %0d", cycles.size(), c));
      check_busy(c, 0, "reference boot");
    end
    $display("[%0d] reference boot: UPDATE answers %0d and %0d cycles after reset release, repair_done at %0d", cycle,
             at[0] - release_cycle, at[1] - release_cycle, boot_cycles);
    check_status(32'h0, ERR_NONE, "reference boot");
    check_registers(merged, "reference boot");
  endtask

  virtual task trial(int offset);
    bit ok;
    up_chain_t reply;
    up_chain_t owed;
    longint unsigned held_at;
    longint unsigned answered;
    longint unsigned reset_at;
    longint unsigned freed_at;
    longint unsigned hello;
    longint unsigned ready_at;
    longint unsigned sent;
    longint unsigned owed_at;
    longint unsigned hello_held;
    int losses = tb_link_pkg::link_losses[0];
    int held_losses = tb_link_pkg::link_losses[1];
    int shifts = env.chain_length(1) + MARKER_W - LOST_SHIFTS;
    string when = $sformatf("reset %0d cycles after the UPDATE answer", offset);

    start_boot();

    // cluster 1 into reset a few shifts before the end of its load
    for (int k = 0; k < 4 * BOOT_LIMIT && tb_link_pkg::shift_log[1].size() < shifts; k++) @(negedge env.links.clk);
    if (tb_link_pkg::shift_log[1].size() < shifts) begin
      env.fail($sformatf("%s: %0d shifts reached cluster 1, expected %0d", when, tb_link_pkg::shift_log[1].size(),
                         shifts));
      return;
    end
    held_at = cycle;
    env.drive_reset(BLOCK_CLUSTER, 1, 1'b0);

    // cluster 0 reset after its answer
    wait_update_answer(0, when, answered, reply);
    if (answered == 0) return;
    repeat (offset) @(env.sys.cb);
    reset_at = cycle;
    env.drive_reset(BLOCK_CLUSTER, 0, 1'b0);
    env.idle(RESET_CYCLES);
    env.drive_reset(BLOCK_CLUSTER, 0, 1'b1);
    wait_link_back(0, losses, when, ok);
    if (!ok) return;
    check_error(ERR_LINK, {when, ", link back"});
    env.idle(HOLD);
    freed_at = cycle;
    env.drive_reset(BLOCK_CLUSTER, 1, 1'b1);
    wait_boot_end(when, ok);
    if (!ok) return;

    // cluster 1's UPDATE left before the reset of cluster 0 and stayed unanswered until its
    // UP_HELLO, which came after cluster 0's link was back
    hello = first_up(0, UP_HELLO, reset_at);
    ready_at = tb_link_pkg::ready_since[0];
    sent = hub_chain_at(1, LCH_UPDATE);
    owed_at = answer_at(1, LCH_UPDATE, owed);
    hello_held = first_up(1, UP_HELLO, freed_at);
    $display("[%0d] %s: cluster 1 held from %0d, its LCH_UPDATE %0d, cluster 0 answer %0d, reset %0d, UP_HELLO %0d, UP_READY %0d, cluster 1 freed %0d, its UP_HELLO %0d, repair_done %0d (cycles after reset release)",
             cycle, when, held_at - release_cycle, sent - release_cycle, answered - release_cycle,
             reset_at - release_cycle, hello - release_cycle, ready_at - release_cycle, freed_at - release_cycle,
             hello_held - release_cycle, boot_cycles);
    if (!(reply.marker_ok && !reply.refused && sent != 0 && sent <= reset_at && owed_at == 0 && hello > answered &&
          ready_at > hello && hello_held > ready_at && hello_held < done_at &&
          tb_link_pkg::link_losses[1] == held_losses + 1)) begin
      env.fail($sformatf({"%s: the resets missed their window: cluster 1 LCH_UPDATE %0d, answered %0d, cluster 0 answer %0d ",
                          "(marker_ok %0d), UP_HELLO %0d, UP_READY %0d, cluster 1 UP_HELLO %0d, repair_done %0d"}, when,
                         sent, owed_at, answered, reply.marker_ok, hello, ready_at, hello_held, done_at));
      return;
    end

    wait_all_links(when);
    check_failed_boot(32'h3, ERR_LINK, when);
    check_commands(0, "LCH_OPEN_PACED LCH_UPDATE", when);
    check_commands(1, "LCH_OPEN_PACED LCH_UPDATE", when);
    reload_and_release({when, ", reload"});
  endtask
endclass

// CLUSTER RESET AT THE END OF THE BOOT
// One pass in key order. Cluster 0 is reset alone with the end of its reset swept cycle by cycle
// across the end of a reference boot, so its UP_HELLO reaches the hub in the loader's last busy
// cycles and in the first cycles after them. Each offset must end one of two ways: DN_RELEASE
// with a clear BOOT_CHAIN_ERR bit, or its bit set with no DN_RELEASE. A later UP_HELLO can only
// keep the link ready longer, so once an offset is released every later one must be too.
// The sweep runs with resets of 3, 2 and 1 cycles. A reset must start after the cluster has sent
// its UPDATE answer, and with 3 cycles its UP_HELLO reaches the hub too late for the cycle in
// which the loader requests DN_RELEASE, so only the shorter resets reach that cycle.
class test_boot_restart_release_edge extends tb_boot_restart_test;
  localparam int FIRST = -12;  // reset end against the reference repair_done
  localparam int LAST = 6;

  int reference_done;  // cycles from reset release to repair_done
  int reset_cycles;
  string outcome[int][int];  // by reset length and offset

  virtual task body();
    bit ok;
    tj_fuse_record_t dropped;
    int offsets[$];
    int lengths[$] = '{RESET_CYCLES, 2, 1};

    require_fuse(ok);
    if (!ok) return;
    process::self().srandom(env.seed);
    write_image(-1, dropped);
    if (env.failures != 0) return;
    $display("[%0d] %0d records, chains of %0d and %0d bits", cycle, store.valid_records(), env.chain_length(0),
             env.chain_length(1));

    reference();
    if (env.failures != 0) return;
    for (int offset = FIRST; offset <= LAST; offset++) offsets.push_back(offset);
    foreach (lengths[n]) begin
      reset_cycles = lengths[n];
      sweep(offsets);
      check_outcomes(offsets);
    end
  endtask

  // Both outcomes, with a single change from failed to released.
  function void check_outcomes(int offsets[$]);
    int released = 0;
    int failed = 0;
    string text = "";
    string first_released = "";
    foreach (offsets[k]) begin
      string seen = outcome[reset_cycles].exists(offsets[k]) ? outcome[reset_cycles][offsets[k]] : "none";
      text = {text, $sformatf(" %0d:%s", offsets[k], seen)};
      if (seen == "released") begin
        released++;
        if (first_released == "") first_released = $sformatf("%0d", offsets[k]);
      end else if (seen == "failed") begin
        failed++;
        if (first_released != "")
          env.fail($sformatf("reset of %0d cycles ending at %0d failed the boot, but the earlier offset %s was released",
                             reset_cycles, offsets[k], first_released));
      end
    end
    $display("[%0d] outcome of a %0d-cycle reset by its end against the reference repair_done:%s", cycle,
             reset_cycles, text);
    env.check(released != 0 && failed != 0,
              $sformatf("the sweep of a %0d-cycle reset from %0d to %0d missed the end of the boot: %0d offsets released, %0d failed",
                        reset_cycles, offsets[0], offsets[$], released, failed));
  endfunction

  task reference();
    bit ok;
    up_chain_t reply;
    longint unsigned cycles[$];

    start_boot();
    wait_boot_end("reference boot", ok);
    if (!ok) return;
    reference_done = boot_cycles;
    for (int c = 0; c < N_CLUSTERS; c++) begin
      longint unsigned at = answer_at(c, LCH_UPDATE, reply);
      env.check(at != 0 && reply.marker_ok && !reply.refused,
                $sformatf("reference boot: cluster %0d UPDATE answered in cycle %0d, marker_ok %0d, refused %0d", c, at,
                          reply.marker_ok, reply.refused));
      check_commands(c, "LCH_OPEN_PACED LCH_UPDATE", "reference boot");
      hub_releases(c, 0, cycles);
      env.check(cycles.size() == 1, $sformatf("reference boot: %0d DN_RELEASE to cluster %0d", cycles.size(), c));
      if (c == 0 && cycles.size() != 0)
        $display("[%0d] reference boot: cluster 0 UPDATE answer %0d and DN_RELEASE %0d cycles after reset release, repair_done at %0d",
                 cycle, at - release_cycle, cycles[0] - release_cycle, boot_cycles);
      check_busy(c, 0, "reference boot");
    end
    check_status(32'h0, ERR_NONE, "reference boot");
    check_registers(merged, "reference boot");
  endtask

  virtual task trial(int offset);
    bit ok;
    bit [31:0] chain_errors;
    up_chain_t reply;
    longint unsigned cycles[$];
    longint unsigned other[$];
    longint unsigned start_at;
    longint unsigned end_at;
    longint unsigned hello;
    longint unsigned answered;
    int losses;
    string when = $sformatf("%0d-cycle reset ending at %0d", reset_cycles, offset);

    start_boot();
    losses = tb_link_pkg::link_losses[0];
    start_at = release_cycle + longint'(reference_done + offset - reset_cycles);
    while (cycle < start_at) @(env.sys.cb);
    env.drive_reset(BLOCK_CLUSTER, 0, 1'b0);
    env.idle(reset_cycles);
    env.drive_reset(BLOCK_CLUSTER, 0, 1'b1);
    end_at = cycle;
    wait_boot_end(when, ok);
    if (!ok) return;
    wait_link_back(0, losses, when, ok);
    if (!ok) return;

    hello = first_up(0, UP_HELLO, start_at);
    answered = answer_at(0, LCH_UPDATE, reply);
    hub_releases(0, 0, cycles);
    hub_releases(1, 0, other);
    env.apb.read(REG_BOOT_CHAIN_ERR, chain_errors);
    $display("[%0d] %s: cluster 0 UPDATE answer %0d, reset %0d to %0d, UP_HELLO %0d, DN_RELEASE %0d, repair_done %0d (cycles after reset release), BOOT_CHAIN_ERR 0x%08h",
             cycle, when, answered == 0 ? -1 : longint'(answered - release_cycle), start_at - release_cycle,
             end_at - release_cycle, hello == 0 ? -1 : longint'(hello - release_cycle),
             cycles.size() == 0 ? -1 : longint'(cycles[0] - release_cycle), boot_cycles, chain_errors);

    // released or failed, never neither and never both
    if (cycles.size() == 1 && chain_errors == 32'h0) outcome[reset_cycles][offset] = "released";
    else if (cycles.size() == 0 && chain_errors == 32'h1) outcome[reset_cycles][offset] = "failed";
    else begin
      outcome[reset_cycles][offset] = "wrong";
      env.fail($sformatf("%s: %0d DN_RELEASE to cluster 0 with BOOT_CHAIN_ERR 0x%08h, expected one with 0x0 or none with 0x1",
                         when, cycles.size(), chain_errors));
    end
    $display("[%0d] %s: cluster 0 %s", cycle, when, outcome[reset_cycles][offset]);

    check_restart_end(chain_errors, hello, end_at, other.size(), when);
  endtask
endclass

function automatic tb_test create_boot_restart_test(string name);
  case (name)
    "boot_restart_second_load": begin
      test_boot_restart_second_load t = new();
      return t;
    end
    "boot_restart_answer_owed": begin
      test_boot_restart_answer_owed t = new();
      return t;
    end
    "boot_restart_release_edge": begin
      test_boot_restart_release_edge t = new();
      return t;
    end
    default: return null;
  endcase
endfunction
