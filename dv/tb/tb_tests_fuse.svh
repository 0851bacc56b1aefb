// FUSE AND BOOT TEST BASE
class tb_fuse_test extends tb_test;
  localparam bit [15:0] REG_FUSE_CTRL = 16'h0400;
  localparam bit [15:0] REG_FUSE_STATUS = 16'h0404;
  localparam bit [15:0] REG_FUSE_PULSE = 16'h0408;
  localparam bit [15:0] REG_FUSE_ERR_ADDR = 16'h040C;
  localparam bit [15:0] REG_FUSE_ERR_COUNT = 16'h0410;
  localparam bit [15:0] REG_BOOT_STATUS = 16'h0414;
  localparam bit [15:0] REG_BOOT_CHAIN_ERR = 16'h0418;
  localparam int STATUS_BOOT_BUSY = 4;
  localparam int STATUS_FUSE_BUSY = 5;
  localparam int BOOT_LIMIT = 6000;  // cycles from reset release to repair_done

  tj_fuse_model store;  // the image the fuse array must hold
  longint unsigned release_cycle;
  int boot_cycles;
  int pulse_width = 100;

  // SETUP
  function void new_store();
    store = new();
    store.set_layout(N_CLUSTERS, N_MEMS, env.types, TYPE_MAP);
    store.walk();
  endfunction

  // A fuse test cannot run on a build without fuses, so that is a failure.
  task require_fuse(output bit ok);
    bit [31:0] word;
    env.apb.read(REG_BUILD, word);
    ok = word[1];
    if (!ok) env.fail("the build has no fuse controller, so this test cannot run");
  endtask

  task set_pulse_width(int width);
    pulse_width = width;
    tb_fuse_pkg::pulse_width = width;
    env.apb.write(REG_FUSE_PULSE, 32'(width));
  endtask

  function void preset(bit [tb_fuse_pkg::FUSE_BITS-1:0] image);
    tb_fuse_pkg::clear();
    tb_fuse_pkg::preset(image);
    store.image = image;
    store.walk();
  endfunction

  // BOOT
  // Reset pulse on the whole chip, then the cycles until repair_done. The fuse array keeps its
  // contents, as a real one does.
  task reset_pulse(int cycles = 4);
    env.sys.rst_n <= 1'b0;
    env.active.delete();
    repeat (cycles) @(env.sys.cb);
    env.sys.rst_n <= 1'b1;
    release_cycle = cycle;
  endtask

  task wait_repair_done(int limit, output bit done);
    done = 0;
    for (int k = 0; k < limit; k++) begin
      @(env.sys.cb);
      if (env.sys.cb.repair_done === 1'b1) begin
        done = 1;
        boot_cycles = int'(cycle - release_cycle);
        return;
      end
    end
    boot_cycles = limit;
    env.fail($sformatf("repair_done not raised within %0d cycles of reset release", limit));
  endtask

  // With probe set, a read in the first cycles after the release must find the loader busy.
  task boot(output bit done, input int limit = 4 * BOOT_LIMIT, input int reset_cycles = 4, input bit probe = 0);
    bit [31:0] word;
    tb_fuse_pkg::clear_logs();
    reset_pulse(reset_cycles);
    if (probe) begin
      env.apb.read(REG_BOOT_STATUS, word);
      env.check(word[0] && !word[1], $sformatf("BOOT_STATUS 0x%08h just after reset release, expected busy", word));
    end
    wait_repair_done(limit, done);
    if (!done) return;
    env.apb.read(REG_BOOT_STATUS, word);
    env.check(!word[0] && word[1], $sformatf("BOOT_STATUS 0x%08h after repair_done, expected done and not busy", word));
    env.check(tb_fuse_pkg::pulses.size() == 0, $sformatf("%0d program pulses during boot", tb_fuse_pkg::pulses.size()));
    restore_setup();
  endtask

  // The registers went back to their reset values, so the test's own settings are written again.
  task restore_setup();
    if (env.prog != null) env.load_program(env.prog);
    env.set_budget(env.budget);
    env.set_enables(env.enables);
    for (int t = 0; t < TYPES; t++) if (env.types[t] != TYPE_RESET[t]) env.write_type(t, env.types[t]);
    set_pulse_width(pulse_width);
  endtask

  // A boot that has already started, after the first reset of the test.
  task wait_boot();
    bit done;
    release_cycle = cycle;
    wait_repair_done(4 * BOOT_LIMIT, done);
  endtask

  // BOOT_STATUS, BOOT_CHAIN_ERR and ERROR against the walk of the expected image. The first
  // error of a boot is a bad CRC, found by the walk before any chain is updated.
  task check_boot_status(bit [31:0] chain_errors = 0);
    bit [31:0] word;
    int bad = store.bad_passes();
    error_e first = bad != 0 ? ERR_FUSE_CRC : chain_errors != 0 ? ERR_CHAIN : ERR_NONE;
    env.apb.read(REG_BOOT_STATUS, word);
    env.check(word[2] == (bad != 0) && word[3] == (chain_errors != 0) && int'(word[6:4]) == store.passes.size() &&
              int'(word[10:8]) == bad && int'(word[31:16]) == store.applied_records(),
              $sformatf("BOOT_STATUS 0x%08h, expected %0d passes, %0d bad, %0d records applied, chain error %0d", word,
                        store.passes.size(), bad, store.applied_records(), chain_errors != 0));
    env.apb.read(REG_BOOT_CHAIN_ERR, word);
    env.check(word == chain_errors, $sformatf("BOOT_CHAIN_ERR 0x%08h, expected 0x%08h", word, chain_errors));
    check_error(first, "after boot");
  endtask

  task check_error(error_e expected, string when);
    bit [31:0] word;
    env.apb.read(REG_ERROR, word);
    env.check(word[3:0] == expected, $sformatf("ERROR %0d %s, expected %0d (%s)", word[3:0], when, expected,
                                               expected.name()));
    env.apb.write(REG_ERROR, 32'h0);
  endtask

  // REPAIR REGISTERS
  // Every repair port against the expected states. Chain reads cover the listed clusters: an
  // OPEN_ALL read must show the same spares, and an OPEN_NEW read none, because every loaded
  // spare is committed.
  task check_registers(repair_state_t expected[int], string when, int chain_clusters[$] = '{});
    int wrong = 0;
    for (int c = 0; c < N_CLUSTERS; c++)
      for (int m = 0; m < N_MEMS; m++) begin
        int num = tb_env::number(c, m);
        repair_state_t want = expected.exists(num) ? expected[num] : '0;
        repair_state_t port = env.port_state(num);
        env.active[num] = want;
        if (port != tb_env::spares_only(want)) begin
          wrong++;
          if (wrong <= 10)
            env.fail($sformatf("%s: memory %s repair port%s, expected%s", when, tb_scoreboard::mem_name(num),
                               tb_env::state_text(port), tb_env::state_text(want)));
        end
      end
    if (wrong > 10) env.fail($sformatf("%s: %0d memories with a wrong repair port", when, wrong));
    foreach (chain_clusters[k]) begin
      repair_state_t seen[int];
      repair_state_t none[int];
      int c = chain_clusters[k];
      env.chain_read(c, seen);
      env.chain_transfer(c, 1, none, 0, none);
      for (int m = 0; m < N_MEMS; m++) begin
        int num = tb_env::number(c, m);
        repair_state_t want = expected.exists(num) ? tb_env::spares_only(expected[num]) : '0;
        if (seen[num] != want)
          env.fail($sformatf("%s: memory %s chain reads%s, expected%s", when, tb_scoreboard::mem_name(num),
                             tb_env::state_text(seen[num]), tb_env::state_text(want)));
        if (none[num] != '0)
          env.fail($sformatf("%s: memory %s has uncommitted spares%s", when, tb_scoreboard::mem_name(num),
                             tb_env::state_text(none[num])));
      end
    end
  endtask

  // PROGRAM PASS
  task program_pass(output bit [31:0] status, input int limit = 400_000);
    longint unsigned stop = cycle + limit;
    env.apb.write(REG_FUSE_CTRL, 32'h1);
    do begin
      env.idle(40);
      env.apb.read(REG_FUSE_STATUS, status);
    end while (status[0] && cycle < stop);
    env.check(!status[0], $sformatf("program pass still busy after %0d cycles", limit));
  endtask

  // The array against the expected image, first differing bits named.
  function void check_image(string when);
    bit [tb_fuse_pkg::FUSE_BITS-1:0] diff = tb_fuse_pkg::contents ^ store.image;
    string text = "";
    int shown = 0;
    if (diff == '0) return;
    for (int k = 0; k < tb_fuse_pkg::FUSE_BITS && shown < 8; k++)
      if (diff[k]) begin
        text = {text, $sformatf(" %0d=%0d", k, tb_fuse_pkg::contents[k])};
        shown++;
      end
    env.fail($sformatf("%s: %0d fuse bits differ from the expected image:%s", when, $countones(diff), text));
  endfunction

  // The pulses since a cycle: exactly the 1 bits of the stream placed at start, in address
  // order, refused ones included.
  function void check_pulses(int start, bit stream[$], longint unsigned from, string when);
    int expected[$];
    int seen[$];
    foreach (stream[k]) if (stream[k]) expected.push_back(start + k);
    foreach (tb_fuse_pkg::pulses[p])
      if (tb_fuse_pkg::pulses[p].start >= from) seen.push_back(tb_fuse_pkg::pulses[p].addr);
    if (seen == expected) return;
    env.fail($sformatf("%s: %0d pulses, expected %0d on the 1 bits of the pass at %0d in order%s", when, seen.size(),
                       expected.size(), start, first_difference(seen, expected)));
  endfunction

  static function string first_difference(int seen[$], int expected[$]);
    for (int k = 0; k < seen.size() || k < expected.size(); k++) begin
      if (k >= seen.size()) return $sformatf(", first missing bit %0d", expected[k]);
      if (k >= expected.size()) return $sformatf(", extra pulse on bit %0d", seen[k]);
      if (seen[k] != expected[k]) return $sformatf(", pulse %0d on bit %0d, expected %0d", k, seen[k], expected[k]);
    end
    return "";
  endfunction

  // A pass of the model's new spares that must succeed: status, image, pulses and commit.
  task program_expecting_success(tj_fuse_record_t records[$], string when);
    bit [31:0] status;
    bit stream[$];
    int passes_before = store.passes.size();
    int start = store.next_free;
    longint unsigned from = cycle;

    tj_fuse_model::encode(records, stream);
    program_pass(status);
    env.check(status[1] && !status[2] && !status[3] && !status[29] && int'(status[6:4]) == passes_before &&
              int'(status[15:8]) == (records.size() > 255 ? 255 : records.size()) && int'(status[28:16]) == start,
              $sformatf("%s: FUSE_STATUS 0x%08h, expected a finished pass after %0d passes with %0d records at bit %0d",
                        when, status, passes_before, records.size(), start));
    if (records.size() == 0) begin
      env.check(tb_fuse_pkg::pulses_between(from, cycle) == 0,
                $sformatf("%s: pulses for a pass with no records", when));
      return;
    end
    void'(store.append(records));
    check_image(when);
    check_pulses(start, stream, from, when);
    env.check(store.passes.size() == passes_before + 1 && store.passes[passes_before].valid,
              $sformatf("%s: the new pass does not decode as valid", when));
    check_error(ERR_NONE, when);
  endtask

  // A pass that must be refused before any bit is blown.
  task program_expecting_refusal(error_e code, string when);
    bit [31:0] status;
    bit [tb_fuse_pkg::FUSE_BITS-1:0] held = tb_fuse_pkg::contents;
    longint unsigned from = cycle;
    program_pass(status);
    env.check(status[1] && status[2] && status[3], $sformatf("%s: FUSE_STATUS 0x%08h, expected a refused pass", when,
                                                            status));
    env.check(tb_fuse_pkg::pulses_between(from, cycle) == 0,
              $sformatf("%s: %0d bits pulsed by a refused pass", when, tb_fuse_pkg::pulses_between(from, cycle)));
    env.check(tb_fuse_pkg::contents == held, $sformatf("%s: the array changed", when));
    check_error(code, when);
  endtask

  // Committed flags after a successful pass: every enabled spare of the run is committed.
  function void commit_all();
    foreach (env.active[num]) begin
      repair_state_t st = env.active[num];
      st.row_committed = st.row_en;
      st.col_committed = st.col_en;
      env.active[num] = st;
    end
  endfunction

  // RANDOM PASSES
  function void spare_memories(ref int list[$]);
    list.delete();
    for (int c = 0; c < N_CLUSTERS; c++)
      for (int m = 0; m < N_MEMS; m++) begin
        type_entry_t e = env.entry_of(tb_env::number(c, m));
        if (e.spare_rows != 0 || e.spare_cols != 0) list.push_back(tb_env::number(c, m));
      end
  endfunction

  // One spare drawn on one of the candidates. Returns 0 when it is already enabled.
  function bit add_spare(int candidates[$], ref repair_state_t states[int]);
    int num = candidates[$urandom_range(candidates.size() - 1)];
    type_entry_t e = env.entry_of(num);
    repair_state_t st = states.exists(num) ? states[num] : '0;
    int spares = int'(e.spare_rows) + int'(e.spare_cols);
    int pick = $urandom_range(spares - 1);
    if (pick < int'(e.spare_rows)) begin
      if (st.row_en[pick]) return 0;
      st.row_en[pick] = 1'b1;
      st.row_addr[pick] = ROW_W'($urandom_range(row_count(e) - 1));
    end else begin
      pick -= int'(e.spare_rows);
      if (st.col_en[pick]) return 0;
      st.col_en[pick] = 1'b1;
      st.col_bit[pick] = BIT_W'($urandom_range(int'(e.width) - 1));
    end
    states[num] = st;
    return 1;
  endfunction

  // New spares on memories that have them, about count records in all.
  function void random_spares(int count, ref repair_state_t states[int]);
    int candidates[$];
    states.delete();
    spare_memories(candidates);
    for (int tries = 0; tries < 20 * count && count > 0; tries++) if (add_spare(candidates, states)) count--;
  endfunction

  // Up to four passes of random records, the later ones partly naming spares of earlier ones.
  function void random_passes(int total, int count);
    for (int p = 0; p < count; p++) begin
      repair_state_t states[int];
      tj_fuse_record_t records[$];
      int share = (total + count - 1 - p) / count;
      random_spares(share, states);
      store.records_of(states, records);
      if (store.append(records) < 0) $display("[%0d] pass %0d of %0d records does not fit", cycle, p, records.size());
    end
  endfunction

  // Spares drawn until the records that the store writes for them number exactly count.
  function void random_records(int count, ref repair_state_t states[int]);
    int candidates[$];
    tj_fuse_record_t records[$];
    states.delete();
    spare_memories(candidates);
    for (int tries = 0; tries < 100 * count && records.size() < count; tries++)
      if (add_spare(candidates, states)) store.records_of(states, records);
  endfunction

  // Passes of total records in all, shared out as evenly as they divide, and the count checked
  // against the walk of the image.
  function void record_passes(int total, int count, string test);
    for (int p = 0; p < count; p++) begin
      repair_state_t states[int];
      tj_fuse_record_t records[$];
      int share = (total + count - 1 - p) / count;
      random_records(share, states);
      store.records_of(states, records);
      if (store.append(records) < 0) $display("[%0d] pass %0d of %0d records does not fit", cycle, p, records.size());
    end
    $display("[%0d] %s: %0d records in %0d valid passes", cycle, test, store.valid_records(), store.valid_passes());
    env.check(store.valid_records() == total && store.valid_passes() == count,
              $sformatf("%0d records in %0d valid passes prepared, expected %0d in %0d", store.valid_records(),
                        store.valid_passes(), total, count));
  endfunction

  // Every enabled memory of the configuration, small ones only, as the flow tests use.
  function void small_memories(ref int list[$]);
    list.delete();
    for (int c = 0; c < N_CLUSTERS; c++)
      for (int m = 0; m < N_MEMS; m++)
        if (env.entry_of(tb_env::number(c, m)).addr_bits <= 11) list.push_back(tb_env::number(c, m));
  endfunction

  // Fuse reads of the last boot must cover every word that holds a bit of a walked pass.
  function void check_walk_reads(string when);
    bit read[int];
    int missing = -1;
    foreach (tb_fuse_pkg::reads[k]) read[tb_fuse_pkg::reads[k].addr] = 1;
    for (int w = 0; w < store.walk_words(); w++)
      if (!read.exists(w) && missing < 0) missing = w;
    env.check(missing < 0, $sformatf("%s: fuse word %0d holds pass bits but was never read", when, missing));
  endfunction

  // Program the model's new spares, check the image, reboot and compare every repair
  // register with the union of the valid passes, then re-test the repaired memories. Zero
  // fails are demanded only after a run with a verify pass. Without one the model can predict
  // a failing re-test, and the re-test's verdicts always follow the model.
  task fuse_and_reboot(int list[$], string when, bit verified = 1);
    tj_fuse_record_t records[$];
    tj_fuse_record_t decoded[$];
    repair_state_t merged[int];
    int repaired[$];
    bit done;
    mem_result_t result;
    int passes_before = store.passes.size();

    model.pass_records(records);
    program_expecting_success(records, when);
    if (records.size() != 0 && store.passes.size() > passes_before) begin
      tj_fuse_model image = new();
      image.set_layout(N_CLUSTERS, N_MEMS, env.types, TYPE_MAP);
      image.image = tb_fuse_pkg::contents;
      image.walk();
      if (image.passes.size() > passes_before) decoded = image.passes[passes_before].records;
      env.check(decoded == records, $sformatf("%s: fuse image decodes to %0d records, model %0d", when, decoded.size(),
                                              records.size()));
    end
    foreach (list[k])
      if (model.outcome[list[k]/MAX_MEMS][list[k]%MAX_MEMS].verdict == VERDICT_REPAIRED) repaired.push_back(list[k]);

    boot(done);
    if (!done) return;
    check_boot_status();
    store.merge(merged);
    foreach (list[k]) begin
      tj_mem_outcome out = model.outcome[list[k]/MAX_MEMS][list[k]%MAX_MEMS];
      repair_state_t want = out.final_state;
      want.row_committed = want.row_en;
      want.col_committed = want.col_en;
      env.check(merged[list[k]] == want, $sformatf("%s: memory %s fuse union%s differs from the model%s", when,
                                                   tb_scoreboard::mem_name(list[k]),
                                                   tb_env::state_text(merged[list[k]]), tb_env::state_text(want)));
    end
    check_registers(merged, {when, ", after reboot"});

    // repaired memories re-test with zero fails
    if (repaired.size() == 0) return;
    env.enable_only(repaired);
    run_and_check(CTRL_VERIFY);
    if (!verified) return;
    foreach (repaired[k]) begin
      env.read_result(repaired[k], result);
      env.check(result.verdict == VERDICT_PASS, $sformatf("%s: memory %s repaired from the fuses, verify gives %s",
                                                          when, tb_scoreboard::mem_name(repaired[k]),
                                                          result.verdict.name()));
    end
  endtask
endclass

// BOOT ACCEPTANCE
class test_boot_accept extends tb_fuse_test;
  virtual task body();
    bit ok;
    bit done;
    repair_state_t merged[int];
    int total = 150;
    int dn = env.stages_down();
    int up = env.stages_up();
    int chain_clusters[$] = '{0};

    require_fuse(ok);
    if (!ok) return;
    wait_boot();
    void'($value$plusargs("records=%d", total));
    process::self().srandom(env.seed);
    new_store();
    record_passes(total, 4, "boot_accept");
    preset(store.image);

    boot(done, 4 * BOOT_LIMIT, 4, 1);
    if (!done) return;
    $display("[%0d] boot_accept: %0d clusters of %0d memories, %0d records, stages %0d/%0d: repair_done at %0d cycles, limit %0d",
             cycle, N_CLUSTERS, N_MEMS, store.valid_records(), dn, up, boot_cycles, BOOT_LIMIT);
    $display("[%0d] boot_accept: model budget %s", cycle, store.budget_text(2 * (dn + up) + 4));
    env.check(boot_cycles <= BOOT_LIMIT, $sformatf("repair_done after %0d cycles, limit %0d", boot_cycles, BOOT_LIMIT));
    env.check(boot_cycles >= store.shift_cycles(),
              $sformatf("repair_done after %0d cycles, but the chains need %0d shifts", boot_cycles,
                        store.shift_cycles()));
    check_walk_reads("boot");
    check_boot_status();
    store.merge(merged);
    if (N_CLUSTERS > 1) chain_clusters.push_back(N_CLUSTERS - 1);
    check_registers(merged, "after boot", chain_clusters);
  endtask
endclass

// RESET DURING BOOT
// A clean boot gives the reference time T. Resets then land at fractions of T, most of them in
// the shifting, and each reboot must give the same registers.
class test_boot_reset extends tb_fuse_test;
  virtual task body();
    bit ok;
    bit done;
    repair_state_t merged[int];
    int reference_cycles;
    int total = N_CLUSTERS * N_MEMS > 100 ? 150 : 40;
    int fractions[$] = '{30, 60, 80, 95, 99};
    int pulses[$] = '{1, 4, 9, 2, 6};

    require_fuse(ok);
    if (!ok) return;
    wait_boot();
    void'($value$plusargs("records=%d", total));
    process::self().srandom(env.seed);
    new_store();
    record_passes(total, 3, "boot_reset");
    preset(store.image);
    store.merge(merged);

    boot(done);
    if (!done) return;
    reference_cycles = boot_cycles;
    check_boot_status();
    check_registers(merged, "first boot", '{0});

    foreach (fractions[k]) begin
      int at = reference_cycles * fractions[k] / 100;
      reset_pulse();
      env.idle(at);
      env.check(env.sys.repair_done !== 1'b1,
                $sformatf("boot over %0d cycles into a %0d-cycle boot", at, reference_cycles));
      boot(done, 4 * BOOT_LIMIT, pulses[k]);
      if (!done) return;
      $display("[%0d] boot_reset: reset %0d cycles into the boot, reboot took %0d cycles", cycle, at, boot_cycles);
      check_boot_status();
      check_registers(merged, $sformatf("reboot after a reset at cycle %0d of the boot", at), '{k % N_CLUSTERS});
    end

    hub_reset(reference_cycles / 2, merged);
    cluster_reset(reference_cycles * 6 / 10, merged);
  endtask

  // The hub alone is reset halfway through a boot, which starts again after it.
  task hub_reset(int at, repair_state_t merged[int]);
    bit done;
    reset_pulse();
    env.idle(at);
    env.pulse_reset(BLOCK_HUB, 0, 0, 3);
    wait (env.sys.repair_done !== 1'b1);
    env.idle(4);
    release_cycle = cycle;
    wait_repair_done(4 * BOOT_LIMIT, done);
    if (!done) return;
    restore_setup();
    $display("[%0d] boot_reset: hub reset %0d cycles into the boot, boot done %0d cycles after it", cycle, at,
             boot_cycles);
    check_boot_status();
    check_registers(merged, "boot after a hub reset", '{0});
  endtask

  // One cluster alone is reset while the chains shift. Its link restarts, so it fails the boot
  // and keeps no repairs, and the others load. The link restart is recorded first.
  task cluster_reset(int at, repair_state_t merged[int]);
    bit done;
    bit [31:0] word;
    int target = N_CLUSTERS - 1;
    repair_state_t expected[int] = merged;
    reset_pulse();
    env.pulse_reset(BLOCK_CLUSTER, target, at, 5);
    wait_repair_done(4 * BOOT_LIMIT, done);
    if (!done) return;
    restore_setup();
    env.apb.read(REG_BOOT_CHAIN_ERR, word);
    env.check(word == 32'(1) << target, $sformatf("BOOT_CHAIN_ERR 0x%08h after a reset of cluster %0d alone", word,
                                                   target));
    check_error(ERR_LINK, "after a cluster reset during boot");
    for (int m = 0; m < N_MEMS; m++) expected[tb_env::number(target, m)] = '0;
    check_registers(expected, "boot with a cluster reset alone");
    for (int m = 0; m < N_MEMS; m++)
      env.check(func_vifs[tb_env::number(target, m)].busy === 1'b1,
                $sformatf("memory %s released after its cluster failed the boot",
                          tb_scoreboard::mem_name(tb_env::number(target, m))));

    // a full reboot loads it again
    boot(done);
    if (!done) return;
    check_boot_status();
    check_registers(merged, "reboot after a cluster reset", '{target});
  endtask
endclass

// BAD CRC AT BOOT
class test_boot_bad_crc extends tb_fuse_test;
  virtual task body();
    bit ok;
    bit done;
    repair_state_t merged[int];
    bit [tb_fuse_pkg::FUSE_BITS-1:0] image;

    require_fuse(ok);
    if (!ok) return;
    wait_boot();
    process::self().srandom(env.seed);
    new_store();
    random_passes(48, 4);
    env.check(store.passes.size() == 4, "four passes prepared");
    if (store.passes.size() != 4) return;

    // pass 1 gets a record bit, pass 2 one header copy bit
    image = store.image;
    image[store.passes[1].start+32+24+7] ^= 1'b1;
    image[store.passes[2].start+12] ^= 1'b1;
    preset(image);
    env.check(store.valid_passes() == 2 && store.passes.size() == 4 && store.passes[0].valid && store.passes[3].valid,
              "the damaged image walks as passes 0 and 3 valid");
    store.merge(merged);

    boot(done);
    if (!done) return;
    check_boot_status();
    check_registers(merged, "boot with two bad passes", '{N_CLUSTERS - 1});
  endtask
endclass

// FINAL-TEST ACCUMULATION
class test_fuse_accumulate extends tb_fuse_test;
  int row_mem;  // repaired at sort, then a new repair and a bad committed spare row
  int col_mem;  // repaired at sort only

  virtual task body();
    bit ok;
    bit done;
    int list[$];
    tj_fuse_record_t first[$];
    tj_fuse_record_t second[$];
    int first_end;
    longint unsigned from;
    tj_fault_map map;

    require_fuse(ok);
    if (!ok) return;
    wait_boot();
    new_store();
    standard_setup();
    set_pulse_width(6);
    small_memories(list);
    env.enable_only(list);
    pick_memories(list);
    process::self().srandom(env.seed);

    // wafer sort: a word that needs a row, and two cells on one bit
    map = env.fault_map(row_mem);
    for (int b = 0; b < 5; b++) void'(map.add_cell(STUCK1, 9, 1, b));
    map = env.fault_map(col_mem);
    void'(map.add_cell(STUCK0, 3, 0, 2));
    void'(map.add_cell(STUCK1, 40, 1, 2));
    run_and_check(CTRL_ALL);
    model.pass_records(first);
    env.check(records_of_memory(first, row_mem) != 0 && records_of_memory(first, col_mem) != 0,
              "wafer sort did not repair both test memories");
    program_expecting_success(first, "first pass");
    commit_all();
    check_registers(env.active, "after the first pass", '{row_mem / MAX_MEMS});
    first_end = store.next_free;

    // final test: a new fail on a repaired memory, and a cell of the committed spare row
    map = env.fault_map(row_mem);
    void'(map.add_cell(STUCK0, 60, 2, 3));
    void'(map.add_spare_row_cell(STUCK0, committed_row(row_mem), 1, 1));
    from = cycle;
    run_and_check(CTRL_ALL);
    model.pass_records(second);
    check_second(second);
    program_expecting_success(second, "second pass");
    env.check(lowest_pulse(from) >= first_end,
              $sformatf("second pass pulsed bit %0d inside the first pass (ends at %0d)", lowest_pulse(from),
                        first_end));
    commit_all();

    // union of both passes after a reboot
    fuse_and_reboot_check(list);
  endtask

  task pick_memories(int list[$]);
    row_mem = -1;
    col_mem = -1;
    foreach (list[k]) begin
      type_entry_t e = env.entry_of(list[k]);
      if (e.spare_rows >= 2 && e.spare_cols >= 1 && row_mem < 0) row_mem = list[k];
      else if (e.spare_cols >= 1 && col_mem < 0) col_mem = list[k];
    end
    if (row_mem < 0 || col_mem < 0) env.fail("no memories with spare rows and columns in this configuration");
  endtask

  function int records_of_memory(tj_fuse_record_t records[$], int num);
    int count = 0;
    foreach (records[k]) if (records[k].cluster * MAX_MEMS + records[k].mem == num) count++;
    return count;
  endfunction

  function int committed_row(int num);
    repair_state_t st = env.active_of(num);
    for (int i = 0; i < MAX_SPARE_ROWS; i++) if (st.row_en[i] && st.row_committed[i]) return i;
    env.fail($sformatf("memory %s has no committed spare row", tb_scoreboard::mem_name(num)));
    return 0;
  endfunction

  // The second pass must hold only new spares of the row memory: none of the committed ones,
  // and a column for the bad committed row.
  function void check_second(tj_fuse_record_t second[$]);
    repair_state_t start = model.outcome[row_mem/MAX_MEMS][row_mem%MAX_MEMS].start_state;
    bit column = 0;
    env.check(model.outcome[row_mem/MAX_MEMS][row_mem%MAX_MEMS].verdict == VERDICT_REPAIRED,
              $sformatf("final test of memory %s gives %s in the model", tb_scoreboard::mem_name(row_mem),
                        model.outcome[row_mem/MAX_MEMS][row_mem%MAX_MEMS].verdict.name()));
    env.check(records_of_memory(second, col_mem) == 0, "second pass rewrites the column memory");
    foreach (second[k]) begin
      if (second[k].cluster * MAX_MEMS + second[k].mem != row_mem) continue;
      if (second[k].col) column = 1;
      else env.check(!start.row_committed[second[k].spare], $sformatf("second pass rewrites committed spare row %0d",
                                                                      second[k].spare));
    end
    env.check(column, "no new column for the bad committed spare row");
  endfunction

  function int lowest_pulse(longint unsigned from);
    int lowest = tb_fuse_pkg::FUSE_BITS;
    foreach (tb_fuse_pkg::pulses[p])
      if (tb_fuse_pkg::pulses[p].start >= from && tb_fuse_pkg::pulses[p].addr < lowest)
        lowest = tb_fuse_pkg::pulses[p].addr;
    return lowest;
  endfunction

  task fuse_and_reboot_check(int list[$]);
    repair_state_t merged[int];
    bit done;
    boot(done);
    if (!done) return;
    check_boot_status();
    store.merge(merged);
    foreach (list[k]) begin
      repair_state_t want = model.outcome[list[k]/MAX_MEMS][list[k]%MAX_MEMS].final_state;
      want.row_committed = want.row_en;
      want.col_committed = want.col_en;
      env.check(merged[list[k]] == want, $sformatf("memory %s: union of both passes%s, model%s",
                                                   tb_scoreboard::mem_name(list[k]),
                                                   tb_env::state_text(merged[list[k]]), tb_env::state_text(want)));
    end
    check_registers(merged, "after reboot", '{row_mem / MAX_MEMS});
  endtask
endclass

// OVERFLOW AND THE FIFTH PASS
// Whole passes leave the free space 16 bits off a multiple of 24, so the nearest cases are a
// pass 8 bits too long and one with 16 bits to spare.
class test_fuse_overflow extends tb_fuse_test;
  virtual task body();
    bit ok;
    int list[$];
    tj_fuse_record_t records[$];
    int n;

    require_fuse(ok);
    if (!ok) return;
    wait_boot();
    new_store();
    standard_setup();
    set_pulse_width(4);
    small_memories(list);
    env.enable_only(list);
    process::self().srandom(env.seed);
    foreach (list[k]) random_faults(list[k]);
    run_and_check(CTRL_ALL);
    model.pass_records(records);
    n = records.size();
    env.check(n > 0, "no repairs to program");
    if (n == 0) return;

    // one filler pass of 167 - n records leaves 40 + 24n bits, 8 short
    filler(167 - n, 0);
    env.check(tj_fuse_model::FUSE_BITS - store.next_free == tj_fuse_model::pass_length(n) - 8, "filler length");
    program_expecting_refusal(ERR_FUSE_FULL, "pass 8 bits too long");

    // 166 - n records leave 16 bits to spare
    filler(166 - n, 0);
    program_expecting_success(records, "pass with 16 bits to spare");
    commit_all();

    // four passes present
    filler(3, 3);
    run_again(list);
    program_expecting_refusal(ERR_FUSE_FULL, "fifth pass");
  endtask

  // One pass of count records, then extra small passes.
  function void filler(int count, int extra);
    repair_state_t states[int];
    tj_fuse_record_t records[$];
    new_store();
    random_spares(count, states);
    store.records_of(states, records);
    while (records.size() > count) void'(records.pop_back());
    while (records.size() < count) records.push_back(records[$urandom_range(records.size() - 1)]);
    void'(store.append(records));
    for (int p = 0; p < extra; p++) begin
      records.delete();
      random_spares(2, states);
      store.records_of(states, records);
      void'(store.append(records));
    end
    preset(store.image);
  endfunction

  // New faults so the run has something to program.
  task run_again(int list[$]);
    foreach (list[k]) if (env.active_of(list[k]) == '0) random_faults(list[k]);
    run_and_check(CTRL_ALL);
  endtask
endclass

// REFUSED RECORD BIT
class test_fuse_refused_bit extends tb_fuse_test;
  virtual task body();
    bit ok;
    bit done;
    int list[$];
    tj_fuse_record_t records[$];
    tj_fuse_record_t later[$];
    repair_state_t merged[int];
    bit stream[$];
    bit [31:0] word;
    bit [31:0] status;
    int start;
    int refused_bit = -1;
    longint unsigned from;

    require_fuse(ok);
    if (!ok) return;
    wait_boot();
    new_store();
    standard_setup();
    set_pulse_width(5);
    small_memories(list);
    env.enable_only(list);
    process::self().srandom(env.seed);
    foreach (list[k]) if ($urandom_range(1)) random_faults(list[k]);
    run_and_check(CTRL_ALL);
    model.pass_records(records);
    if (records.size() == 0) begin
      env.fail("no repairs to program");
      return;
    end

    // a 1 bit in the middle of the records refuses
    tj_fuse_model::encode(records, stream);
    start = store.next_free;
    for (int k = 32 + 24 * (records.size() / 2); k < stream.size() && refused_bit < 0; k++)
      if (stream[k]) refused_bit = start + k;
    tb_fuse_pkg::refuse_bit(refused_bit);
    from = cycle;
    program_pass(status);
    env.check(status[1] && status[2] && !status[3], $sformatf("FUSE_STATUS 0x%08h after a refused bit", status));
    check_pulses(start, stream, from, "pass with a refused bit");
    env.apb.read(REG_FUSE_ERR_ADDR, word);
    env.check(word[31] && int'(word[11:0]) == refused_bit, $sformatf("FUSE_ERR_ADDR 0x%08h, expected bit %0d", word,
                                                                    refused_bit));
    env.apb.read(REG_FUSE_ERR_COUNT, word);
    env.check(word[15:0] == 1, $sformatf("FUSE_ERR_COUNT %0d, expected 1", word[15:0]));
    check_error(ERR_FUSE_BIT, "after a refused bit");

    // expected image: the intended pass with the CRC of the intended data, less the refused bit
    stream[refused_bit-start] = 1'b0;
    store.place(start, stream);
    store.walk();
    check_image("pass with a refused bit");
    env.check(store.passes.size() == 1 && !store.passes[0].valid, "the pass with a refused bit decodes as valid");

    // not committed, so the chain still holds new spares
    check_not_committed(list);

    // the next boot skips it, and a later pass still loads
    boot(done);
    if (!done) return;
    check_boot_status();
    store.merge(merged);
    check_registers(merged, "boot after a refused bit", '{0});
    foreach (list[k]) if ($urandom_range(1)) random_faults(list[k]);
    run_and_check(CTRL_ALL);
    model.pass_records(later);
    program_expecting_success(later, "pass after the refused one");
    boot(done);
    if (!done) return;
    check_boot_status();
    store.merge(merged);
    check_registers(merged, "boot with a later good pass", '{N_CLUSTERS - 1});
  endtask

  task check_not_committed(int list[$]);
    repair_state_t seen[int];
    repair_state_t none[int];
    bit any = 0;
    for (int c = 0; c < N_CLUSTERS; c++) begin
      env.chain_transfer(c, 1, none, 0, seen);
      foreach (seen[num]) if (seen[num] != '0) any = 1;
    end
    env.check(any, "a pass with a refused bit was committed");
  endtask
endclass

// REFUSED HEADER BITS
class test_fuse_refused_header extends tb_fuse_test;
  virtual task body();
    bit ok;
    bit done;
    int list[$];
    tj_fuse_record_t records[$];
    tj_fuse_record_t later[$];
    repair_state_t merged[int];
    bit stream[$];
    bit [31:0] status;
    bit [31:0] word;
    int start;
    int count_bit = -1;
    longint unsigned from;

    require_fuse(ok);
    if (!ok) return;
    wait_boot();
    new_store();
    standard_setup();
    set_pulse_width(5);
    small_memories(list);
    env.enable_only(list);
    process::self().srandom(env.seed);
    foreach (list[k]) random_faults(list[k]);
    run_and_check(CTRL_ALL);
    model.pass_records(records);
    if (records.size() == 0) begin
      env.fail("no repairs to program");
      return;
    end

    // the same count bit refuses in two copies, so the majority is wrong
    tj_fuse_model::encode(records, stream);
    start = store.next_free;
    for (int b = 9; b >= 0 && count_bit < 0; b--) if (stream[b]) count_bit = b;
    tb_fuse_pkg::refuse_bit(start + count_bit);
    tb_fuse_pkg::refuse_bit(start + 10 + count_bit);
    from = cycle;
    program_pass(status);
    env.check(status[1] && status[2], $sformatf("FUSE_STATUS 0x%08h after refused header bits", status));
    foreach (tb_fuse_pkg::pulses[p])
      if (tb_fuse_pkg::pulses[p].start >= from && tb_fuse_pkg::pulses[p].addr >= start + 32)
        env.fail($sformatf("record or CRC bit %0d pulsed after the header read back wrong",
                           tb_fuse_pkg::pulses[p].addr));
    env.apb.read(REG_FUSE_ERR_ADDR, word);
    env.check(word[31] && int'(word[11:0]) == start + count_bit,
              $sformatf("FUSE_ERR_ADDR 0x%08h, expected bit %0d", word, start + count_bit));
    check_error(ERR_FUSE_BIT, "after refused header bits");

    // the header as left behind
    for (int k = 0; k < 32; k++) store.image[start+k] = stream[k];
    store.image[start+count_bit] = 1'b0;
    store.image[start+10+count_bit] = 1'b0;
    store.walk();
    check_image("pass stopped at its header");

    // the next pass goes behind what the walk makes of that header, and must be good there
    tb_fuse_pkg::refuse = '0;
    model.pass_records(later);
    program_expecting_success(later, "pass after the bits left behind");
    boot(done);
    if (!done) return;
    check_boot_status();
    store.merge(merged);
    check_registers(merged, "boot after refused header bits", '{0});
  endtask
endclass

// CHAIN LENGTH MISMATCH BEFORE PROGRAMMING
// The type table is edited so one type's segment is longer than its collars hold. Locked
// registers cannot change during the pass, so a mismatch that appears during programming needs
// the chain fault hooks.
class test_fuse_chain_mismatch extends tb_fuse_test;
  virtual task body();
    bit ok;
    int list[$];
    tj_fuse_record_t records[$];
    type_entry_t original;
    type_entry_t edited;
    int target = -1;

    require_fuse(ok);
    if (!ok) return;
    wait_boot();
    new_store();
    standard_setup();
    set_pulse_width(4);
    small_memories(list);
    env.enable_only(list);
    process::self().srandom(env.seed);
    foreach (list[k]) random_faults(list[k]);
    run_and_check(CTRL_ALL);

    foreach (list[k])
      if (target < 0 && env.entry_of(list[k]).spare_rows < 4) target = type_of(list[k] / MAX_MEMS, list[k] % MAX_MEMS);
    original = env.types[target];
    edited = original;
    edited.spare_rows = original.spare_rows + 1;
    env.write_type(target, edited);
    program_expecting_refusal(ERR_CHAIN, "type table off by one spare row");

    // restored, the same repairs program
    env.write_type(target, original);
    model.pass_records(records);
    program_expecting_success(records, "after the table is restored");
  endtask
endclass

// WAFER SORT FLOW
class test_wafer_sort extends tb_fuse_test;
  virtual task body();
    bit ok;
    int list[$];
    int chips = 2;
    void'($value$plusargs("chips=%d", chips));

    require_fuse(ok);
    if (!ok) return;
    wait_boot();
    small_memories(list);
    for (int chip = 0; chip < chips; chip++) begin
      chip_seed = env.seed * 100 + chip;
      process::self().srandom(chip_seed);
      if (chip != 0) begin
        bit done;
        tb_fuse_pkg::clear();
        boot(done);
      end
      new_store();
      standard_setup();
      set_pulse_width(3 + chip);
      env.enable_only(list);
      foreach (list[k]) random_faults(list[k]);
      run_and_check(CTRL_ALL);
      fuse_and_reboot(list, $sformatf("chip seed %0d", chip_seed));
    end
  endtask
endclass

// LOCKS DURING BOOT AND PROGRAMMING
class test_fuse_locks extends tb_fuse_test;
  bit [15:0] locked[$];
  bit [31:0] original[bit [15:0]];

  virtual task body();
    bit ok;
    bit done;
    int list[$];
    bit [31:0] word;
    repair_state_t merged[int];
    tj_fuse_record_t records[$];

    require_fuse(ok);
    if (!ok) return;
    wait_boot();
    new_store();
    standard_setup();
    set_pulse_width(40);
    collect_locked();

    // during boot, with four passes to walk
    process::self().srandom(env.seed);
    random_passes(148, 4);
    preset(store.image);
    reset_pulse();
    env.idle(2);
    try_all(STATUS_BOOT_BUSY, "boot");
    wait_repair_done(4 * BOOT_LIMIT, done);
    check_error(ERR_BUSY, "after the writes during boot");
    check_unchanged("boot");
    store.merge(merged);
    check_registers(merged, "boot with refused writes");

    // during a program pass, on an empty array
    tb_fuse_pkg::clear();
    new_store();
    boot(done);
    standard_setup();
    set_pulse_width(200);
    small_memories(list);
    env.enable_only(list);
    foreach (list[k]) random_faults(list[k]);
    run_and_check(CTRL_ALL);
    model.pass_records(records);
    if (records.size() == 0) begin
      env.fail("no repairs to program");
      return;
    end
    read_originals();
    env.apb.write(REG_FUSE_CTRL, 32'h1);
    env.idle(4);
    try_all(STATUS_FUSE_BUSY, "program pass");
    do begin
      env.idle(50);
      env.apb.read(REG_FUSE_STATUS, word);
    end while (word[0]);
    check_error(ERR_BUSY, "after the writes during programming");
    check_unchanged("program pass");

    // unlocked again
    env.apb.write(REG_FUSE_PULSE, 32'd7);
    env.apb.read(REG_FUSE_PULSE, word);
    env.check(word[15:0] == 7, "FUSE_PULSE not writable after the pass");

    // a zero pulse width refuses the PROGRAM write and leaves FUSE_STATUS alone
    env.apb.read(REG_FUSE_STATUS, word);
    env.apb.write(REG_FUSE_PULSE, 32'd0);
    env.apb.write(REG_FUSE_CTRL, 32'h1, 1);
    check_error(ERR_CONFIG, "after PROGRAM with a zero pulse width");
    begin
      bit [31:0] after;
      env.apb.read(REG_FUSE_STATUS, after);
      env.check(after == word, $sformatf("FUSE_STATUS 0x%08h after a refused PROGRAM, was 0x%08h", after, word));
    end
    set_pulse_width(pulse_width);
  endtask

  function void collect_locked();
    locked = '{REG_BUDGET, REG_SEC_SPARE, REG_SEC_ARRAY, REG_SEC_VERIFY, REG_POLICY, REG_FUSE_PULSE};
    for (int k = 0; k < BACKGROUNDS; k += 5) begin
      locked.push_back(REG_BG_TILE + 16'(4 * k));
      locked.push_back(REG_BG_FLAGS + 16'(4 * k));
    end
    for (int k = 0; k < ELEMENTS; k += 15) locked.push_back(REG_ELEM + 16'(4 * k));
    for (int t = 0; t < TYPES; t += 15) begin
      locked.push_back(REG_TYPE_GEOM + 16'(8 * t));
      locked.push_back(REG_TYPE_AUX + 16'(8 * t));
    end
  endfunction

  task read_originals();
    foreach (locked[k]) env.apb.read(locked[k], original[locked[k]]);
  endtask

  // Each refused write is bracketed by busy reads, so it cannot have landed after the end.
  task try_all(int busy_bit, string what);
    bit [31:0] word;
    if (original.size() == 0) read_originals();
    foreach (locked[k]) begin
      env.apb.write(locked[k], ~original[locked[k]] & legal_mask(locked[k]), 1);
      still_busy(busy_bit, what, $sformatf("write to 0x%04h", locked[k]));
    end
    env.apb.write(REG_CHAIN_CTRL, 32'h2, 1);
    env.apb.write(REG_CHAIN_DATA, 32'h1234, 1);
    env.apb.write(REG_CTRL, CTRL_START | CTRL_ALL, 1);
    env.apb.write(REG_FUSE_CTRL, 32'h1, 1);
    if (busy_bit == STATUS_BOOT_BUSY) env.apb.write(REG_CTRL, CTRL_RELEASE, 1);
    still_busy(busy_bit, what, "START, PROGRAM, RELEASE and chain writes");
  endtask

  task still_busy(int busy_bit, string what, string after);
    bit [31:0] word;
    env.apb.read(REG_STATUS, word);
    env.check(word[busy_bit], $sformatf("%s ended before the %s; the lock test needs it longer", what, after));
  endtask

  task check_unchanged(string what);
    bit [31:0] word;
    foreach (locked[k]) begin
      env.apb.read(locked[k], word);
      env.check(word == original[locked[k]], $sformatf("%s: locked register 0x%04h changed to 0x%08h from 0x%08h",
                                                       what, locked[k], word, original[locked[k]]));
    end
  endtask

  function bit [31:0] legal_mask(bit [15:0] addr);
    if (addr == REG_BUDGET || addr == REG_FUSE_PULSE) return 32'h0000_FFFF;
    if (addr inside {REG_SEC_SPARE, REG_SEC_ARRAY, REG_SEC_VERIFY}) return 32'h0000_1F1F;
    if (addr == REG_POLICY) return 32'hF;
    if (addr >= REG_BG_FLAGS && addr < REG_ELEM) return 32'h3;
    if (addr >= REG_TYPE_GEOM && addr < REG_ENABLE) return addr[2] ? 32'h00FF_07FF : 32'h1137_7FFF;
    return 32'hFFFF_FFFF;
  endfunction
endclass

// BROKEN CHAIN AT BOOT
// The cluster whose marker is not found keeps its collars busy and unrepaired, and every
// other cluster is released with its repairs.
class test_boot_chain_broken extends tb_fuse_test;
  virtual task body();
    bit ok;
    bit done;
    repair_state_t merged[int];
    repair_state_t expected[int];
    int broken = N_CLUSTERS > 1 ? 1 : 0;

    require_fuse(ok);
    if (!ok) return;
    wait_boot();
    process::self().srandom(env.seed);
    new_store();
    random_passes(40, 2);
    preset(store.image);
    store.merge(merged);

    env.chain_fault(broken, CHAIN_BROKEN, 1'($urandom_range(1)));
    boot(done);
    if (!done) return;
    check_boot_status(32'(1) << broken);
    expected = merged;
    for (int m = 0; m < N_MEMS; m++) expected[tb_env::number(broken, m)] = '0;
    check_registers(expected, "boot with a broken chain");
    check_busy(broken);

    // software releases the unrepaired cluster
    env.apb.write(REG_CTRL, CTRL_RELEASE);
    env.idle(20 + 2 * (env.stages_down(broken) + env.stages_up(broken)));
    check_busy(-1);

    // intact again, every cluster loads
    env.chain_fault(broken, CHAIN_INTACT);
    boot(done);
    if (!done) return;
    check_boot_status();
    check_registers(merged, "boot with the chain repaired", '{broken});
    check_busy(-1);
  endtask

  function void check_busy(int broken);
    int wrong = 0;
    for (int c = 0; c < N_CLUSTERS; c++)
      for (int m = 0; m < N_MEMS; m++) begin
        int num = tb_env::number(c, m);
        logic want = c == broken;
        if (func_vifs[num].busy !== want) begin
          wrong++;
          if (wrong <= 4)
            env.fail($sformatf("memory %s func_busy %b after boot, expected %b", tb_scoreboard::mem_name(num),
                               func_vifs[num].busy, want));
        end
      end
  endfunction
endclass

// CHAIN LENGTH MISMATCH DURING PROGRAMMING
// An extra flop appears in one chain once the header is being blown. The records that follow
// depend on the misread chain, so the checks are those that hold whatever was read: the
// header, ERR_CHAIN, an invalid pass of the header's length, and no commit.
class test_fuse_chain_late extends tb_fuse_test;
  virtual task body();
    bit ok;
    bit done;
    int list[$];
    tj_fuse_record_t records[$];
    repair_state_t merged[int];
    bit stream[$];
    bit [31:0] status;
    int start;
    int target = N_CLUSTERS - 1;
    longint unsigned from;

    require_fuse(ok);
    if (!ok) return;
    wait_boot();
    new_store();
    standard_setup();
    set_pulse_width(5);
    small_memories(list);
    env.enable_only(list);
    process::self().srandom(env.seed);
    foreach (list[k]) random_faults(list[k]);
    run_and_check(CTRL_ALL);
    model.pass_records(records);
    if (records.size() == 0) begin
      env.fail("no repairs to program");
      return;
    end
    tj_fuse_model::encode(records, stream);
    start = store.next_free;

    from = cycle;
    fork
      begin
        wait (tb_fuse_pkg::pulses.size() != 0 || tb_fuse_pkg::pulse_active);
        env.chain_fault(target, CHAIN_EXTRA_FLOP);
      end
      program_pass(status);
    join
    env.check(status[1] && status[2] && !status[3], $sformatf("FUSE_STATUS 0x%08h after a late chain fault", status));
    check_error(ERR_CHAIN, "after a late chain fault");
    foreach (tb_fuse_pkg::pulses[p])
      if (tb_fuse_pkg::pulses[p].start >= from &&
          (tb_fuse_pkg::pulses[p].addr < start || tb_fuse_pkg::pulses[p].addr >= start + stream.size()))
        env.fail($sformatf("bit %0d pulsed outside the pass at %0d to %0d", tb_fuse_pkg::pulses[p].addr, start,
                           start + stream.size() - 1));
    for (int k = 0; k < 32; k++)
      env.check(tb_fuse_pkg::contents[start+k] == stream[k], $sformatf("header bit %0d not as intended", k));
    store.image = tb_fuse_pkg::contents;
    store.walk();
    env.check(store.passes.size() >= 1 && store.passes[$].start == start && store.passes[$].count == records.size() &&
              !store.passes[$].valid, "the pass cut by a late chain fault is not an invalid pass of its header count");
    check_uncommitted();

    // the next boot skips it
    env.chain_fault(target, CHAIN_INTACT);
    boot(done);
    if (!done) return;
    check_boot_status();
    store.merge(merged);
    check_registers(merged, "boot after a late chain fault", '{target});
  endtask

  task check_uncommitted();
    repair_state_t seen[int];
    repair_state_t none[int];
    bit any = 0;
    for (int c = 0; c < N_CLUSTERS; c++) begin
      if (c == N_CLUSTERS - 1) continue;
      env.chain_transfer(c, 1, none, 0, seen);
      foreach (seen[num]) if (seen[num] != '0) any = 1;
    end
    if (N_CLUSTERS > 1) env.check(any, "the pass cut by a late chain fault was committed");
  endtask
endclass

// TAP RESET DURING A PROGRAM PULSE
// TCK runs at one eighth of clk. TRST and a TMS walk to Test-Logic-Reset both land inside
// pulses, which must keep their width, and the pass must complete.
class test_fuse_tap_reset extends tb_fuse_test;
  bit tck_running;

  virtual task body();
    bit ok;
    int list[$];
    tj_fuse_record_t records[$];
    int hits = 0;

    require_fuse(ok);
    if (!ok) return;
    wait_boot();
    new_store();
    standard_setup();
    set_pulse_width(60);
    small_memories(list);
    env.enable_only(list);
    process::self().srandom(env.seed);
    foreach (list[k]) random_faults(list[k]);
    run_and_check(CTRL_ALL);
    model.pass_records(records);
    if (records.size() == 0) begin
      env.fail("no repairs to program");
      return;
    end

    env.jtag.trst_n = 1'b1;
    tck_running = 1;
    fork
      run_tck();
      begin
        for (int k = 0; k < 3; k++) begin
          wait (tb_fuse_pkg::pulse_active);
          env.idle(10);
          if (!tb_fuse_pkg::pulse_active) continue;
          if (k == 1) tms_reset();
          else begin
            env.jtag.trst_n = 1'b0;
            env.idle(12);
            env.jtag.trst_n = 1'b1;
          end
          hits++;
          wait (!tb_fuse_pkg::pulse_active);
        end
      end
      program_expecting_success(records, "pass with TAP resets");
    join_any
    wait fork;
    env.check(hits == 3, $sformatf("%0d of 3 TAP resets landed inside a pulse", hits));
    env.check(tb_fuse_pkg::errors == 0, $sformatf("fuse model: %s", tb_fuse_pkg::first_error));
  endtask

  task run_tck();
    while (tck_running && tb_fuse_pkg::pulses.size() < 400) begin
      env.idle(4);
      env.jtag.tck = ~env.jtag.tck;
      if (!tb_fuse_pkg::pulse_active && tb_fuse_pkg::pulses.size() > 3) tck_running = 0;
    end
  endtask

  // Five TCK rising edges with TMS high.
  task tms_reset();
    env.jtag.tms = 1'b1;
    repeat (5) @(posedge env.jtag.tck);
  endtask
endclass
