// REQUESTS THAT MEET

// Chain length of one cluster from the type table as the test holds it.
function automatic int table_length(type_entry_t types[TYPES], int cluster);
  int total = 0;
  for (int m = 0; m < N_MEMS; m++) begin
    type_entry_t e = types[type_of(cluster, m)];
    int line_bits = int'(e.addr_bits) - int'(e.col_bits) + int'(e.row_seg_bits);
    int length = int'(e.spare_rows) * (1 + line_bits) + int'(e.spare_cols) * 9;
    total += length == 0 ? 1 : length;
  end
  return total;
endfunction

// PROGRAM WITH AN APB CHAIN OPEN
// The PROGRAM write is refused with ERR_BUSY before any fuse read or pulse, and the open load
// goes on as if nothing had happened: its remaining words and its UPDATE land in the collars.
// A PROGRAM after the UPDATE is taken, and so is a RELEASE written during its pass.
class test_meet_program_open extends tb_fuse_test;
  localparam int WATCH_CYCLES = 2000;  // far past the first walk read of a started pass

  virtual task body();
    bit ok;
    int list[$];
    int candidates[$];
    int length;
    bit [31:0] word;
    bit [31:0] fuse_status;
    bit [31:0] error_address;
    bit [31:0] error_count;
    bit [31:0] status;
    bit in_stream[$];
    bit out_stream[$];
    longint unsigned from;
    tj_fuse_record_t records[$];
    repair_state_t load[int];
    repair_state_t captured[int];
    repair_state_t waiting[int];

    require_fuse(ok);
    if (!ok) return;
    wait_boot();
    new_store();
    standard_setup();
    set_pulse_width(20);
    process::self().srandom(env.seed);
    small_memories(list);
    env.enable_only(list);
    foreach (list[k]) random_faults(list[k]);
    run_and_check(CTRL_ALL);
    model.pass_records(records);
    if (records.size() == 0) begin
      env.fail("no repairs to program");
      return;
    end

    // load for cluster 0, drawn apart from the run's repairs
    spare_memories(list);
    foreach (list[k]) if (list[k] / MAX_MEMS == 0) candidates.push_back(list[k]);
    if (candidates.size() == 0) begin
      env.fail("cluster 0 has no memory with spares to load");
      return;
    end
    for (int tries = 0; tries < 200 && load.size() < 4; tries++) void'(add_spare(candidates, load));
    length = env.chain_length(0);
    env.encode_chain(0, load, in_stream);
    env.apb.write(REG_ERROR, 32'h0);
    env.apb.read(REG_FUSE_STATUS, fuse_status);
    env.apb.read(REG_FUSE_ERR_ADDR, error_address);
    env.apb.read(REG_FUSE_ERR_COUNT, error_count);

    // open load with its first word in
    env.chain_command(0, CHAIN_OPEN_ALL);
    env.apb.read(REG_CHAIN_CTRL, word);
    env.check(word[1] && !word[2] && int'(word[27:16]) == length,
              $sformatf("CHAIN_CTRL 0x%08h after OPEN_ALL, expected open with length %0d", word, length));
    shift_word(0, in_stream, out_stream);

    // refused PROGRAM
    from = cycle;
    env.apb.write(REG_FUSE_CTRL, 32'h1, 1'b1);
    env.apb.read(REG_FUSE_STATUS, word);
    env.check(word == fuse_status, $sformatf("FUSE_STATUS 0x%08h after the refused PROGRAM, expected 0x%08h", word,
                                             fuse_status));
    env.apb.read(REG_STATUS, status);
    env.check(!status[STATUS_FUSE_BUSY], $sformatf("STATUS 0x%08h shows fuse busy after the refused PROGRAM", status));
    check_error(ERR_BUSY, "after PROGRAM with an APB chain open");
    env.idle(WATCH_CYCLES);
    env.check(tb_fuse_pkg::reads_between(from, cycle) == 0 && tb_fuse_pkg::pulses_between(from, cycle) == 0,
              $sformatf("%0d fuse reads and %0d pulses after the refused PROGRAM", tb_fuse_pkg::reads_between(
                        from, cycle), tb_fuse_pkg::pulses_between(from, cycle)));
    env.apb.read(REG_FUSE_STATUS, word);
    env.check(word == fuse_status, $sformatf("FUSE_STATUS 0x%08h %0d cycles after the refused PROGRAM, expected 0x%08h",
                                             word, WATCH_CYCLES, fuse_status));
    env.apb.read(REG_FUSE_ERR_ADDR, word);
    env.check(word == error_address, $sformatf("FUSE_ERR_ADDR 0x%08h after the refused PROGRAM, expected 0x%08h", word,
                                               error_address));
    env.apb.read(REG_FUSE_ERR_COUNT, word);
    env.check(word == error_count, $sformatf("FUSE_ERR_COUNT 0x%08h after the refused PROGRAM, expected 0x%08h", word,
                                             error_count));
    env.apb.read(REG_CHAIN_CTRL, word);
    env.check(word[1] && !word[2] && !word[0] && word[12:8] == 0,
              $sformatf("CHAIN_CTRL 0x%08h after the refused PROGRAM, expected cluster 0 still open", word));

    // rest of the load and its UPDATE
    for (int k = 32; k < length; k += 32) shift_word(k, in_stream, out_stream);
    env.chain_command(0, CHAIN_UPDATE);
    env.check_waits("UPDATE after the refused PROGRAM", 23 + env.round_trip(0), env.chain_waits);
    env.apb.read(REG_CHAIN_CTRL, word);
    env.check(!word[1] && !word[2], $sformatf("CHAIN_CTRL 0x%08h after UPDATE, expected closed without error", word));
    check_error(ERR_NONE, "after UPDATE of the load");

    // captured contents, then the loaded spares at the repair ports
    env.decode_chain(0, out_stream, captured);
    for (int m = 0; m < N_MEMS; m++) begin
      int num = tb_env::number(0, m);
      env.check(captured[num] == tb_env::spares_only(env.active_of(num)),
                $sformatf("memory %s captured%s, expected%s", tb_scoreboard::mem_name(num),
                          tb_env::state_text(captured[num]), tb_env::state_text(env.active_of(num))));
    end
    for (int m = 0; m < N_MEMS; m++) begin
      int num = tb_env::number(0, m);
      repair_state_t st = load.exists(num) ? load[num] : '0;
      st.row_committed = st.row_en;
      st.col_committed = st.col_en;
      env.active[num] = state_clean(env.entry_of(num), st);
    end
    check_ports("after UPDATE of the load");

    // PROGRAM with the chain closed, RELEASE during the pass
    foreach (env.active[num]) waiting[num] = state_new_only(env.active[num]);
    store.records_of(waiting, records);
    fork
      program_expecting_success(records, "PROGRAM after the load");
      release_during_pass();
    join
    commit_all();
    check_ports("after the pass");
  endtask

  function void check_ports(string when);
    for (int c = 0; c < N_CLUSTERS; c++)
      for (int m = 0; m < N_MEMS; m++) begin
        int num = tb_env::number(c, m);
        env.check(env.port_state(num) == tb_env::spares_only(env.active_of(num)),
                  $sformatf("%s: memory %s repair port%s, expected%s", when, tb_scoreboard::mem_name(num),
                            tb_env::state_text(env.port_state(num)), tb_env::state_text(env.active_of(num))));
      end
  endfunction

  task release_during_pass();
    bit [31:0] word;
    int polls = 0;
    do begin
      env.apb.read(REG_STATUS, word);
      polls++;
    end while (!word[STATUS_FUSE_BUSY] && polls < 200);
    env.check(word[STATUS_FUSE_BUSY], "the pass never showed fuse busy");
    env.apb.write(REG_CTRL, CTRL_RELEASE);
    env.apb.read(REG_STATUS, word);
    env.check(word[STATUS_FUSE_BUSY] && word[STATUS_REPAIR_DONE],
              $sformatf("STATUS 0x%08h after RELEASE, expected fuse busy and repair_done", word));
  endtask

  // The CHAIN_DATA write of bits k to k+31 and the out-stream bits it returns.
  task shift_word(int k, bit in_stream[$], ref bit out_stream[$]);
    bit [31:0] data = '0;
    bit [31:0] word;
    int length = in_stream.size();
    for (int b = 0; b < 32 && k + b < length; b++) data[b] = in_stream[k+b];
    env.chain_command(0, -1, data);
    env.check_waits($sformatf("chain shift at bit %0d", k), 2 * (length - k < 32 ? length - k : 32) + 10 +
                    env.round_trip(0), env.chain_waits);
    env.apb.read(REG_CHAIN_DATA, word);
    for (int b = 0; b < 32 && k + b < length; b++) out_stream.push_back(word[b]);
  endtask
endclass

// TYPE TABLE WRITE WITH A CHAIN OPEN
// The write is taken. CHAIN_CTRL.length follows the table, and the open load keeps the
// length of its OPEN, so an UPDATE with every data bit zero still finds its marker.
class test_meet_table_open extends tb_link_test;
  virtual task body();
    int cluster = 0;
    int t = type_of(cluster, 0);
    type_entry_t original = env.types[t];
    type_entry_t changed = original;
    type_entry_t table_now[TYPES];
    int old_length;
    int new_length;
    bit [31:0] word;

    process::self().srandom(env.seed);
    pick_memories();
    table_now = env.types;
    old_length = table_length(table_now, cluster);
    changed.spare_cols = original.spare_cols < 2 ? original.spare_cols + 2'd1 : original.spare_cols - 2'd1;
    table_now[t] = changed;
    new_length = table_length(table_now, cluster);

    env.chain_command(cluster, CHAIN_OPEN);
    env.write_type(t, changed);
    env.idle(2 * N_MEMS + 4);
    env.apb.read(REG_CHAIN_CTRL, word);
    env.check(word[1] && int'(word[27:16]) == new_length,
              $sformatf("CHAIN_CTRL 0x%08h after the table write, expected open with length %0d (was %0d)", word,
                        new_length, old_length));

    env.chain_command(cluster, CHAIN_UPDATE);
    env.apb.read(REG_CHAIN_CTRL, word);
    env.check(!word[1] && !word[2], $sformatf("CHAIN_CTRL 0x%08h after UPDATE, expected closed without error", word));
    expect_error(ERR_NONE, "UPDATE of a load opened before a table write");
    for (int m = 0; m < N_MEMS; m++) begin
      int num = tb_env::number(cluster, m);
      env.active[num] = '0;
      env.check(env.port_state(num) == '0, $sformatf("memory %s repair port%s after a load of zeros",
                                                     tb_scoreboard::mem_name(num),
                                                     tb_env::state_text(env.port_state(num))));
    end

    env.write_type(t, original);
    env.idle(2 * N_MEMS + 4);
    env.apb.read(REG_CHAIN_CTRL, word);
    env.check(int'(word[27:16]) == old_length, $sformatf("CHAIN_CTRL 0x%08h after the table was restored, expected length %0d",
                                                         word, old_length));
    checked_run();
  endtask
endclass

