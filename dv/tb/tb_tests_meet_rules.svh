// WRITES IN THE CYCLE OF A SET
// A clear is placed by write_at so that it completes one cycle before, in and one cycle after
// the cycle in which a status bit or an error code is set. That cycle is taken from the irq
// pin of the same run, which follows a status bit by one cycle, so every trial shows where its
// clear really landed. The pins are timed against a RELEASE write: repair_done rises in the
// cycle after the write completes, and the collars of a busy cluster leave the busy state
// Sd + 6 cycles after it.
class tb_cycle_test extends tb_fuse_test;
  int offset;  // pin samples after the cycle the specification names
  longint unsigned rises[$];  // cycles in which irq was seen rising
  int placed[3];  // clears before, in and after the set cycle

  // IRQ MONITOR
  task watch_irq();
    bit was_high = 0;
    forever begin
      @(env.sys.cb);
      if (env.sys.cb.irq === 1'b1 && !was_high) rises.push_back(cycle);
      was_high = env.sys.cb.irq === 1'b1;
    end
  endtask

  function longint unsigned first_rise(longint unsigned from);
    foreach (rises[k]) if (rises[k] >= from) return rises[k];
    return 0;
  endfunction

  // The cycle in which the bit behind the first irq rise from a cycle on was set, 0 if none.
  function longint unsigned set_cycle(longint unsigned from, string what);
    longint unsigned rise = first_rise(from);
    env.check(rise != 0, $sformatf("%s: irq never rose", what));
    return rise == 0 ? 0 : rise - 1 - longint'(offset);
  endfunction

  // Where a clear landed against the set, as -1, 0 or 1.
  function int side_of(longint unsigned completed, longint unsigned set_at);
    int side = completed < set_at ? -1 : completed == set_at ? 0 : 1;
    placed[side+1]++;
    return side;
  endfunction

  // Each kind of trial must have put a clear before, in and after the set cycle.
  function void check_placed(string what);
    env.check(placed[0] != 0 && placed[1] != 0 && placed[2] != 0,
              $sformatf("%s: %0d clears before, %0d in and %0d after the set cycle, so a case was missed", what,
                        placed[0], placed[1], placed[2]));
    $display("[%0d] %s: %0d clears before, %0d in and %0d after the set cycle", cycle, what, placed[0], placed[1],
             placed[2]);
    placed = '{0, 0, 0};
  endfunction

  task timed_write(bit [15:0] addr, bit [31:0] data, longint unsigned at, output longint unsigned completed);
    bit slverr;
    env.apb.write_at(addr, data, at, slverr);
    completed = cycle;
    env.check(!slverr && env.apb.last_wait == 2, $sformatf("write 0x%04h: PSLVERR %0d, %0d wait states", addr, slverr,
                                                           env.apb.last_wait));
  endtask

  // PIN TIMING
  // The collars of the cluster must be busy and its link ready. With repair_done low the pin
  // must agree with the collars.
  task calibrate(int cluster);
    int num = tb_env::number(cluster, 0);
    virtual tb_func_if collar_if = func_vifs[num];
    bit pin_low = env.sys.repair_done === 1'b0;
    longint unsigned completed = 0;
    longint unsigned risen = 0;
    longint unsigned freed = 0;

    env.check(collar_if.busy === 1'b1, $sformatf("memory %s not busy before RELEASE, so the pins cannot be timed",
                                            tb_scoreboard::mem_name(num)));
    fork
      timed_write(REG_CTRL, CTRL_RELEASE, 0, completed);
      repeat (200) begin
        @(env.sys.cb);
        if (risen == 0 && env.sys.cb.repair_done === 1'b1) risen = cycle;
      end
      repeat (200) begin
        @(collar_if.cb);
        if (freed == 0 && collar_if.cb.busy === 1'b0) freed = cycle;
      end
    join
    env.check(freed != 0, $sformatf("memory %s still busy 200 cycles after RELEASE", tb_scoreboard::mem_name(num)));
    offset = int'(freed) - int'(completed) - env.stages_down(cluster) - 6;
    if (pin_low)
      env.check(risen != 0 && int'(risen) - int'(completed) - 1 == offset,
                $sformatf("RELEASE completed in %0d, repair_done sampled high in %0d and the collars free in %0d",
                          completed, risen, freed));
    $display("[%0d] RELEASE completed in %0d, collars of cluster %0d sampled free in %0d, repair_done high in %0d",
             cycle, completed, cluster, freed, risen);
  endtask

  // A cluster reset alone leaves the collars of that cluster busy until the next RELEASE.
  task hold_collars(int cluster);
    bit [31:0] word;
    int losses = tb_link_pkg::link_losses[cluster];
    int waited = 0;
    env.pulse_reset(BLOCK_CLUSTER, cluster, 0, 4);
    while (tb_link_pkg::link_losses[cluster] == losses && waited++ < 2000) env.idle(1);
    env.check(tb_link_pkg::link_losses[cluster] != losses, $sformatf("cluster %0d reset but its link never dropped",
                                                                      cluster));
    env.wait_ready();
    env.apb.read(REG_ERROR, word);
    env.check(word == ERR_LINK, $sformatf("ERROR %0d after a reset of cluster %0d", word, cluster));
    env.apb.write(REG_ERROR, 32'h0);
  endtask

  // The pins are timed in the build at hand: in a build without fuses every collar is busy
  // until the first RELEASE, and in one with fuses one cluster is reset after boot.
  task time_pins(int cluster);
    if (HAS_OPTIONS) hold_collars(cluster);
    else env.check(env.sys.repair_done === 1'b0, "repair_done high before any RELEASE");
    calibrate(cluster);
  endtask
endclass

// RUN END AND A CLEAR OF IRQ_STATUS[0]
// A run of fault-free memories lasts the same number of cycles from its START write every
// time, so the clear of IRQ_STATUS[0] is placed from a reference run. A clear in the cycle the
// bit is set leaves it set, and one a cycle later clears it.
class test_meet_irq_done extends tb_cycle_test;
  longint unsigned lag;  // cycles from the START write to the set

  virtual task body();
    int list[$];
    bit [31:0] phases = CTRL_SPARE | CTRL_ARRAY | CTRL_VERIFY;

    process::self().srandom(env.seed);
    fork
      watch_irq();
    join_none
    time_pins($urandom_range(N_CLUSTERS - 1));
    standard_setup();
    small_memories(list);
    list.shuffle();
    while (list.size() > 3) void'(list.pop_back());
    env.enable_only(list);
    env.clear_faults();
    env.apb.write(REG_IRQ_EN, 32'h1);

    trial(phases, 0, 1);
    for (int d = -1; d <= 1; d++) trial(phases, d, 0);
    check_placed("IRQ_STATUS[0] clears at the end of a run");
    env.apb.write(REG_IRQ_EN, 32'h0);
    env.apb.write(REG_IRQ_STATUS, 32'h7);
    run_and_check(CTRL_ALL);
  endtask

  task trial(bit [31:0] phases, int d, bit reference);
    bit [31:0] word;
    bit done;
    longint unsigned started;
    longint unsigned completed;
    longint unsigned set_at;
    string what;

    env.apb.write(REG_IRQ_STATUS, 32'h7);
    predict_run(phases);
    env.start(phases);
    started = cycle;
    if (!reference) timed_write(REG_IRQ_STATUS, 32'h1, started + lag + longint'(d), completed);
    env.wait_done(200_000, done);
    if (!done) return;
    check_results(phases);
    set_at = set_cycle(started + 1, "run end");
    if (set_at == 0) return;

    env.apb.read(REG_IRQ_STATUS, word);
    if (reference) begin
      lag = set_at - started;
      env.check(word[0], $sformatf("IRQ_STATUS 0x%08h after a run", word));
      $display("[%0d] START completed in %0d, IRQ_STATUS[0] set in %0d", cycle, started, set_at);
      return;
    end
    what = $sformatf("IRQ_STATUS[0] clear completed in %0d, set in %0d", completed, set_at);
    env.check(word[0] == (side_of(completed, set_at) <= 0), $sformatf("%s: IRQ_STATUS 0x%08h", what, word));
  endtask
endclass

// BOOT END AND THE LOADER'S CODE AGAINST CLEARS
// Every boot of one fuse image lasts the same number of cycles from the reset, so clears are
// placed from a reference boot. IRQ_STATUS[2] is set when repair_done rises, and a clear in
// that cycle leaves it set. The image holds a pass with a bad CRC, so the loader records
// ERR_FUSE_CRC during its walk. An ERROR clear in that cycle keeps the code when ERROR was
// zero and loses it when ERROR held a code from a START refused during the boot.
class test_meet_boot_clear extends tb_cycle_test;
  longint unsigned done_lag;  // cycles from the reset to the set of IRQ_STATUS[2]
  longint unsigned code_lag;  // cycles from the reset to ERR_FUSE_CRC
  bit [31:0] ctrl_start = CTRL_START | CTRL_ARRAY;

  virtual task body();
    bit ok;
    int list[$];
    repair_state_t merged[int];
    bit [tb_fuse_pkg::FUSE_BITS-1:0] image;

    require_fuse(ok);
    if (!ok) return;
    wait_boot();
    process::self().srandom(env.seed);
    fork
      watch_irq();
    join_none
    time_pins($urandom_range(N_CLUSTERS - 1));
    standard_setup();

    // pass 0 keeps its records, pass 1 gets a record bit flipped
    new_store();
    random_passes(12, 2);
    env.check(store.passes.size() == 2, "two passes prepared");
    if (store.passes.size() != 2) return;
    image = store.image;
    image[store.passes[1].start+32+5] ^= 1'b1;
    preset(image);
    env.check(store.valid_passes() == 1 && store.bad_passes() == 1, "the damaged image walks as one good pass");
    store.merge(merged);

    done_trial(0, 1);
    for (int d = -1; d <= 1; d++) done_trial(d, 0);
    check_placed("IRQ_STATUS[2] clears at the end of a boot");

    code_trial(0, 0, 1);
    for (int d = -1; d <= 1; d++) code_trial(d, 0, 0);
    check_placed("ERROR clears against the loader's code, ERROR zero");
    for (int d = -1; d <= 1; d++) code_trial(d, 1, 0);
    check_placed("ERROR clears against the loader's code, ERROR holding a code");

    check_registers(merged, "boot after the clears");
    small_memories(list);
    env.enable_only(list);
    run_and_check(CTRL_ALL);
  endtask

  task boot_start(bit [31:0] irq_enable);
    tb_fuse_pkg::clear_logs();
    reset_pulse();
    env.apb.write(REG_IRQ_EN, irq_enable);
  endtask

  task boot_end();
    bit done;
    wait_repair_done(4 * BOOT_LIMIT, done);
    env.idle(20);
    restore_setup();
  endtask

  task done_trial(int d, bit reference);
    bit [31:0] word;
    longint unsigned completed;
    longint unsigned set_at;

    boot_start(32'h4);
    if (!reference) timed_write(REG_IRQ_STATUS, 32'h4, release_cycle + done_lag + longint'(d), completed);
    boot_end();
    set_at = set_cycle(release_cycle + 1, "boot end");
    if (set_at == 0) return;
    env.apb.read(REG_IRQ_STATUS, word);
    if (reference) begin
      done_lag = set_at - release_cycle;
      env.check(word[2], $sformatf("IRQ_STATUS 0x%08h after a boot", word));
      $display("[%0d] reset ended after %0d, IRQ_STATUS[2] set in %0d", cycle, release_cycle, set_at);
    end else begin
      env.check(word[2] == (side_of(completed, set_at) <= 0),
                $sformatf("IRQ_STATUS[2] clear completed in %0d, set in %0d: IRQ_STATUS 0x%08h", completed, set_at,
                          word));
    end
    env.apb.write(REG_ERROR, 32'h0);
  endtask

  task code_trial(int d, bit earlier, bit reference);
    bit [31:0] word;
    longint unsigned from;
    longint unsigned completed;
    longint unsigned set_at;
    int side;

    boot_start(32'h2);
    from = cycle;
    if (earlier) begin
      env.apb.write(REG_CTRL, ctrl_start, 1);
      env.apb.read(REG_ERROR, word);
      env.check(word == ERR_BUSY, $sformatf("ERROR %0d after START during boot", word));
      env.apb.write(REG_IRQ_STATUS, 32'h2);
      from = cycle + 2;
    end
    if (!reference) timed_write(REG_ERROR, 32'h0, release_cycle + code_lag + longint'(d), completed);
    boot_end();
    set_at = set_cycle(from, "bad pass at boot");
    if (set_at == 0) return;
    env.apb.read(REG_ERROR, word);
    if (reference) begin
      code_lag = set_at - release_cycle;
      env.check(word == ERR_FUSE_CRC, $sformatf("ERROR %0d after a boot with a bad pass", word));
      $display("[%0d] reset ended after %0d, ERR_FUSE_CRC recorded in %0d", cycle, release_cycle, set_at);
    end else begin
      side = side_of(completed, set_at);
      env.check(word == ((earlier ? side < 0 : side <= 0) ? ERR_FUSE_CRC : ERR_NONE),
                $sformatf("ERROR clear completed in %0d, code in %0d, ERROR %s before: ERROR %0d", completed, set_at,
                          earlier ? "busy" : "zero", word));
    end
    env.apb.write(REG_ERROR, 32'h0);
  endtask
endclass

// THE FUSE CONTROLLER'S CODE AGAINST ERROR CLEARS
// With four passes in the array a program pass ends after its walk with ERR_FUSE_FULL, a
// fixed number of cycles after the PROGRAM write and without blowing a bit, so the pass can be
// repeated. An ERROR clear in the cycle of the code keeps it when ERROR was zero and loses it
// when ERROR held ERR_CONFIG from a refused START.
class test_meet_fuse_clear extends tb_cycle_test;
  longint unsigned lag;  // cycles from the PROGRAM write to the code

  virtual task body();
    bit ok;
    int list[$];

    require_fuse(ok);
    if (!ok) return;
    wait_boot();
    process::self().srandom(env.seed);
    fork
      watch_irq();
    join_none
    time_pins($urandom_range(N_CLUSTERS - 1));
    standard_setup();
    set_pulse_width(8);

    new_store();
    random_passes(8, 4);
    env.check(store.passes.size() == 4, "four passes prepared");
    if (store.passes.size() != 4) return;
    preset(store.image);
    env.apb.write(REG_IRQ_EN, 32'h2);

    trial(0, 0, 1);
    for (int d = -1; d <= 1; d++) trial(d, 0, 0);
    check_placed("ERROR clears against the fuse controller's code, ERROR zero");
    for (int d = -1; d <= 1; d++) trial(d, 1, 0);
    check_placed("ERROR clears against the fuse controller's code, ERROR holding a code");

    env.apb.write(REG_IRQ_EN, 32'h0);
    env.apb.write(REG_IRQ_STATUS, 32'h7);
    small_memories(list);
    env.enable_only(list);
    run_and_check(CTRL_ALL);
  endtask

  // START with a selected section whose first element is above its last.
  task config_code();
    bit [31:0] word;
    env.apb.write(REG_SEC_SPARE, 32'h0000_0205);
    env.apb.write(REG_CTRL, CTRL_START | CTRL_SPARE, 1);
    env.apb.read(REG_ERROR, word);
    env.check(word == ERR_CONFIG, $sformatf("ERROR %0d after START with a bad section", word));
    env.apb.write(REG_SEC_SPARE, {19'b0, env.prog.section[SEC_SPARE].last, 3'b0, env.prog.section[SEC_SPARE].first});
  endtask

  task trial(int d, bit earlier, bit reference);
    bit [31:0] word;
    bit [tb_fuse_pkg::FUSE_BITS-1:0] held = tb_fuse_pkg::contents;
    longint unsigned started;
    longint unsigned completed;
    longint unsigned set_at;
    int side;
    int polls = 0;

    env.apb.write(REG_ERROR, 32'h0);
    if (earlier) config_code();
    env.apb.write(REG_IRQ_STATUS, 32'h7);
    tb_fuse_pkg::clear_logs();
    env.apb.write(REG_FUSE_CTRL, 32'h1);
    started = cycle;
    if (!reference) timed_write(REG_ERROR, 32'h0, started + lag + longint'(d), completed);
    do begin
      env.apb.read(REG_FUSE_STATUS, word);
      polls++;
    end while (word[0] && polls < 2000);
    env.check(word[1] && word[2] && word[3] && word[6:4] == 3'd4,
              $sformatf("FUSE_STATUS 0x%08h after a pass with four passes present, expected refused", word));
    env.check(tb_fuse_pkg::pulses.size() == 0 && tb_fuse_pkg::contents == held, "the refused pass blew a bit");
    env.idle(10);
    set_at = set_cycle(started + 1, "pass with four passes present");
    if (set_at == 0) return;

    env.apb.read(REG_ERROR, word);
    if (reference) begin
      lag = set_at - started;
      env.check(word == ERR_FUSE_FULL, $sformatf("ERROR %0d after a pass with four passes present", word));
      $display("[%0d] PROGRAM completed in %0d, ERR_FUSE_FULL recorded in %0d", cycle, started, set_at);
      return;
    end
    side = side_of(completed, set_at);
    env.check(word == ((earlier ? side < 0 : side <= 0) ? ERR_FUSE_FULL : ERR_NONE),
              $sformatf("ERROR clear completed in %0d, code in %0d, ERROR %0d before: ERROR %0d", completed, set_at,
                        earlier ? ERR_CONFIG : ERR_NONE, word));
  endtask
endclass

// A NETWORK SCAN THAT SHIFTS NOTHING
// The scan goes from Capture-DR through Exit1-DR and Pause-DR to Update-DR without a cycle in
// Shift-DR, so every open segment still holds its captured mask at Update-DR, and that mask is
// written back. ENABLE writes over APB served while the scan waits in Pause-DR are therefore
// overwritten where the SIB is open and kept where it is closed.
class test_meet_network_capture extends tb_tap_test;
  int scans;  // scans with no shift whose APB writes landed between capture and update

  virtual task body();
    int list[$];
    bit [MAX_CLUSTERS-1:0] open_one;

    process::self().srandom(env.seed);
    open_tap();
    standard_setup();
    open_one = MAX_CLUSTERS'(1) << $urandom_range(N_CLUSTERS - 1);
    round(open_one);
    round(MAX_CLUSTERS'((64'd1 << N_CLUSTERS) - 1));
    env.check(scans == 2, $sformatf("%0d of 2 scans without a shift met the APB writes", scans));
    $display("[%0d] %0d scans without a shift met the APB writes", cycle, scans);

    short_list(list);
    env.enable_only(list);
    run_and_check(CTRL_ALL);
    close_tap();
  endtask

  task round(bit [MAX_CLUSTERS-1:0] sibs);
    bit [31:0] masks[MAX_CLUSTERS];
    bit [31:0] written[MAX_CLUSTERS];
    bit [31:0] word;
    tb_segment_t seen[int];
    bit [MAX_CLUSTERS-1:0] sib_seen;
    bit in_time = 0;
    int polls = 0;

    // open the SIBs and put fresh masks in force
    foreach (masks[c]) masks[c] = c < N_CLUSTERS ? $urandom & present_mask() : 32'h0;
    for (int c = 0; c < N_CLUSTERS; c++) begin
      env.apb.write(REG_ENABLE + 16'(4 * c), masks[c]);
      env.enables[c] = masks[c];
    end
    jtag.net_scan(sibs, masks, seen, sib_seen);
    jtag.net_fresh(masks, seen);
    for (int c = 0; c < N_CLUSTERS; c++)
      apb_expect(REG_ENABLE + 16'(4 * c), masks[c], $sformatf("ENABLE[%0d] before the scan", c));

    foreach (written[c]) written[c] = c < N_CLUSTERS ? ~masks[c] & present_mask() : 32'h0;
    fork
      empty_scan(24);
      begin
        while (jtag.state != TAP_PAUSE_DR) @(negedge env.sys.clk);
        for (int c = 0; c < N_CLUSTERS; c++) env.apb.write(REG_ENABLE + 16'(4 * c), written[c]);
        in_time = jtag.state == TAP_PAUSE_DR;
      end
    join
    env.check(in_time, "the scan left Pause-DR before the ENABLE writes completed, so the case was missed");
    if (in_time) scans++;

    // the write crosses on tck, so tck keeps running in Run-Test/Idle
    for (int c = 0; c < N_CLUSTERS; c++) begin
      bit [31:0] expected = sibs[c] ? masks[c] : written[c];
      polls = 0;
      do begin
        jtag.idle(4);
        env.apb.read(REG_ENABLE + 16'(4 * c), word);
        polls++;
      end while (word != expected && polls < 100);
      env.check(word == expected, $sformatf("ENABLE[%0d] 0x%08h after a scan that shifted nothing, SIB open %0d, expected 0x%08h (captured 0x%08h, written over APB 0x%08h)",
                                            c, word, sibs[c], expected, masks[c], written[c]));
      env.enables[c] = expected;
    end
    env.idle(200);
    for (int c = 0; c < N_CLUSTERS; c++)
      apb_expect(REG_ENABLE + 16'(4 * c), env.enables[c], $sformatf("ENABLE[%0d] 200 cycles after the scan", c));

    // close every SIB, writing the masks in force
    foreach (masks[c]) masks[c] = c < N_CLUSTERS ? env.enables[c] : 32'h0;
    jtag.net_scan('0, masks, seen, sib_seen);
    env.idle(200);
  endtask

  // Capture-DR, Exit1-DR, Pause-DR for pause cycles, Exit2-DR, Update-DR and Run-Test/Idle.
  task empty_scan(int pause);
    int shifts = 0;
    if (!jtag.scan_start_ok()) env.fail($sformatf("scan from %s", jtag.state.name()));
    jtag.step(1);
    jtag.step(0);
    env.check(jtag.state == TAP_CAPTURE_DR, $sformatf("TAP in %s, expected Capture-DR", jtag.state.name()));
    jtag.step(1);
    repeat (pause) begin
      jtag.step(0);
      if (jtag.state == TAP_SHIFT_DR) shifts++;
    end
    jtag.step(1);
    jtag.step(1);
    env.check(jtag.state == TAP_UPDATE_DR && shifts == 0, $sformatf("TAP in %s after the scan, %0d shifts",
                                                                    jtag.state.name(), shifts));
    jtag.step(0);
  endtask
endclass

// BOOT REFUSALS WITH NO LINK READY
// Every cluster is held in reset through a chip reset, so the loader waits and no link comes
// up. While the boot is busy the first row of the PSLVERR table that holds decides: START,
// RELEASE and PROGRAM get ERR_BUSY, chain writes and writes to locked registers get PSLVERR
// without a code, and only a RESULT read gets ERR_LINK. None of them takes effect, and the
// boot loads the array once the clusters leave reset.
class test_meet_boot_links extends tb_fuse_test;
  int served;  // requests served while LINK_READY read zero

  virtual task body();
    bit ok;
    bit done;
    int list[$];
    repair_state_t merged[int];

    require_fuse(ok);
    if (!ok) return;
    wait_boot();
    process::self().srandom(env.seed);
    new_store();
    random_passes(16, 2);
    preset(store.image);
    store.merge(merged);
    standard_setup();

    for (int c = 0; c < N_CLUSTERS; c++) env.drive_reset(BLOCK_CLUSTER, c, 1'b0);
    reset_pulse();
    requests();
    env.check(served >= 20, $sformatf("%0d requests served with no link ready", served));
    $display("[%0d] %0d requests served during boot with no link ready", cycle, served);
    for (int c = 0; c < N_CLUSTERS; c++) env.drive_reset(BLOCK_CLUSTER, c, 1'b1);

    wait_repair_done(4 * BOOT_LIMIT, done);
    if (!done) return;
    check_boot_status();
    check_registers(merged, "boot after the requests");
    restore_setup();
    small_memories(list);
    env.enable_only(list);
    foreach (list[k]) random_faults(list[k]);
    run_and_check(CTRL_ALL);
  endtask

  // One write or read, with the PSLVERR and ERROR code it must get, while no link is ready.
  task request(bit write, bit [15:0] addr, bit [31:0] data, bit refused, error_e code, string what);
    bit [31:0] word;
    bit slverr;
    env.apb.access(write, addr, data, word, slverr);
    env.check(slverr == refused && (!refused || write || word == 0),
              $sformatf("%s during boot with no link ready: PSLVERR %0d, read 0x%08h", what, slverr, word));
    env.apb.read(REG_ERROR, word);
    env.check(word == code, $sformatf("ERROR %0d after %s during boot with no link ready, expected %0d", word, what,
                                      code));
    if (word != 0) env.apb.write(REG_ERROR, 32'h0);
    env.apb.read(REG_LINK_READY, word);
    if (word == 0 && !tb_link_pkg::ready[0] && !tb_link_pkg::ready[N_CLUSTERS-1]) served++;
    else env.fail($sformatf("LINK_READY 0x%08h after %s, so the case was missed", word, what));
  endtask

  task requests();
    bit [31:0] word;
    int cluster = $urandom_range(N_CLUSTERS - 1);
    bit [31:0] chain_word = 32'(CHAIN_OPEN) | 32'(cluster) << 8;

    // run control
    request(1, REG_CTRL, CTRL_START | CTRL_ALL, 1, ERR_BUSY, "START");
    request(1, REG_CTRL, CTRL_RELEASE, 1, ERR_BUSY, "RELEASE");
    request(1, REG_CTRL, CTRL_ABORT, 0, ERR_NONE, "ABORT");
    request(1, REG_FUSE_CTRL, 32'h1, 1, ERR_BUSY, "PROGRAM");
    request(1, REG_FUSE_CTRL, 32'h0, 0, ERR_NONE, "FUSE_CTRL with bit 0 clear");

    // chain writes, for a cluster whose link is not ready
    request(1, REG_CHAIN_CTRL, chain_word, 1, ERR_NONE, "CHAIN_CTRL OPEN");
    request(1, REG_CHAIN_CTRL, 32'(CHAIN_UPDATE) | 32'(cluster) << 8, 1, ERR_NONE, "CHAIN_CTRL UPDATE");
    request(1, REG_CHAIN_DATA, 32'hA5C3_5A3C, 1, ERR_NONE, "CHAIN_DATA");

    // locked registers
    request(1, REG_BUDGET, 32'd777, 1, ERR_NONE, "BUDGET");
    request(1, REG_SEC_SPARE, 32'h0000_0101, 1, ERR_NONE, "SEC_SPARE");
    request(1, REG_SEC_ARRAY, 32'h0000_0202, 1, ERR_NONE, "SEC_ARRAY");
    request(1, REG_SEC_VERIFY, 32'h0000_0303, 1, ERR_NONE, "SEC_VERIFY");
    request(1, REG_POLICY, 32'h1, 1, ERR_NONE, "POLICY");
    request(1, REG_BG_TILE + 16'h4, 32'hDEAD_BEEF, 1, ERR_NONE, "BG_TILE[1]");
    request(1, REG_BG_FLAGS + 16'h4, 32'h3, 1, ERR_NONE, "BG_FLAGS[1]");
    request(1, REG_ELEM + 16'h8, 32'h0000_0123, 1, ERR_NONE, "ELEM[2]");
    request(1, REG_TYPE_GEOM, 32'h0000_0000, 1, ERR_NONE, "TYPE_GEOM[0]");
    request(1, REG_TYPE_AUX + 16'h8, 32'h00FF_0000, 1, ERR_NONE, "TYPE_AUX[1]");
    request(1, REG_FUSE_PULSE, 32'd55, 1, ERR_NONE, "FUSE_PULSE");

    // results of clusters whose link is not ready
    for (int c = 0; c < N_CLUSTERS; c++)
      request(0, result_addr(c, 0), 32'h0, 1, ERR_LINK, $sformatf("RESULT[%0d][0] read", c));

    // nothing took effect
    env.apb.read(REG_BUDGET, word);
    env.check(word == 0, $sformatf("BUDGET 0x%08h after a write during boot", word));
    env.apb.read(REG_SEC_SPARE, word);
    env.check(word == 0, $sformatf("SEC_SPARE 0x%08h after a write during boot", word));
    env.apb.read(REG_POLICY, word);
    env.check(word == 0, $sformatf("POLICY 0x%08h after a write during boot", word));
    env.apb.read(REG_ELEM + 16'h8, word);
    env.check(word == 0, $sformatf("ELEM[2] 0x%08h after a write during boot", word));
    env.apb.read(REG_TYPE_GEOM, word);
    env.check(word == tb_env::geom_word(TYPE_RESET[0]), $sformatf("TYPE_GEOM[0] 0x%08h after a write during boot",
                                                                  word));
    env.apb.read(REG_FUSE_PULSE, word);
    env.check(word == 100, $sformatf("FUSE_PULSE %0d after a write during boot", word));
    env.apb.read(REG_CHAIN_CTRL, word);
    env.check(word[2:0] == 0 && int'(word[27:16]) == table_length(env.types, cluster) && int'(word[12:8]) == 0,
              $sformatf("CHAIN_CTRL 0x%08h after chain writes during boot", word));
    env.apb.read(REG_FUSE_STATUS, word);
    env.check(word == 0, $sformatf("FUSE_STATUS 0x%08h after PROGRAM during boot", word));
    env.apb.read(REG_STATUS, word);
    env.check(word[STATUS_BOOT_BUSY] && !word[STATUS_BUSY] && !word[STATUS_DONE] && !word[STATUS_REPAIR_DONE] &&
              !word[STATUS_FUSE_BUSY] && !word[STATUS_ERROR],
              $sformatf("STATUS 0x%08h after the requests, expected boot busy only", word));
    env.check(env.sys.repair_done === 1'b0, "repair_done high after RELEASE during boot");
    env.apb.read(REG_LINK_READY, word);
    env.check(word == 0, $sformatf("LINK_READY 0x%08h after the requests", word));
  endtask
endclass

// LAUNCHES WHILE A RESET CLUSTER'S LINK IS DOWN
// A cluster is held in reset while one of its groups runs, and a RESULT read of it ends at the
// answer time-out, which takes the link down. The group completes with every lane ABORTED, and
// the memories still pending are launched while the link is down, so they complete the same
// way without being sent. The budget holds one group at a time. The run ends before the reset
// does, and once the link is back every memory of the cluster reads NOT_TESTED while
// LINK_STATUS counts every lane as ABORTED.
class test_meet_reset_launch extends tb_link_test;
  virtual task body();
    int held;
    int budget = 0;
    int pending;
    int waited = 0;
    int limit = env.apb.max_wait;
    bit [31:0] word;
    bit slverr;
    bit done;
    net_status_t want;

    process::self().srandom(env.seed);
    held = $urandom_range(N_CLUSTERS - 1);
    for (int m = 0; m < N_MEMS; m++) begin
      int num = tb_env::number(held, m);
      if (env.entry_of(num).addr_bits <= 10) begin
        list.push_back(num);
        if (int'(env.entry_of(num).weight) > budget) budget = int'(env.entry_of(num).weight);
      end
    end
    standard_setup(budget);
    env.enable_only(list);
    env.apb.write(REG_ERROR, 32'h0);

    // hold the cluster while its first group runs
    env.start(CTRL_ARRAY);
    while (cmd_now[held].lane_valid == '0 && waited++ < 100_000) @(env.sys.cb);
    env.idle(20);
    env.apb.read(REG_LINK_STATUS + 16'(4 * held), word);
    pending = list.size() - int'(word[13:8]) - $countones(cmd_now[held].lane_valid);
    env.check(word[1] && pending > 0, $sformatf("LINK_STATUS[%0d] 0x%04h with %0d memories pending, so no launch can follow the reset",
                                                held, word[15:0], pending));
    env.drive_reset(BLOCK_CLUSTER, held, 1'b0);
    env.idle(20);

    // the read meets the time-out
    env.apb.max_wait = 2 * LINK_TIMEOUT;
    env.apb.access(0, result_addr(held, list[0] % MAX_MEMS), 32'h0, word, slverr);
    env.apb.max_wait = limit;
    env.check(slverr && word == 0 && env.apb.last_wait == LINK_TIMEOUT + 6,
              $sformatf("RESULT read of cluster %0d held in reset: PSLVERR %0d, 0x%08h after %0d wait states", held,
                        slverr, word, env.apb.last_wait));
    expect_error(ERR_LINK, "a RESULT read of a cluster held in reset");
    env.wait_done(200_000, done);
    if (!done) return;
    env.check(!tb_link_pkg::ready[held], $sformatf("link of cluster %0d up before the run ended, so the case was missed",
                                                   held));
    want = '0;
    want.fault = 1'b1;
    want.any_other = 1'b1;
    want.finished = 6'(list.size());
    env.apb.read(REG_LINK_STATUS + 16'(4 * held), word);
    env.check(word == 32'(want), $sformatf("LINK_STATUS[%0d] 0x%04h at the end of the run, expected 0x%04h", held,
                                           word[15:0], 16'(want)));
    env.apb.read(REG_POWER, word);
    env.check(word[15:0] == 0, $sformatf("active power %0d at the end of the run", word[15:0]));
    $display("[%0d] %0d memories of cluster %0d pending at its reset, run ended with the link down", cycle, pending,
             held);

    // records once the link is back
    env.drive_reset(BLOCK_CLUSTER, held, 1'b1);
    wait_links("the reset");
    expect_error(ERR_NONE, "the end of a reset that met the time-out");
    foreach (list[k]) begin
      env.apb.read(result_addr(held, list[k] % MAX_MEMS), word);
      env.check(word == 0, $sformatf("RESULT of memory %s 0x%08h after its cluster's reset", tb_scoreboard::mem_name(
                list[k]), word));
    end
    want.ready = 1'b1;
    env.apb.read(REG_LINK_STATUS + 16'(4 * held), word);
    env.check(word == 32'(want), $sformatf("LINK_STATUS[%0d] 0x%04h once the link is back, expected 0x%04h", held,
                                           word[15:0], 16'(want)));
    foreach (list[k]) random_faults(list[k]);
    checked_run();
  endtask
endclass

// TEST SELECTION
function automatic tb_test create_meet_rules_test(string name);
  case (name)
    "meet_irq_done": begin
      test_meet_irq_done t = new();
      return t;
    end
    "meet_boot_clear": begin
      test_meet_boot_clear t = new();
      return t;
    end
    "meet_fuse_clear": begin
      test_meet_fuse_clear t = new();
      return t;
    end
    "meet_network_capture": begin
      test_meet_network_capture t = new();
      return t;
    end
    "meet_boot_links": begin
      test_meet_boot_links t = new();
      return t;
    end
    "meet_reset_launch": begin
      test_meet_reset_launch t = new();
      return t;
    end
    default: return null;
  endcase
endfunction