// CHAINS OF TWO CLUSTERS OPEN
// An OPEN of one cluster leaves another cluster's load open, and START stays refused until
// every open load is closed.
class test_meet_two_chains extends tb_link_test;
  virtual task body();
    bit [31:0] word;

    process::self().srandom(env.seed);
    pick_memories();
    standard_setup();
    env.enable_only(list);

    env.chain_command(0, CHAIN_OPEN);
    env.chain_command(1, CHAIN_OPEN);
    env.apb.read(REG_CHAIN_CTRL, word);
    env.check(word[1] && word[12:8] == 1, $sformatf("CHAIN_CTRL 0x%08h, expected cluster 1 open", word));
    env.apb.write(REG_CTRL, CTRL_START | CTRL_ALL, 1);
    expect_error(ERR_BUSY, "START with two chains open");

    env.chain_command(1, CHAIN_CLOSE);
    env.apb.write(REG_CTRL, CTRL_START | CTRL_ALL, 1);
    expect_error(ERR_BUSY, "START with the chain of cluster 0 still open");

    // cluster 0 kept its load, so an UPDATE with every data bit zero passes
    env.chain_command(0, CHAIN_UPDATE);
    env.apb.read(REG_CHAIN_CTRL, word);
    env.check(!word[1] && !word[2] && word[12:8] == 0,
              $sformatf("CHAIN_CTRL 0x%08h after UPDATE of cluster 0, expected closed without error", word));
    expect_error(ERR_NONE, "UPDATE of cluster 0 after cluster 1 was opened and closed");
    for (int m = 0; m < N_MEMS; m++) env.active[tb_env::number(0, m)] = '0;
    checked_run();
  endtask
endclass

// RESULT READ WHILE A CLUSTER IS HELD IN RESET
// The hub does not see the reset until UP_HELLO, so the read waits for the whole reset and
// then ends refused.
class test_meet_held_reset extends tb_link_test;
  virtual task body();
    int cluster = N_CLUSTERS - 1;
    int hold = 400;
    bit [31:0] word;
    bit refused;
    longint unsigned released;
    longint unsigned ended;

    process::self().srandom(env.seed);
    pick_memories();
    in_window = 1;
    env.pulse_reset(BLOCK_CLUSTER, cluster, 0, hold);
    released = cycle + hold;
    env.idle(20);
    env.apb.access(0, result_addr(cluster, 0), 32'h0, word, refused);
    ended = cycle;
    $display("[%0d] RESULT read during the reset of cluster %0d ended %0d cycles after the reset", cycle, cluster,
             ended - released);
    env.check(refused && word == 0, $sformatf("RESULT[%0d][0] read during the reset: PSLVERR %0d, data 0x%08h",
                                              cluster, refused, word));
    env.check(ended > released + 1 + env.stages_up(cluster) && ended < released + 64,
              $sformatf("RESULT read ended in cycle %0d, the reset ended in %0d", ended, released));

    env.idle(40);
    wait_links("a long cluster reset");
    in_window = 0;
    expect_error(ERR_LINK, "a RESULT read during a long cluster reset");
    expect_faults(32'(1) << cluster, "a long cluster reset");
    adopt_repairs();
    checked_run();
  endtask
endclass

// START WITH A CHAIN OPENED OVER REGACC
// A chain opened by the TAP refuses START from either requester, like one opened over APB.
class test_meet_regacc_chain extends tb_tap_test;
  virtual task body();
    int list[$];
    bit [31:0] word;

    process::self().srandom(env.seed);
    open_tap();
    standard_setup();
    short_list(list);
    env.enable_only(list);

    jtag.write(REG_CHAIN_CTRL, 32'(CHAIN_OPEN));
    wait_chain_idle();
    apb_expect(REG_CHAIN_CTRL, 32'h2 | 32'(table_length(env.types, 0)) << 16, "CHAIN_CTRL after an OPEN over REGACC");
    env.apb.write(REG_CTRL, CTRL_START | CTRL_ARRAY, 1);
    jtag.write(REG_CTRL, CTRL_START | CTRL_ARRAY, 1);
    env.apb.read(REG_ERROR, word);
    env.check(word[3:0] == ERR_BUSY, $sformatf("ERROR %0d after START with a chain opened over REGACC", word[3:0]));
    env.apb.write(REG_ERROR, 32'h0);
    env.apb.read(REG_STATUS, word);
    env.check(!word[STATUS_BUSY], "a run started with a chain open");

    jtag.write(REG_CHAIN_CTRL, 32'(CHAIN_CLOSE));
    wait_chain_idle();
    run_and_check(CTRL_ARRAY);
    close_tap();
  endtask

  task wait_chain_idle();
    bit [31:0] word;
    int polls = 0;
    do begin
      env.apb.read(REG_CHAIN_CTRL, word);
      polls++;
    end while (word[0] && polls < 500);
    env.check(!word[0], "chain still busy");
  endtask
endclass

// OPEN OF A CLUSTER THAT RUNS A GROUP
// A DN_LAUNCH put on the link starts a group that the hub never launched, so the cluster
// refuses the OPEN that meets it. The refused OPEN leaves no load open: CHAIN_DATA shifts
// nothing, and START is taken once the stray group is done.
class test_meet_open_group extends tb_link_test;
  virtual task body();
    int cluster = N_CLUSTERS - 1;
    int num = -1;
    int index[$];
    dn_launch_t launch = '0;
    bit [LINK_PAYLOAD_W-1:0] payload = '0;
    link_beat_t beats[$];
    tb_message_t seen[$];
    up_chain_t answer = '0;
    bit answered = 0;
    bit done = 0;
    bit slverr;
    bit [31:0] word;
    int waited = 0;
    int length = table_length(env.types, cluster);

    process::self().srandom(env.seed);
    pick_memories();

    // The stray group runs on the largest memory of the cluster, without faults, so it lasts
    // longest and repairs nothing.
    for (int m = 0; m < N_MEMS; m++)
      if (num < 0 || env.entry_of(tb_env::number(cluster, m)).addr_bits > env.entry_of(num).addr_bits)
        num = tb_env::number(cluster, m);
    index = list.find_first_index(x) with (x == num);
    if (index.size() != 0) list.delete(index[0]);
    env.fault_map(num).clear();
    standard_setup();
    env.idle(200);

    // stray launch
    launch.entry = env.entry_of(num);
    launch.phases.array = 1'b1;
    launch.lane_valid = 4'b0001;
    launch.lane_mem[0] = MEM_IDX_W'(num % MAX_MEMS);
    payload[$bits(dn_launch_t)-1:0] = launch;
    beats.push_back(beat(1, int'(DN_LAUNCH), LINK_DATA_W'(payload[LINK_HEAD_W-1:0])));
    beats.push_back(beat(0, 0, payload[LINK_HEAD_W+:LINK_BODY_W]));
    tb_link_pkg::clear_logs();
    env.inject_beats(0, cluster, beats);
    while (cmd_now[cluster].lane_valid == '0 && waited++ < 1000) @(env.sys.cb);
    env.check(cmd_now[cluster].lane_valid != '0, $sformatf("no group started on cluster %0d", cluster));

    // OPEN while the group runs
    env.apb.write_status(REG_CHAIN_CTRL, 32'(CHAIN_OPEN) | (32'(cluster) << 8), slverr);
    env.check(!slverr, "OPEN of a cluster running a group ended with PSLVERR");
    messages(up_log[cluster], seen);
    foreach (seen[k]) begin
      env.check(seen[k].op != int'(UP_DONE), "the stray group ended before the OPEN was answered");
      if (seen[k].op == int'(UP_CHAIN)) begin
        answer = up_chain_t'(seen[k].payload[$bits(up_chain_t)-1:0]);
        answered = 1;
      end
    end
    env.check(answered && answer.refused && answer.cmd == LCH_OPEN,
              $sformatf("cluster %0d answered the OPEN with UP_CHAIN %0d, refused %0d, command %0d", cluster,
                        answered, answer.refused, answer.cmd));
    env.apb.read(REG_CHAIN_CTRL, word);
    env.check(word[2:0] == 3'b100 && word[12:8] == 5'(cluster),
              $sformatf("CHAIN_CTRL 0x%08h after a refused OPEN, expected cluster %0d not busy, not open, error",
                        word, cluster));
    expect_error(ERR_CHAIN, "an OPEN refused by a running group");
    env.apb.write(REG_CHAIN_DATA, 32'hFFFF_FFFF);
    env.check_waits("CHAIN_DATA write after a refused OPEN", 5);
    env.apb.read(REG_CHAIN_DATA, word);
    env.check(word == 0, $sformatf("CHAIN_DATA 0x%08h after a write with no load open", word));

    // the stray group ends with an UP_DONE that the hub did not wait for
    waited = 0;
    while (!done && waited < 400_000) begin
      env.idle(100);
      waited += 100;
      messages(up_log[cluster], seen);
      foreach (seen[k]) if (seen[k].op == int'(UP_DONE)) done = 1;
    end
    env.check(done, "no UP_DONE for the stray launch");
    env.idle(20);
    expect_error(ERR_LINK, "a stray UP_DONE");
    expect_faults(32'(1) << cluster, "a stray UP_DONE");
    env.apb.read(REG_CHAIN_CTRL, word);
    env.check(int'(word[27:16]) == length && !word[1], $sformatf("CHAIN_CTRL 0x%08h after the stray group", word));
    checked_run();
  endtask
endclass

// RESULT READS BEHIND A START
// RESULT reads queued behind the START of a second run never return a record of the first:
// each reads NOT_TESTED or the second run's final record. An ENABLE write during that run is
// taken, leaves the run alone and is used by the next START.
class test_meet_result_start extends tb_link_test;
  virtual task body();
    verdict_e earlier[int];
    bit [31:0] masks[N_CLUSTERS];
    int dropped;
    int index[$];
    longint unsigned previous;

    process::self().srandom(env.seed);
    pick_memories();
    checked_run();
    foreach (list[k]) earlier[list[k]] = model.outcome[list[k]/MAX_MEMS][list[k]%MAX_MEMS].verdict;

    masks = env.enables;
    dropped = list[$urandom_range(list.size() - 1)];
    masks[dropped/MAX_MEMS][dropped%MAX_MEMS] = 1'b0;
    previous = env.run_start;
    fork
      run_and_check(CTRL_ALL);
      read_behind_start(previous, earlier, masks);
    join

    // the third run takes the mask written during the second
    env.enables = masks;
    index = list.find_first_index(x) with (x == dropped);
    list.delete(index[0]);
    run_and_check(CTRL_ALL);
  endtask

  task read_behind_start(longint unsigned previous, verdict_e earlier[int], bit [31:0] masks[N_CLUSTERS]);
    int cleared = 0;
    bit [31:0] word;
    bit slverr;

    while (env.run_start == previous) @(env.sys.cb);
    @(env.sys.cb);
    foreach (list[k]) begin
      int num = list[k];
      mem_result_t seen;
      mem_result_t final_record = model.outcome[num/MAX_MEMS][num%MAX_MEMS].result;
      env.apb.access(0, result_addr(num / MAX_MEMS, num % MAX_MEMS), 32'h0, word, slverr);
      seen = tb_env::as_result(word);
      env.check(!slverr, $sformatf("RESULT of memory %s read after START got PSLVERR", tb_scoreboard::mem_name(num)));
      if (seen.verdict == VERDICT_NOT_TESTED) begin
        if (earlier[num] != VERDICT_NOT_TESTED) cleared++;
      end else
        env.check(seen == final_record, $sformatf("memory %s read %s after START, expected NOT_TESTED or %s",
                                                  tb_scoreboard::mem_name(num), seen.verdict.name(),
                                                  final_record.verdict.name()));
    end
    env.check(cleared != 0, "no RESULT read behind START found a record of the first run cleared");

    for (int c = 0; c < N_CLUSTERS; c++) env.apb.write(REG_ENABLE + 16'(4 * c), masks[c]);
    env.apb.read(REG_STATUS, word);
    env.check(word[STATUS_BUSY], "the run ended before the ENABLE write, so the case was missed");
    $display("[%0d] %0d of %0d RESULT reads behind START read NOT_TESTED", cycle, cleared, list.size());
  endtask
endclass

// FUSE PASS MEETING RESETS
class tb_meet_fuse_test extends tb_fuse_test;
  localparam int PULSE = 20;
  localparam int FUSE_COMMIT_LOST = 29;  // FUSE_STATUS bit
  int target;  // cluster that gets reset
  tj_fuse_record_t records[$];
  int start;  // first bit of the pass
  int passes_before;
  longint unsigned from;
  bit [tb_fuse_pkg::FUSE_BITS-1:0] held;

  // A run whose new spares the pass will program. Returns 0 when the setup has nothing to
  // program, which is a failure of the test.
  task run_new_spares(output bit ok);
    int list[$];
    require_fuse(ok);
    if (!ok) return;
    wait_boot();
    new_store();
    standard_setup();
    set_pulse_width(PULSE);
    process::self().srandom(env.seed);
    small_memories(list);
    env.enable_only(list);
    foreach (list[k]) random_faults(list[k]);
    run_and_check(CTRL_ALL);
    model.pass_records(records);
    ok = records.size() != 0;
    if (!ok) env.fail("no repairs to program");
  endtask

  // Records of the model's enabled spares that are not yet committed.
  function void waiting_records(ref tj_fuse_record_t out[$]);
    repair_state_t waiting[int];
    foreach (env.active[num]) waiting[num] = state_new_only(env.active[num]);
    store.records_of(waiting, out);
  endfunction

  function int records_in(tj_fuse_record_t list[$], int cluster);
    int count = 0;
    foreach (list[k]) if (list[k].cluster == cluster) count++;
    return count;
  endfunction

  function void mark_start();
    store.walk();
    passes_before = store.passes.size();
    start = store.next_free;
    held = tb_fuse_pkg::contents;
    from = cycle;
    tb_fuse_pkg::clear_logs();
    tb_link_pkg::clear_logs();
  endfunction

  // LINK LOGS
  // Chain commands to a cluster, at the hub's pins, and the cluster's answers at the hub's input.
  function void chain_commands(int cluster, link_chain_e cmd, ref longint unsigned cycles[$]);
    tb_link_pkg::tb_message_t seen[$];
    cycles.delete();
    tb_link_pkg::messages(tb_link_pkg::down_log[cluster], seen);
    foreach (seen[k])
      if (seen[k].op == int'(DN_CHAIN)) begin
        dn_chain_t command = dn_chain_t'(seen[k].payload[$bits(dn_chain_t)-1:0]);
        if (command.cmd == cmd) cycles.push_back(seen[k].cycle - longint'(env.stages_down(cluster)));
      end
  endfunction

  // Chain commands as they leave the hub's pins, also while the cluster is in reset.
  function void hub_commands(int cluster, link_chain_e cmd, ref longint unsigned cycles[$]);
    tb_link_pkg::tb_message_t seen[$];
    cycles.delete();
    tb_link_pkg::messages(tb_link_pkg::hub_log[cluster], seen);
    foreach (seen[k])
      if (seen[k].op == int'(DN_CHAIN)) begin
        dn_chain_t command = dn_chain_t'(seen[k].payload[$bits(dn_chain_t)-1:0]);
        if (command.cmd == cmd) cycles.push_back(seen[k].cycle);
      end
  endfunction

  function void chain_answers(int cluster, link_chain_e cmd, ref longint unsigned cycles[$]);
    tb_link_pkg::tb_message_t seen[$];
    cycles.delete();
    tb_link_pkg::messages(tb_link_pkg::up_log[cluster], seen);
    foreach (seen[k])
      if (seen[k].op == int'(UP_CHAIN)) begin
        up_chain_t answer = up_chain_t'(seen[k].payload[$bits(up_chain_t)-1:0]);
        if (answer.cmd == cmd) cycles.push_back(seen[k].cycle);
      end
  endfunction

  // Waits at falling edges until count commands (or answers) of one kind have been seen.
  task wait_chain(bit answer, int cluster, link_chain_e cmd, int count, int limit, output bit seen);
    longint unsigned cycles[$];
    seen = 0;
    repeat (limit) begin
      @(negedge env.links.clk);
      if (answer) chain_answers(cluster, cmd, cycles);
      else chain_commands(cluster, cmd, cycles);
      if (cycles.size() >= count) begin
        seen = 1;
        return;
      end
    end
    env.fail($sformatf("%0d of %0d %s %s for cluster %0d within %0d cycles", cycles.size(), count, cmd.name(),
                       answer ? "answers" : "commands", cluster, limit));
  endtask

  task wait_pass_end(output bit [31:0] status, input int limit = 400_000);
    longint unsigned stop = cycle + limit;
    do begin
      env.idle(40);
      env.apb.read(REG_FUSE_STATUS, status);
    end while (status[0] && cycle < stop);
    env.check(!status[0], $sformatf("program pass still busy after %0d cycles", limit));
  endtask

  task wait_links();
    int waited = 0;
    while (!tb_link_pkg::all_ready(N_CLUSTERS) && waited++ < 20_000) @(env.sys.cb);
    env.check(tb_link_pkg::all_ready(N_CLUSTERS), "links not ready again after the reset");
    env.idle(200);
  endtask

  task expect_faults(bit [31:0] mask, string what);
    bit [31:0] word;
    env.apb.read(REG_LINK_FAULT, word);
    env.check(word == mask, $sformatf("LINK_FAULT 0x%08h after %s, expected 0x%08h", word, what, mask));
  endtask

  // EXPECTED PASSES
  // Header of count n, the records given, zero records up to n, and the CRC of those bits or
  // its complement.
  static function void pass_stream(int count, tj_fuse_record_t written[$], bit complement, ref bit stream[$]);
    bit [31:0] header = tj_fuse_model::header_of(count);
    bit [15:0] crc;
    stream.delete();
    for (int i = 0; i < 32; i++) stream.push_back(header[i]);
    for (int k = 0; k < count; k++) begin
      bit [23:0] w = k < written.size() ? tj_fuse_model::record_word(written[k]) : 24'h0;
      for (int j = 0; j < 24; j++) stream.push_back(w[j]);
    end
    crc = tj_fuse_model::crc16(stream);
    if (complement) crc = ~crc;
    for (int i = 0; i < 16; i++) stream.push_back(crc[i]);
  endfunction

  // The array must hold the earlier image with this pass placed at start, and the pulses since
  // the PROGRAM must be exactly its 1 bits.
  function void check_written(bit stream[$], string when);
    store.image = held;
    store.place(start, stream);
    store.walk();
    check_image(when);
    check_pulses(start, stream, from, when);
  endfunction

  function void check_status(bit [31:0] status, bit error, bit refused, bit commit_lost, int count, string when);
    env.check(status[1] && status[2] == error && status[3] == refused && status[FUSE_COMMIT_LOST] == commit_lost &&
              int'(status[6:4]) == passes_before && int'(status[28:16]) == start &&
              (count < 0 || int'(status[15:8]) == count),
              $sformatf("%s: FUSE_STATUS 0x%08h, expected done, error %0d, refused %0d, commit_lost %0d, %0d passes, next free bit %0d%s",
                        when, status, error, refused, commit_lost, passes_before, start,
                        count < 0 ? "" : $sformatf(", %0d records", count)));
  endfunction

  // Every repair port against the test's active states.
  function void check_ports(string when);
    for (int c = 0; c < N_CLUSTERS; c++)
      for (int m = 0; m < N_MEMS; m++) begin
        int num = tb_env::number(c, m);
        env.check(env.port_state(num) == tb_env::spares_only(env.active_of(num)),
                  $sformatf("%s: memory %s repair port%s, expected%s", when, tb_scoreboard::mem_name(num),
                            tb_env::state_text(env.port_state(num)), tb_env::state_text(env.active_of(num))));
      end
  endfunction

  // Committed flags as an OPEN_NEW read shows them: none left where expected.
  task check_uncommitted(int cluster, bit expect_new, string when);
    repair_state_t seen[int];
    repair_state_t none[int];
    bit any = 0;
    env.chain_transfer(cluster, 1, none, 0, seen);
    foreach (seen[num]) if (seen[num] != '0) any = 1;
    env.check(any == expect_new, $sformatf("%s: cluster %0d %s new spares on an OPEN_NEW read", when, cluster,
                                           any ? "still has" : "has no"));
  endtask

  // Reboot from the array and compare every repair register with the union of its valid passes.
  task reboot_and_check(string when);
    bit done;
    repair_state_t merged[int];
    boot(done);
    if (!done) return;
    check_boot_status();
    store.merge(merged);
    check_registers(merged, when, '{target});
  endtask

  // An access whose setup phase is in the cycle after the calling edge.
  task access_now(bit write, bit [15:0] addr, bit [31:0] data, output bit [31:0] rdata, output bit slverr);
    virtual tb_apb_if vif = env.apb.vif;
    int waits = 0;
    env.apb.bus.get();
    vif.psel <= 1'b1;
    vif.penable <= 1'b0;
    vif.pwrite <= write;
    vif.paddr <= addr;
    vif.pwdata <= data;
    vif.pstrb <= write ? 4'hF : 4'h0;
    @(vif.cb);
    vif.penable <= 1'b1;
    do begin
      @(vif.cb);
      waits++;
    end while (vif.cb.pready !== 1'b1 && waits < 2000);
    env.check(vif.cb.pready === 1'b1, $sformatf("no PREADY for the access to 0x%04h just after a reset", addr));
    rdata = vif.cb.prdata;
    slverr = vif.cb.pslverr;
    vif.psel <= 1'b0;
    vif.penable <= 1'b0;
    env.apb.bus.put();
  endtask
endclass

// HUB RESET DURING A PASS
// The hub alone is reset inside a record pulse. The pulse must end at once, what was blown
// must be a prefix of the pass's 1 bits, the fuse registers must read their reset values, and
// the loader must reload every chain from the array, so the new spares are lost. A second run
// and pass then start behind the cut pass by its header count.
class test_meet_hub_reset_pass extends tb_meet_fuse_test;
  virtual task body();
    bit ok;
    bit done;
    bit stream[$];
    bit prefix[$];
    int ones[$];
    int cut_pulse;
    int pulsed;
    longint unsigned reset_at;
    bit [31:0] word;
    tj_fuse_record_t later[$];
    tb_fuse_pkg::pulse_t last;

    run_new_spares(ok);
    if (!ok) return;
    target = N_CLUSTERS - 1;
    tj_fuse_model::encode(records, stream);
    foreach (stream[k]) if (stream[k]) ones.push_back(k);
    for (int k = 0; k < 32; k++) if (stream[k]) cut_pulse++;
    cut_pulse = $urandom_range(cut_pulse, ones.size() - 2);
    mark_start();

    // reset inside pulse number cut_pulse
    fork
      env.apb.write(REG_FUSE_CTRL, 32'h1);
      begin
        while (tb_fuse_pkg::pulses.size() < cut_pulse || !tb_fuse_pkg::pulse_active) @(env.sys.cb);
        env.idle($urandom_range(1, PULSE - 3));
        tb_fuse_pkg::check_width = 0;
        env.drive_reset(BLOCK_HUB, 0, 1'b0);
        reset_at = cycle + 1;
        env.idle(3);
        env.drive_reset(BLOCK_HUB, 0, 1'b1);
      end
    join
    $display("[%0d] hub reset from cycle %0d, inside pulse %0d of %0d, bit %0d", cycle, reset_at, cut_pulse,
             ones.size(), start + ones[cut_pulse]);

    // the cut pulse ends at once, the others kept their width
    env.idle(4);
    tb_fuse_pkg::check_width = 1;
    pulsed = tb_fuse_pkg::pulses_between(from, cycle);
    env.check(pulsed == cut_pulse + 1, $sformatf("%0d pulses up to the hub reset, expected %0d", pulsed,
                                                 cut_pulse + 1));
    if (pulsed != cut_pulse + 1) return;
    last = tb_fuse_pkg::pulses[$];
    env.check(last.start + longint'(last.length) <= reset_at + 1,
              $sformatf("pulse on bit %0d began in cycle %0d and lasted %0d cycles, hub reset from cycle %0d",
                        last.addr, last.start, last.length, reset_at));
    foreach (tb_fuse_pkg::pulses[p])
      if (p < tb_fuse_pkg::pulses.size() - 1 && tb_fuse_pkg::pulses[p].start >= from)
        env.check(tb_fuse_pkg::pulses[p].length == PULSE, $sformatf("pulse on bit %0d lasted %0d cycles",
                                                                      tb_fuse_pkg::pulses[p].addr,
                                                                      tb_fuse_pkg::pulses[p].length));

    // what was blown stays
    foreach (stream[k]) prefix.push_back(stream[k] && k <= ones[cut_pulse]);
    check_written(prefix, "pass cut by a hub reset");
    env.check(store.passes.size() == passes_before + 1 && store.passes[$].start == start &&
              store.passes[$].count == records.size(), "the cut pass does not walk by its header count");

    // registers back at reset, then the reload
    env.apb.read(REG_FUSE_STATUS, word);
    env.check(word[28:0] == 0, $sformatf("FUSE_STATUS 0x%08h after a hub reset, expected the reset value", word));
    env.apb.read(REG_FUSE_PULSE, word);
    env.check(word == 100, $sformatf("FUSE_PULSE %0d after a hub reset, expected 100", word));
    env.apb.read(REG_FUSE_ERR_ADDR, word);
    env.check(word == 0, $sformatf("FUSE_ERR_ADDR 0x%08h after a hub reset", word));
    env.apb.read(REG_FUSE_ERR_COUNT, word);
    env.check(word == 0, $sformatf("FUSE_ERR_COUNT 0x%08h after a hub reset", word));
    release_cycle = reset_at + 3;
    wait_repair_done(4 * BOOT_LIMIT, done);
    if (!done) return;
    restore_setup();
    check_boot_status();
    begin
      repair_state_t merged[int];
      store.merge(merged);
      check_registers(merged, "boot after a hub reset during a pass", '{0, target});
    end

    // the next pass goes behind the cut one
    run_and_check(CTRL_ALL);
    waiting_records(later);
    program_expecting_success(later, "pass after the cut one");
    commit_all();
    reboot_and_check("reboot after the pass behind the cut one");
  endtask
endclass

// CLUSTER RESET DURING A PASS
// One cluster alone is reset at the stage of the pass that +case names:
//   walk      during the walk, the link up again before the count read-out opens the chains
//   count     during the count read-out's shifts, so the pass is refused with ERR_LINK
//   header    during the header's pulses, the link up again before the second read-out
//   records   during the record pulses, so the complement CRC is blown with ERR_LINK
//   closed    after the second read-out's LCH_CLOSE answers, held until the pass has ended
class test_meet_cluster_reset_pass extends tb_meet_fuse_test;
  string stage = "count";

  virtual task body();
    bit ok;
    bit seen;
    bit [31:0] status;
    bit stream[$];
    longint unsigned reset_at;
    longint unsigned opens[$];
    longint unsigned closes[$];
    tj_fuse_record_t others[$];
    int counted;
    int losses;
    int other;

    void'($value$plusargs("case=%s", stage));
    run_new_spares(ok);
    if (!ok) return;

    // the reset cluster must have records for the cases whose outcome depends on them
    target = records_in(records, N_CLUSTERS - 1) != 0 ? N_CLUSTERS - 1 : 0;
    if (records_in(records, target) == 0 || records_in(records, target) == records.size()) begin
      env.fail($sformatf("the run gave %0d records, none or all in one cluster", records.size()));
      return;
    end
    foreach (records[k]) if (records[k].cluster != target) others.push_back(records[k]);

    // A long walk for the walk case: three earlier passes that the collars never loaded.
    if (stage == "walk") begin
      record_passes(90, 3, "meet_cluster_reset_pass");
      preset(store.image);
    end
    mark_start();
    counted = records.size();
    losses = tb_link_pkg::link_losses[target];
    other = target == 0 ? 1 : 0;

    fork
      env.apb.write(REG_FUSE_CTRL, 32'h1);
      begin
        case (stage)
          "walk": while (tb_fuse_pkg::reads.size() == 0) @(env.sys.cb);
          "count": begin
            wait_chain(1, target, LCH_OPEN_NEW, 1, 20_000, seen);
            env.idle($urandom_range(4, 40));
          end
          "header": while (tb_fuse_pkg::pulses.size() == 0 && !tb_fuse_pkg::pulse_active) @(env.sys.cb);
          "records": begin
            while (tb_fuse_pkg::pulses.size() == 0 || tb_fuse_pkg::pulses[$].addr < start + 32 + 24) @(env.sys.cb);
            env.idle($urandom_range(0, 2 * PULSE));
          end
          "closed": begin
            for (int c = 0; c < N_CLUSTERS; c++) wait_chain(1, c, LCH_CLOSE, 2, 400_000, seen);
            env.idle(1);
          end
          default: env.fail($sformatf("unknown case %s", stage));
        endcase
        reset_at = cycle + 1;
        env.drive_reset(BLOCK_CLUSTER, target, 1'b0);
        if (stage == "closed") begin
          // held through the LCH_COMMIT, which must time out
          env.idle(4);
          wait_pass_end(status);
        end else env.idle(3);
        env.drive_reset(BLOCK_CLUSTER, target, 1'b1);
      end
    join
    $display("[%0d] %s: cluster %0d reset from cycle %0d, %0d records, %0d of them in that cluster", cycle, stage,
             target, reset_at, records.size(), records_in(records, target));

    // The header case clears ERROR once the link is back, so the pass's own code shows.
    if (stage == "header") begin
      int waited = 0;
      while ((tb_link_pkg::link_losses[target] == losses || !tb_link_pkg::ready[target]) && waited++ < 20_000)
        @(env.sys.cb);
      chain_commands(target, LCH_OPEN_NEW, opens);
      env.check(opens.size() == 1, $sformatf("the second read-out opened cluster %0d before its link was up again",
                                             target));
      env.apb.read(REG_FUSE_STATUS, status);
      env.check(status[0] && tb_fuse_pkg::pulses.size() != 0 && tb_fuse_pkg::pulses[$].addr < start + 32,
                "the header was programmed before the link was up again, so the case cannot be made");
      env.apb.write(REG_ERROR, 32'h0);
    end
    if (stage != "closed") wait_pass_end(status);

    // outcome of each stage
    case (stage)
      "walk": begin
        chain_commands(target, LCH_OPEN_NEW, opens);
        env.check(opens.size() >= 1 && opens[0] >= tb_link_pkg::ready_since[target] + 4,
                  $sformatf("count read-out opened cluster %0d in cycle %0d, its link was ready from cycle %0d",
                            target, opens.size() ? opens[0] : 0, tb_link_pkg::ready_since[target]));

        // commit_lost stays clear only if no LCH_OPEN_NEW of the read-out left before the link was back
        for (int c = 0; c < N_CLUSTERS; c++) begin
          longint unsigned sent[$];
          hub_commands(c, LCH_OPEN_NEW, sent);
          env.check(sent.size() != 0 && sent[0] >= tb_link_pkg::ready_since[target] + 4,
                    $sformatf("count read-out opened cluster %0d in cycle %0d, the link of cluster %0d was ready from cycle %0d",
                              c, sent.size() ? sent[0] : 0, target, tb_link_pkg::ready_since[target]));
        end
        check_status(status, 0, 0, 0, others.size(), "reset in the walk");
        pass_stream(others.size(), others, 0, stream);
        check_written(stream, "reset in the walk");
        env.check(store.passes[$].valid, "the pass does not decode as valid");
        check_error(ERR_LINK, "a cluster reset in the walk");
        commit_all();
        check_ports("after the pass");
        check_uncommitted(other, 0, "reset in the walk");
      end
      "count": begin
        chain_commands(target, LCH_CLOSE, closes);
        env.check(closes.size() == 0 || closes[0] > reset_at, "the cluster was reset after the count read-out");
        check_status(status, 1, 1, 1, -1, "reset in the count read-out");
        env.check(tb_fuse_pkg::pulses_between(from, cycle) == 0 && tb_fuse_pkg::contents == held,
                  "bits blown by a pass refused in its count read-out");
        check_error(ERR_LINK, "a cluster reset in the count read-out");
        check_ports("after the refused pass");
        check_uncommitted(other, 1, "pass refused");
        wait_links();
        waiting_records(others);
        program_expecting_success(others, "pass after the refused one");
        commit_all();
      end
      "header": begin
        check_status(status, 1, 0, 1, counted, "reset in the header");
        pass_stream(counted, others, 1, stream);
        check_written(stream, "reset in the header");
        check_error(ERR_CHAIN, "a cluster reset in the header, link up again");
        check_ports("after the pass");
        check_uncommitted(other, 1, "pass with a count changed");
      end
      "records": begin
        int prefix = -1;
        chain_answers(target, LCH_CLOSE, closes);
        env.check(closes.size() < 2 || closes[1] > reset_at,
                  "the second read-out was closed before the reset, so the case cannot be made");
        check_status(status, 1, 0, 1, counted, "reset in the records");
        for (int k = 0; k <= counted && prefix < 0; k++) begin
          tj_fuse_record_t written[$];
          bit candidate[$];
          for (int r = 0; r < k; r++) written.push_back(records[r]);
          pass_stream(counted, written, 1, candidate);
          store.image = held;
          store.place(start, candidate);
          if (store.image == tb_fuse_pkg::contents) begin
            prefix = k;
            stream = candidate;
          end
        end
        env.check(prefix >= 0, "the array holds no header, prefix of records, zero records and complement CRC");
        if (prefix >= 0) begin
          $display("[%0d] %0d of %0d records written before the cut", cycle, prefix, counted);
          check_written(stream, "reset in the records");
        end
        check_error(ERR_LINK, "a cluster reset in the records");
        check_ports("after the pass");
        check_uncommitted(other, 1, "pass cut in the records");
      end
      "closed": begin
        check_status(status, 1, 0, 1, counted, "reset after the second read-out");
        pass_stream(counted, records, 0, stream);
        check_written(stream, "reset after the second read-out");
        env.check(store.passes[$].valid, "the pass does not decode as valid");
        check_error(ERR_LINK, "a cluster held in reset at LCH_COMMIT");
        commit_all();
        check_ports("after the pass");
        check_uncommitted(other, 0, "reset after the second read-out");
      end
      default: ;
    endcase
    if (env.failures != 0) return;

    // every reset cluster comes back, and the array boots to its valid passes
    wait_links();
    expect_faults(32'(1) << target, $sformatf("a reset of cluster %0d", target));
    reboot_and_check($sformatf("reboot after a cluster reset in the %s", stage));
  endtask
endclass

// PROGRAM IN THE FIRST ACCESS AFTER A RESET
// The loader is busy from the first cycle after reset, so PROGRAM written with its setup phase
// in that cycle is refused with ERR_BUSY, after a chip reset and after a hub reset alone. The
// boot must go on as if it had not been written, and a later PROGRAM is taken.
class test_meet_program_first extends tb_meet_fuse_test;
  virtual task body();
    bit ok;
    bit done;
    int list[$];
    tj_fuse_record_t later[$];
    repair_state_t merged[int];

    require_fuse(ok);
    if (!ok) return;
    wait_boot();
    process::self().srandom(env.seed);
    new_store();
    record_passes(40, 2, "meet_program_first");
    preset(store.image);
    store.merge(merged);
    target = 0;

    for (int round = 0; round < 2; round++) begin
      bit [31:0] word;
      bit slverr;
      string what = round == 0 ? "a chip reset" : "a hub reset alone";
      tb_fuse_pkg::clear_logs();
      if (round == 0) begin
        env.sys.rst_n <= 1'b0;
        env.active.delete();
      end else env.drive_reset(BLOCK_HUB, 0, 1'b0);
      env.idle(4);
      if (round == 0) env.sys.rst_n <= 1'b1;
      else env.drive_reset(BLOCK_HUB, 0, 1'b1);
      release_cycle = cycle;
      access_now(1, REG_FUSE_CTRL, 32'h1, word, slverr);
      env.check(slverr, $sformatf("PROGRAM in the first access after %s was not refused", what));
      env.apb.read(REG_FUSE_STATUS, word);
      env.check(word == 0, $sformatf("FUSE_STATUS 0x%08h after the refused PROGRAM, expected 0", word));
      wait_repair_done(4 * BOOT_LIMIT, done);
      if (!done) return;
      restore_setup();
      env.check(tb_fuse_pkg::pulses.size() == 0, $sformatf("%0d pulses after %s", tb_fuse_pkg::pulses.size(), what));
      env.apb.read(REG_FUSE_STATUS, word);
      env.check(word == 0, $sformatf("FUSE_STATUS 0x%08h after the boot, expected 0", word));
      env.apb.read(REG_BOOT_STATUS, word);
      env.check(!word[0] && word[1] && !word[2] && int'(word[6:4]) == store.passes.size() &&
                int'(word[31:16]) == store.applied_records(),
                $sformatf("BOOT_STATUS 0x%08h after %s, expected done with %0d passes and %0d records", word, what,
                          store.passes.size(), store.applied_records()));
      check_error(ERR_BUSY, $sformatf("PROGRAM in the first access after %s", what));
      check_registers(merged, $sformatf("boot after %s", what), '{round});
    end

    // a PROGRAM after the boot is taken
    standard_setup();
    set_pulse_width(PULSE);
    small_memories(list);
    env.enable_only(list);
    foreach (list[k]) random_faults(list[k]);
    run_and_check(CTRL_ALL);
    waiting_records(later);
    program_expecting_success(later, "PROGRAM after the boot");
    commit_all();
    reboot_and_check("reboot after the pass");
  endtask
endclass

// RELEASE AND PHASE BITS WRITTEN DURING A RUN
// RELEASE raises repair_done at once. From then on a collar is busy exactly while it is in a
// group, so the memories of a running group stay busy until it ends and the others are freed.
// A CTRL write with only PSTRB[1] set is taken during the run even with START, ABORT and
// RELEASE in its data, leaves the run alone, and the next START written with only PSTRB[0]
// set runs with its phase bits.
class test_meet_run_release extends tb_link_test;
  bit run_over;

  virtual task body();
    bit [31:0] phases_next = CTRL_SPARE | CTRL_ARRAY | 32'h1000;  // DIAG reads zero in this build
    bit [31:0] word;
    bit done;

    process::self().srandom(env.seed);
    pick_memories();
    env.check(env.sys.repair_done === 1'b0, "repair_done high before any RELEASE, so the case cannot be made");
    foreach (func_vifs[n]) env.check(func_vifs[n].busy === 1'b1, $sformatf("memory %s not busy before RELEASE",
                                                                          tb_scoreboard::mem_name(n)));
    standard_setup();
    env.enable_only(list);
    env.apb.write(REG_IRQ_STATUS, 32'h7);

    predict_run(CTRL_ALL);
    run_over = 0;
    fork
      begin
        run_predicted(CTRL_ALL, 1_000_000, 0);
        run_over = 1;
      end
      writes_during_run(phases_next);
    join

    env.apb.read(REG_STATUS, word);
    env.check(word[STATUS_REPAIR_DONE], $sformatf("STATUS 0x%08h after the run, expected repair_done", word));
    env.apb.read(REG_IRQ_STATUS, word);
    env.check(word[2], $sformatf("IRQ_STATUS 0x%08h after a RELEASE during the run, expected bit 2", word));

    // START alone takes the phase bits written during the run
    predict_run(phases_next);
    foreach (srams[num]) srams[num].ops.delete();
    env.run_start = cycle;
    env.apb.write(REG_CTRL, CTRL_START, 0, 4'h1);
    env.wait_done(1_000_000, done);
    if (done) check_results(phases_next);
    env.apb.read(REG_CTRL, word);
    env.check(word == (phases_next & 32'h0F00), $sformatf("CTRL 0x%08h after the second run", word));
  endtask

  task writes_during_run(bit [31:0] phases_next);
    bit [31:0] word;
    int waited = 0;
    longint unsigned released;

    while (!in_any_group() && waited++ < 200_000) @(negedge env.links.clk);
    env.check(in_any_group(), "no group ran, so RELEASE never met one");
    if (!in_any_group()) return;

    env.apb.write(REG_CTRL, CTRL_RELEASE);
    released = cycle;
    @(negedge env.links.clk);
    env.check(env.sys.repair_done === 1'b1, "repair_done low in the cycle after the RELEASE write");
    fork
      watch_busy(released, env.stages_down() + 24);
      begin
        // phase bits alone
        env.apb.write(REG_CTRL, CTRL_START | CTRL_ABORT | CTRL_RELEASE | phases_next, 0, 4'h2);
        env.apb.read(REG_CTRL, word);
        env.check(word == (phases_next & 32'h0F00), $sformatf("CTRL 0x%08h after a phase write during the run, expected 0x%08h",
                                                              word, phases_next & 32'h0F00));
        env.apb.read(REG_ERROR, word);
        env.check(word == 0, $sformatf("ERROR %0d after a phase write during the run", word));
        env.apb.read(REG_STATUS, word);
        env.check(word[STATUS_BUSY] && !word[STATUS_DONE],
                  $sformatf("STATUS 0x%08h after the phase write, expected the run still busy", word));
      end
    join
  endtask

  function bit in_group(int num);
    cmd_t bus = cmd_now[num/MAX_MEMS];
    for (int k = 0; k < LANES; k++) if (bus.lane_valid[k] && int'(bus.lane_mem[k]) == num % MAX_MEMS) return 1;
    return 0;
  endfunction

  function bit in_any_group();
    for (int c = 0; c < N_CLUSTERS; c++) if (cmd_now[c].lane_valid != '0) return 1;
    return 0;
  endfunction

  // Sampled at falling edges. The edges of a group are left out, because the bus view may lag
  // the collar by a cycle.
  task watch_busy(longint unsigned released, int settle);
    bit earlier[int];
    int wrong = 0;
    int kept = 0;
    for (int c = 0; c < N_CLUSTERS; c++)
      for (int m = 0; m < N_MEMS; m++) earlier[tb_env::number(c, m)] = in_group(tb_env::number(c, m));
    while (!run_over && wrong < 4) begin
      @(negedge env.links.clk);
      for (int c = 0; c < N_CLUSTERS; c++)
        for (int m = 0; m < N_MEMS; m++) begin
          int num = tb_env::number(c, m);
          bit now = in_group(num);
          logic busy = func_vifs[num].busy;
          if (earlier[num] && now && busy !== 1'b1) begin
            wrong++;
            env.fail($sformatf("memory %s in a group but not busy %0d cycles after RELEASE", tb_scoreboard::mem_name(
                               num), cycle - released));
          end
          if (!earlier[num] && !now && cycle >= released + settle && busy !== 1'b0) begin
            wrong++;
            env.fail($sformatf("memory %s outside every group but busy %0d cycles after RELEASE",
                               tb_scoreboard::mem_name(num), cycle - released));
          end
          if (earlier[num] && now && cycle >= released + settle) kept++;
          earlier[num] = now;
        end
    end
    env.check(kept != 0, "no memory was in a group after the RELEASE had reached its collars");
    $display("[%0d] %0d memory cycles in a group after RELEASE", cycle, kept);
  endtask
endclass

// RELEASE WITH A CHAIN OPEN
// RELEASE written between the shifts of a load frees every collar with the repair it holds and
// leaves the load open. The rest of the load and its UPDATE then put the loaded spares on the
// repair ports.
class test_meet_release_open extends tb_link_test;
  virtual task body();
    int cluster;
    int length;
    bit in_stream[$];
    bit out_stream[$];
    bit [31:0] word;
    repair_state_t load[int];

    process::self().srandom(env.seed);
    pick_memories();
    cluster = $urandom_range(N_CLUSTERS - 1);
    env.check(env.sys.repair_done === 1'b0, "repair_done high before any RELEASE, so the case cannot be made");

    // load with random spares, distinct rows
    for (int m = 0; m < N_MEMS; m++) begin
      int num = tb_env::number(cluster, m);
      type_entry_t e = env.entry_of(num);
      repair_state_t st = '0;
      int quarter = row_count(e) >= 4 ? row_count(e) / 4 : 1;
      for (int i = 0; i < int'(e.spare_rows); i++)
        if ($urandom_range(1)) begin
          st.row_en[i] = 1'b1;
          st.row_addr[i] = ROW_W'((i * quarter + $urandom_range(quarter - 1)) % row_count(e));
        end
      for (int j = 0; j < int'(e.spare_cols); j++)
        if ($urandom_range(1)) begin
          st.col_en[j] = 1'b1;
          st.col_bit[j] = BIT_W'($urandom_range(int'(e.width) - 1));
        end
      load[num] = st;
    end
    length = env.chain_length(cluster);
    env.encode_chain(cluster, load, in_stream);

    env.chain_command(cluster, CHAIN_OPEN);
    shift_word(cluster, 0, in_stream, out_stream);

    // RELEASE with the load open
    env.apb.write(REG_CTRL, CTRL_RELEASE);
    env.idle(16 + env.stages_down());
    env.check(env.sys.repair_done === 1'b1, "repair_done low after RELEASE with a chain open");
    foreach (func_vifs[n]) env.check(func_vifs[n].busy === 1'b0, $sformatf(
                                     "memory %s still busy after RELEASE with a chain open", tb_scoreboard::mem_name(n)));
    for (int m = 0; m < N_MEMS; m++) begin
      int num = tb_env::number(cluster, m);
      env.check(env.port_state(num) == '0, $sformatf("memory %s repair port%s after RELEASE, expected none",
                                                     tb_scoreboard::mem_name(num), tb_env::state_text(env.port_state(num))));
    end
    env.apb.read(REG_CHAIN_CTRL, word);
    env.check(word[1] && !word[2] && int'(word[12:8]) == cluster,
              $sformatf("CHAIN_CTRL 0x%08h after RELEASE, expected cluster %0d still open", word, cluster));
    expect_error(ERR_NONE, "RELEASE with a chain open");

    // rest of the load and its UPDATE
    for (int k = 32; k < length; k += 32) shift_word(cluster, k, in_stream, out_stream);
    env.check_cleared(cluster, in_stream, out_stream);
    env.chain_command(cluster, CHAIN_UPDATE);
    env.apb.read(REG_CHAIN_CTRL, word);
    env.check(!word[1] && !word[2], $sformatf("CHAIN_CTRL 0x%08h after UPDATE, expected closed without error", word));
    expect_error(ERR_NONE, "UPDATE after RELEASE");
    for (int m = 0; m < N_MEMS; m++) begin
      int num = tb_env::number(cluster, m);
      repair_state_t st = load[num];
      st.row_committed = st.row_en;
      st.col_committed = st.col_en;
      env.active[num] = state_clean(env.entry_of(num), st);
      env.check(env.port_state(num) == tb_env::spares_only(env.active[num]),
                $sformatf("memory %s repair port%s after UPDATE, expected%s", tb_scoreboard::mem_name(num),
                          tb_env::state_text(env.port_state(num)), tb_env::state_text(env.active[num])));
    end
    checked_run();
  endtask

  task shift_word(int cluster, int k, bit in_stream[$], ref bit out_stream[$]);
    bit [31:0] data = '0;
    bit [31:0] word;
    int length = in_stream.size();
    for (int b = 0; b < 32 && k + b < length; b++) data[b] = in_stream[k+b];
    env.chain_command(cluster, -1, data);
    env.apb.read(REG_CHAIN_DATA, word);
    for (int b = 0; b < 32 && k + b < length; b++) out_stream.push_back(word[b]);
  endtask
endclass

// REQUESTS DURING A FUSE PASS AND A BOOT
// ABORT during a pass and during a boot has no effect and records nothing, and RESULT reads are
// served as at any other time. Right after a reset, with one cluster held in reset so that its
// link stays down, boot busy decides every refusal: START and RELEASE get ERR_BUSY, chain and
// locked writes get PSLVERR without a code, PROGRAM gets ERR_BUSY, and only a RESULT read of the
// held cluster gets ERR_LINK. A RESULT read of a ready cluster is served while boot waits.
class test_meet_boot_busy extends tb_fuse_test;
  int list[$];

  virtual task body();
    bit ok;
    bit done;
    tj_fuse_record_t records[$];
    repair_state_t merged[int];

    require_fuse(ok);
    if (!ok) return;
    wait_boot();
    new_store();
    standard_setup();
    set_pulse_width(20);
    process::self().srandom(env.seed);
    small_memories(list);
    env.enable_only(list);
    foreach (list[k]) random_faults(list[k]);
    run_and_check(CTRL_ALL);
    model.pass_records(records);
    if (records.size() == 0) begin
      env.fail("no repairs to program");
      return;
    end

    env.apb.write(REG_IRQ_STATUS, 32'h7);
    fork
      program_expecting_success(records, "PROGRAM after the run");
      requests_during_pass();
    join
    commit_all();

    requests_after_reset();
    wait_repair_done(4 * BOOT_LIMIT, done);
    if (!done) return;
    check_boot_status();
    store.merge(merged);
    check_registers(merged, "boot after the requests");
    restore_setup();
    run_and_check(CTRL_ALL);
  endtask

  task requests_during_pass();
    bit [31:0] word;
    bit slverr;
    int polls = 0;
    do begin
      env.apb.read(REG_STATUS, word);
      polls++;
    end while (!word[STATUS_FUSE_BUSY] && polls < 200);
    env.check(word[STATUS_FUSE_BUSY], "the pass never showed fuse busy");

    env.apb.write(REG_CTRL, CTRL_ABORT);
    env.apb.read(REG_STATUS, word);
    env.check(word[STATUS_FUSE_BUSY] && !word[STATUS_BUSY] && word[STATUS_DONE] && !word[STATUS_ERROR],
              $sformatf("STATUS 0x%08h after ABORT during the pass, expected fuse busy and the run's done only", word));
    env.apb.read(REG_ERROR, word);
    env.check(word == 0, $sformatf("ERROR %0d after ABORT during the pass", word));

    foreach (list[k]) begin
      int num = list[k];
      mem_result_t want = model.outcome[num/MAX_MEMS][num%MAX_MEMS].result;
      env.apb.access(0, result_addr(num / MAX_MEMS, num % MAX_MEMS), 32'h0, word, slverr);
      env.check(!slverr && tb_env::as_result(word) == want && (word >> RESULT_W) == 0,
                $sformatf("RESULT of memory %s during the pass: PSLVERR %0d, 0x%08h, expected %s", tb_scoreboard::mem_name(
                          num), slverr, word, want.verdict.name()));
    end
    env.apb.read(REG_STATUS, word);
    env.check(word[STATUS_FUSE_BUSY], "the pass ended before the RESULT reads, so the case was missed");
    env.apb.read(REG_IRQ_STATUS, word);
    env.check(word[0] == 0, $sformatf("IRQ_STATUS 0x%08h after ABORT during the pass, expected no run end", word));
  endtask

  task requests_after_reset();
    int held = N_CLUSTERS - 1;
    int gap = env.apb.max_gap;
    bit [31:0] word;
    bit slverr;
    int waited = 0;

    tb_fuse_pkg::clear_logs();
    env.apb.max_gap = 0;
    env.drive_reset(BLOCK_CLUSTER, held, 1'b0);
    reset_pulse();
    fork
      begin
        env.idle(600);
        env.drive_reset(BLOCK_CLUSTER, held, 1'b1);
      end
    join_none

    // first access after the reset
    env.apb.write(REG_CTRL, CTRL_START | CTRL_ALL, 1);
    check_error(ERR_BUSY, "after START in the first access after reset");
    link_down(held, "START");

    env.apb.write(REG_CHAIN_CTRL, 32'(CHAIN_OPEN) | 32'(held) << 8, 1);
    env.apb.write(REG_CHAIN_DATA, 32'h5A5A_5A5A, 1);
    env.apb.write(REG_BUDGET, 32'd777, 1);
    env.apb.write(REG_CTRL, CTRL_ABORT);
    link_down(held, "chain and locked writes");
    check_error(ERR_NONE, "after chain and locked writes and ABORT during boot");
    env.apb.write(REG_CTRL, CTRL_RELEASE, 1);
    check_error(ERR_BUSY, "after RELEASE during boot");
    env.apb.write(REG_FUSE_CTRL, 32'h1, 1);
    check_error(ERR_BUSY, "after PROGRAM during boot");
    env.apb.access(0, result_addr(held, 0), 32'h0, word, slverr);
    env.check(slverr && word == 0, $sformatf("RESULT[%0d][0] during boot with its link down: PSLVERR %0d, 0x%08h", held,
                                             slverr, word));
    check_error(ERR_LINK, "after a RESULT read during boot with its link down");
    link_down(held, "RESULT read");

    // nothing took effect
    env.apb.read(REG_BUDGET, word);
    env.check(word == 0, $sformatf("BUDGET 0x%08h after a write during boot", word));
    env.apb.read(REG_CHAIN_CTRL, word);
    env.check(!word[1] && !word[0], $sformatf("CHAIN_CTRL 0x%08h after chain writes during boot", word));
    env.apb.read(REG_FUSE_STATUS, word);
    env.check(word[0] == 0, $sformatf("FUSE_STATUS 0x%08h after PROGRAM during boot", word));
    env.apb.read(REG_STATUS, word);
    env.check(word[STATUS_BOOT_BUSY] && !word[STATUS_BUSY] && !word[STATUS_DONE] && !word[STATUS_REPAIR_DONE] &&
              !word[STATUS_FUSE_BUSY], $sformatf("STATUS 0x%08h after the requests, expected boot busy only", word));
    env.check(env.sys.repair_done === 1'b0, "repair_done high after RELEASE during boot");

    // a ready cluster is served while boot waits for the held one
    while (!tb_link_pkg::ready[0] && waited++ < 400) env.idle(1);
    env.check(tb_link_pkg::ready[0], "the link of cluster 0 never came up");
    for (int m = 0; m < N_MEMS; m++) begin
      env.apb.access(0, result_addr(0, m), 32'h0, word, slverr);
      env.check(!slverr && word == 0, $sformatf("RESULT[0][%0d] during boot after a reset: PSLVERR %0d, 0x%08h", m,
                                                slverr, word));
    end
    env.apb.write(REG_CTRL, CTRL_START | CTRL_ALL, 1);
    check_error(ERR_BUSY, "after START during boot with one link down");
    link_down(held, "RESULT reads of cluster 0");
    env.apb.read(REG_STATUS, word);
    env.check(word[STATUS_BOOT_BUSY], "boot ended before the RESULT reads, so the case was missed");
    env.apb.read(REG_IRQ_STATUS, word);
    env.check(word[0] == 0 && word[2] == 0, $sformatf("IRQ_STATUS 0x%08h during boot", word));
    env.apb.max_gap = gap;
  endtask

  function void link_down(int cluster, string what);
    env.check(!tb_link_pkg::ready[cluster], $sformatf("link of cluster %0d came up before the %s, so the case was missed",
                                                       cluster, what));
  endfunction
endclass

// TAP RESETS WITH A CHAIN OPENED OVER REGACC, AND A NETWORK WRITE OVER ENABLE
// The chain stays open through trst_n and through a reset by tms, and START and PROGRAM stay
// refused from either side until an UPDATE over REGACC. An ENABLE write served between the
// Capture-DR and the Update-DR of a NETWORK scan is overwritten by the scan's mask.
class test_meet_tap_reset extends tb_tap_test;
  localparam bit [15:0] REG_FUSE_CTRL = 16'h0400;

  virtual task body();
    int list[$];
    int cluster;
    bit [31:0] word;
    bit [31:0] open_word;

    process::self().srandom(env.seed);
    open_tap();
    standard_setup();
    short_list(list);
    env.enable_only(list);
    cluster = $urandom_range(N_CLUSTERS - 1);
    open_word = 32'h2 | 32'(cluster) << 8 | 32'(table_length(env.types, cluster)) << 16;

    jtag.write(REG_CHAIN_CTRL, 32'(CHAIN_OPEN_ALL) | 32'(cluster) << 8);
    wait_chain_idle();
    apb_expect(REG_CHAIN_CTRL, open_word, "CHAIN_CTRL after an OPEN_ALL over REGACC");

    jtag.trst(8);
    jtag.reset_tms();
    still_open(open_word, "trst_n");
    jtag.reset_tms();
    still_open(open_word, "a reset by tms");

    jtag.write(REG_CHAIN_CTRL, 32'(CHAIN_UPDATE) | 32'(cluster) << 8);
    wait_chain_idle();
    apb_expect(REG_CHAIN_CTRL, open_word & ~32'h2, "CHAIN_CTRL after UPDATE over REGACC");
    env.apb.read(REG_ERROR, word);
    env.check(word == 0, $sformatf("ERROR %0d after the UPDATE", word));
    for (int m = 0; m < N_MEMS; m++) env.active[tb_env::number(cluster, m)] = '0;

    network_meets_enable();
    env.enable_only(list);
    run_and_check(CTRL_ALL);
    close_tap();
  endtask

  task still_open(bit [31:0] open_word, string what);
    bit [31:0] word;
    apb_expect(REG_CHAIN_CTRL, open_word, {"CHAIN_CTRL after ", what});
    tap_expect(REG_CHAIN_CTRL, open_word, {"CHAIN_CTRL after ", what});
    env.apb.write(REG_CTRL, CTRL_START | CTRL_ARRAY, 1);
    expect_code(ERR_BUSY, {"START over APB after ", what});
    jtag.write(REG_CTRL, CTRL_START | CTRL_ARRAY, 1);
    expect_code(ERR_BUSY, {"START over REGACC after ", what});
    env.apb.write(REG_FUSE_CTRL, 32'h1, 1);
    expect_code(ERR_BUSY, {"PROGRAM over APB after ", what});
    jtag.write(REG_FUSE_CTRL, 32'h1, 1);
    expect_code(ERR_BUSY, {"PROGRAM over REGACC after ", what});
    env.apb.read(REG_STATUS, word);
    env.check(!word[STATUS_BUSY] && !word[STATUS_FUSE_BUSY], $sformatf("STATUS 0x%08h after %s", word, what));
  endtask

  task expect_code(error_e code, string what);
    bit [31:0] word;
    env.apb.read(REG_ERROR, word);
    env.check(word[3:0] == code, $sformatf("ERROR %0d after %s, expected %0d", word[3:0], what, code));
    env.apb.write(REG_ERROR, 32'h0);
  endtask

  // The APB write is made in Shift-DR and must complete before the scan leaves Exit1-DR.
  task network_meets_enable();
    bit [31:0] masks[MAX_CLUSTERS];
    bit [31:0] other;
    bit [31:0] expected;
    bit [31:0] word;
    tb_segment_t seen[int];
    bit [MAX_CLUSTERS-1:0] sibs;
    int cluster = $urandom_range(N_CLUSTERS - 1);
    bit [MAX_CLUSTERS-1:0] open_one = MAX_CLUSTERS'(1) << cluster;
    bit in_time = 0;
    int polls = 0;

    foreach (masks[c]) masks[c] = env.enables[c];
    jtag.net_scan(open_one, masks, seen, sibs);
    masks[cluster] = $urandom & present_mask();
    other = ~masks[cluster] & present_mask();
    expected = masks[cluster];
    fork
      jtag.net_scan(open_one, masks, seen, sibs);
      begin
        while (jtag.state != TAP_SHIFT_DR) @(negedge env.sys.clk);
        env.apb.write(REG_ENABLE + 16'(4 * cluster), other);
        in_time = jtag.state inside {TAP_SHIFT_DR, TAP_EXIT1_DR};
      end
    join
    env.check(in_time, "the scan reached Update-DR before the ENABLE write completed, so the case was missed");
    // the write crosses on tck, so tck keeps running in Run-Test/Idle
    do begin
      jtag.idle(4);
      env.apb.read(REG_ENABLE + 16'(4 * cluster), word);
      polls++;
    end while (word != expected && polls < 100);
    env.check(word == expected, $sformatf("ENABLE[%0d] 0x%08h after the NETWORK scan, expected its mask 0x%08h (the APB write was 0x%08h)",
                                          cluster, word, expected, other));
    env.idle(200);
    apb_expect(REG_ENABLE + 16'(4 * cluster), expected, $sformatf("ENABLE[%0d] 200 cycles after the scan", cluster));
    jtag.net_scan('0, masks, seen, sibs);
    env.idle(200);
  endtask

  task wait_chain_idle();
    bit [31:0] word;
    int polls = 0;
    do begin
      env.apb.read(REG_CHAIN_CTRL, word);
      polls++;
    end while (word[0] && polls < 500);
    env.check(!word[0], "chain still busy");
  endtask
endclass

// CLEARS THAT MEET A NEW ERROR
// An unknown opcode injected on a cluster's upstream link records ERR_LINK a fixed number of
// cycles after the beat. That cycle is found from the irq pin of a reference fault, with the pin
// timed against a RELEASE, whose repair_done rises in the cycle after the write completes. A write
// of 1 to IRQ_STATUS[1] in the cycle of the new code leaves the bit set and one a cycle later
// clears it. An ERROR clear in that cycle keeps the new code when ERROR was zero and loses it when
// ERROR held an earlier code.
class test_meet_clear_set extends tb_link_test;
  localparam bit [15:0] REG_FUSE_CTRL = 16'h0400;
  int offset;  // pin samples after the cycle the specification names
  int lag;  // cycles from the injected beat to the new code

  virtual task body();
    int cluster;

    process::self().srandom(env.seed);
    pick_memories();
    cluster = $urandom_range(N_CLUSTERS - 1);
    calibrate();
    env.apb.write(REG_IRQ_EN, 32'h2);
    reference(cluster);
    for (int d = lag - 1; d <= lag + 1; d++) begin
      trial(cluster, REG_IRQ_STATUS, 0, d);
      trial(cluster, REG_ERROR, 0, d);
      trial(cluster, REG_ERROR, 1, d);
    end
    expect_faults(32'(1) << cluster, "the injected beats");
    env.apb.write(REG_IRQ_EN, 32'h0);
    env.apb.write(REG_IRQ_STATUS, 32'h7);
    env.apb.write(REG_ERROR, 32'h0);
    checked_run();
  endtask

  task calibrate();
    bit slverr;
    longint unsigned completed = 0;
    longint unsigned risen = 0;
    env.check(env.sys.repair_done === 1'b0, "repair_done high before any RELEASE, so the pins cannot be timed");
    fork
      begin
        env.apb.write_at(REG_CTRL, CTRL_RELEASE, 0, slverr);
        completed = cycle;
      end
      repeat (200) begin
        @(env.sys.cb);
        if (risen == 0 && env.sys.cb.repair_done === 1'b1) risen = cycle;
      end
    join
    env.check(!slverr && env.apb.last_wait == 2, $sformatf("RELEASE write: PSLVERR %0d, %0d wait states", slverr,
                                                           env.apb.last_wait));
    env.check(risen != 0, "repair_done never rose after RELEASE");
    offset = int'(risen) - int'(completed) - 1;
    $display("[%0d] RELEASE completed in %0d, repair_done sampled high in %0d", cycle, completed, risen);
  endtask

  task inject_at(int cluster, longint unsigned at);
    link_beat_t beats[$];
    beats.push_back(beat(1, 30));
    while (cycle < at) @(env.sys.cb);
    env.inject_beats(1, cluster, beats);
  endtask

  task reference(int cluster);
    bit [31:0] word;
    longint unsigned at;
    longint unsigned risen = 0;
    env.apb.write(REG_ERROR, 32'h0);
    env.apb.write(REG_IRQ_STATUS, 32'h7);
    at = cycle + 30;
    fork
      inject_at(cluster, at);
      repeat (200) begin
        @(env.sys.cb);
        if (risen == 0 && env.sys.cb.irq === 1'b1) risen = cycle;
      end
    join
    env.check(risen != 0, "irq never rose after the injected beat");
    lag = int'(risen) - offset - 1 - int'(at);
    $display("[%0d] beat injected at %0d, irq sampled high in %0d, code recorded %0d cycles after the beat", cycle,
             at, risen, lag);
    env.apb.read(REG_ERROR, word);
    env.check(word == ERR_LINK, $sformatf("ERROR %0d after an unknown opcode upstream", word));
    env.apb.read(REG_IRQ_STATUS, word);
    env.check(word[1], $sformatf("IRQ_STATUS 0x%08h after an unknown opcode upstream", word));
  endtask

  task trial(int cluster, bit [15:0] addr, bit earlier_code, int d);
    bit [31:0] word;
    bit slverr;
    longint unsigned at;
    longint unsigned completed = 0;
    string what = $sformatf("%s clear %0d cycles after the beat (code at %0d)%s", addr == REG_ERROR ? "ERROR" :
                            "IRQ_STATUS[1]", d, lag, earlier_code ? " with ERROR holding a code" : "");
    env.apb.write(REG_ERROR, 32'h0);
    env.apb.write(REG_IRQ_STATUS, 32'h7);
    if (earlier_code) begin
      env.apb.write(REG_FUSE_CTRL, 32'h0, 1);
      env.apb.read(REG_ERROR, word);
      env.check(word == ERR_NOT_BUILT, $sformatf("ERROR %0d after a fuse register write, expected %0d", word,
                                                 ERR_NOT_BUILT));
    end
    at = cycle + 30;
    fork
      inject_at(cluster, at);
      begin
        env.apb.write_at(addr, addr == REG_ERROR ? 32'h0 : 32'h2, at + longint'(d), slverr);
        completed = cycle;
      end
    join
    env.idle(20);
    env.check(!slverr && completed == at + longint'(d), $sformatf("%s: the write completed in %0d, meant for %0d", what,
                                                                  completed, at + longint'(d)));
    if (addr == REG_IRQ_STATUS) begin
      env.apb.read(REG_IRQ_STATUS, word);
      env.check(word[1] == (d <= lag), $sformatf("%s: IRQ_STATUS 0x%08h", what, word));
      return;
    end
    env.apb.read(REG_ERROR, word);
    if (earlier_code)
      env.check(word == (d < lag ? ERR_LINK : ERR_NONE), $sformatf("%s: ERROR %0d", what, word));
    else
      env.check(word == (d <= lag ? ERR_LINK : ERR_NONE), $sformatf("%s: ERROR %0d", what, word));
  endtask
endclass

// DIAG WRITTEN DURING A RUN, AND RESETS DURING A DIAGNOSIS RUN
// DIAG and phase bits written with only PSTRB[1] set during a run without DIAG are taken, the
// run logs nothing, and the next START written with only PSTRB[0] set runs in diagnosis with
// those phases, its log equal to the model's. A cluster reset during a diagnosis run leaves the
// words logged before it and clears that cluster's records. A hub reset then empties the log
// and zeroes its counters, and the words still buffered in the cluster never arrive.
class test_meet_diag extends tb_diag_test;
  int list[$];

  virtual task body();
    bit [31:0] phases_next = CTRL_ARRAY | CTRL_VERIFY | CTRL_DIAG;
    bit done;

    process::self().srandom(env.seed);
    standard_setup();
    open_tap();
    clear_log();
    pick_memories(5, list);
    env.enable_only(list);
    foreach (list[k]) random_faults(list[k]);

    predict_run(CTRL_ALL);
    fork
      run_predicted(CTRL_ALL, 1_000_000, 0);
      phase_write(phases_next);
    join
    read_log();
    env.check(log.size() == 0 && log_overflow == 0, $sformatf("%0d entries logged by a run started without DIAG",
                                                              log.size() + log_overflow));

    // START alone runs in diagnosis
    foreach (srams[num]) srams[num].scramble_contents();
    build_model();
    model.predict_all(phase_sel(phases_next));
    foreach (srams[num]) srams[num].ops.delete();
    env.run_start = cycle;
    env.apb.write(REG_CTRL, CTRL_START, 0, 4'h1);
    env.wait_done(4_000_000, done);
    if (!done) return;
    for (int c = 0; c < N_CLUSTERS; c++)
      for (int m = 0; m < N_MEMS; m++) begin
        int num = tb_env::number(c, m);
        mem_result_t seen;
        env.read_result(num, seen);
        env.check(seen == model.outcome[c][m].result, $sformatf("memory %s result %s, model %s",
                                                                tb_scoreboard::mem_name(num), seen.verdict.name(),
                                                                model.outcome[c][m].result.verdict.name()));
        env.active[num] = model.outcome[c][m].final_state;
      end
    read_log();
    expect_run(0);
    compare_log("diagnosis run started by START alone");
    env.check(expected.received > 0, "no failing word in the diagnosis run");

    cluster_reset_in_diagnosis();
    hub_reset_in_diagnosis();
    close_tap();
  endtask

  task phase_write(bit [31:0] phases_next);
    bit [31:0] word;
    int waited = 0;
    bit running = 0;
    while (!running && waited++ < 200_000) begin
      @(negedge env.links.clk);
      for (int c = 0; c < N_CLUSTERS; c++) if (cmd_now[c].lane_valid != '0) running = 1;
    end
    env.check(running, "no group ran, so the phase write never met the run");
    env.apb.write(REG_CTRL, CTRL_START | CTRL_ABORT | phases_next, 0, 4'h2);
    env.apb.read(REG_CTRL, word);
    env.check(word == phases_next, $sformatf("CTRL 0x%08h after a phase write during the run, expected 0x%08h", word,
                                             phases_next));
    env.apb.read(REG_ERROR, word);
    env.check(word == 0, $sformatf("ERROR %0d after a phase write during the run", word));
    env.apb.read(REG_STATUS, word);
    env.check(word[STATUS_BUSY], $sformatf("STATUS 0x%08h after the phase write, expected the run still busy", word));
  endtask

  // The log keeps the words that arrived before the reset, as the first words of the model's, and
  // neither the buffered words nor a cut-off UP_DIAG are stored or counted. Every small memory of
  // the cluster runs, in index order, and the one with the stuck bit, in the middle, is logging
  // when the reset comes. The reset clears the cluster's records, so that memory and those that
  // finished before it read NOT_TESTED with every field zero. A later one reads the model's record
  // only if its DN_LAUNCH left the hub once the link was ready again. LINK_STATUS counts the lost
  // lane as ABORTED and every other lane with its own verdict.
  task cluster_reset_in_diagnosis();
    int cluster = list[0] / MAX_MEMS;
    int num;
    int all[$];
    int members[$];
    bit [31:0] word;
    net_status_t status;
    net_status_t want;
    int polls = 0;
    int relaunched = 0;
    bit done;

    short_list(all);
    foreach (all[k]) if (all[k] / MAX_MEMS == cluster) members.push_back(all[k]);
    members.sort();
    num = members[members.size()/2];
    env.clear_faults();
    stuck_bit(num, 0);
    env.enable_only(members);
    clear_log();
    foreach (srams[n]) srams[n].scramble_contents();
    build_model();
    model.predict_all(phase_sel(CTRL_ARRAY));
    env.apb.write(REG_CTRL, CTRL_START | CTRL_ARRAY | CTRL_DIAG);
    do begin
      env.idle(20);
      env.apb.read(REG_DIAG_COUNT, word);
      polls++;
    end while (word < 8 && polls < 4000);
    env.check(word >= 8, $sformatf("DIAG_COUNT %0d long after the diagnosis START", word));
    env.apb.read(REG_LINK_STATUS + 16'(4 * cluster), word);
    env.check(word[1], $sformatf("LINK_STATUS[%0d] 0x%04h before the reset, so no group was cut off", cluster,
                                 word[15:0]));

    env.pulse_reset(BLOCK_CLUSTER, cluster, 0, 6);
    env.wait_done(400_000, done);
    if (!done) return;
    env.idle(2000);
    read_log();
    expected.clear();
    expected.add_memory(model.outcome[cluster][num%MAX_MEMS]);
    env.check(log.size() >= 8 && log.size() < expected.entries.size() && log_overflow == 0 && log_collide == 0,
              $sformatf("log after a cluster reset: %0d entries of the model's %0d, overflow %0d, collide %0d",
                        log.size(), expected.entries.size(), log_overflow, log_collide));
    foreach (log[i]) begin
      tj_log_entry_t want_entry;
      if (i >= expected.entries.size()) break;
      want_entry = expected.entries[i];
      if (!(log[i].number == want_entry.number && log[i].phase == want_entry.phase && log[i].addr == want_entry.addr &&
            log[i].vec == want_entry.vec)) begin
        env.fail($sformatf("after a cluster reset, entry %0d is %s, model %s", i, tj_diag_model::entry_text(log[i]),
                           tj_diag_model::entry_text(want_entry)));
        break;
      end
    end

    // records after the reset
    foreach (members[k]) begin
      int m = members[k] % MAX_MEMS;
      bit [31:0] want_word = 0;
      if (m > num % MAX_MEMS && launched_after_ready(cluster, m)) begin
        want_word = 32'(model.outcome[cluster][m].result);
        relaunched++;
      end
      env.apb.read(result_addr(cluster, m), word);
      env.check(word == want_word, $sformatf("RESULT[%0d][%0d] 0x%08h after a cluster reset in a diagnosis run, expected 0x%08h",
                                             cluster, m, word, want_word));
    end
    $display("[%0d] memory %s logging at the reset, %0d of the %0d memories of cluster %0d launched again once the link was ready",
             cycle, tb_scoreboard::mem_name(num), relaunched, members.size(), cluster);

    want = '0;
    want.ready = 1'b1;
    want.fault = 1'b1;
    want.any_other = 1'b1;
    want.finished = 6'(members.size());
    env.apb.read(REG_LINK_STATUS + 16'(4 * cluster), word);
    status = net_status_t'(word[15:0]);
    env.check(word[31:16] == 0 && status == want, $sformatf("LINK_STATUS[%0d] 0x%04h after the reset, expected 0x%04h",
                                                            cluster, word[15:0], 16'(want)));
    env.apb.read(REG_ERROR, word);
    env.check(word == ERR_LINK, $sformatf("ERROR %0d after a cluster reset in a diagnosis run", word));
    env.apb.write(REG_ERROR, 32'h0);
    env.apb.read(REG_LINK_FAULT, word);
    env.check(word == 32'(1) << cluster, $sformatf("LINK_FAULT 0x%08h after a reset of cluster %0d", word, cluster));
    env.wait_ready();
  endtask

  // A DN_LAUNCH naming the memory left the hub after the link's latest UP_READY reached it.
  function bit launched_after_ready(int cluster, int mem);
    tb_message_t seen[$];
    messages(down_log[cluster], seen);
    foreach (seen[k]) begin
      dn_launch_t launch;
      if (seen[k].op != int'(DN_LAUNCH) || seen[k].cycle - longint'(env.stages_down(cluster)) <=
          tb_link_pkg::ready_since[cluster])
        continue;
      launch = dn_launch_t'(seen[k].payload[DN_LAUNCH_W-1:0]);
      for (int l = 0; l < LANES; l++) if (launch.lane_valid[l] && int'(launch.lane_mem[l]) == mem) return 1;
    end
    return 0;
  endfunction

  // A data bit stuck at one slows the march to one operation per UP_DIAG, so the group is
  // still running, with words buffered, when the reset comes.
  task hub_reset_in_diagnosis();
    int num = list[0];
    bit [31:0] word;
    int polls = 0;
    mem_result_t seen;

    env.clear_faults();
    stuck_bit(num, 0);
    env.enable_only('{num});
    clear_log();
    env.apb.write(REG_CTRL, CTRL_START | CTRL_ARRAY | CTRL_DIAG);
    do begin
      env.idle(20);
      env.apb.read(REG_DIAG_COUNT, word);
      polls++;
    end while (word < 8 && polls < 2000);
    env.check(word >= 8, $sformatf("DIAG_COUNT %0d long after the diagnosis START", word));
    env.apb.read(REG_STATUS, word);
    env.check(word[STATUS_BUSY], "the diagnosis run ended before the hub reset, so the case was missed");

    env.drive_reset(BLOCK_HUB, 0, 1'b0);
    env.idle(4);
    env.drive_reset(BLOCK_HUB, 0, 1'b1);
    env.idle(2);
    read_log();
    env.check(log.size() == 0 && log_overflow == 0 && log_collide == 0,
              $sformatf("log after a hub reset: %0d entries, overflow %0d, collide %0d", log.size(), log_overflow,
                        log_collide));
    env.wait_ready();
    env.idle(3000);
    read_log();
    env.check(log.size() == 0 && log_overflow == 0 && log_collide == 0,
              $sformatf("log 3,000 cycles after the links came back: %0d entries, overflow %0d, collide %0d",
                        log.size(), log_overflow, log_collide));
    env.read_result(num, seen);
    env.check(seen.verdict == VERDICT_ABORTED, $sformatf("memory %s reads %s after a hub reset in its group",
                                                         tb_scoreboard::mem_name(num), seen.verdict.name()));
    env.apb.read(REG_STATUS, word);
    env.check(!word[STATUS_BUSY] && !word[STATUS_DONE], $sformatf("STATUS 0x%08h after the hub reset", word));
  endtask
endclass

// TEST SELECTION
function automatic tb_test create_meet_test(string name);
  case (name)
    "meet_program_open": begin
      test_meet_program_open t = new();
      return t;
    end
    "meet_table_open": begin
      test_meet_table_open t = new();
      return t;
    end
    "meet_two_chains": begin
      test_meet_two_chains t = new();
      return t;
    end
    "meet_held_reset": begin
      test_meet_held_reset t = new();
      return t;
    end
    "meet_open_group": begin
      test_meet_open_group t = new();
      return t;
    end
    "meet_result_start": begin
      test_meet_result_start t = new();
      return t;
    end
    "meet_regacc_chain": begin
      test_meet_regacc_chain t = new();
      return t;
    end
    "meet_hub_reset_pass": begin
      test_meet_hub_reset_pass t = new();
      return t;
    end
    "meet_cluster_reset_pass": begin
      test_meet_cluster_reset_pass t = new();
      return t;
    end
    "meet_program_first": begin
      test_meet_program_first t = new();
      return t;
    end
    "meet_run_release": begin
      test_meet_run_release t = new();
      return t;
    end
    "meet_release_open": begin
      test_meet_release_open t = new();
      return t;
    end
    "meet_boot_busy": begin
      test_meet_boot_busy t = new();
      return t;
    end
    "meet_tap_reset": begin
      test_meet_tap_reset t = new();
      return t;
    end
    "meet_clear_set": begin
      test_meet_clear_set t = new();
      return t;
    end
    "meet_diag": begin
      test_meet_diag t = new();
      return t;
    end
    default: return null;
  endcase
endfunction
