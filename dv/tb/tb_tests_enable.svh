// SHIFT ENABLE STUCK IN ONE COLLAR
// The chain_en_i of one collar is held from the test's own reset on. Held at 0 the collar
// never shifts. Held at 1 it shifts with the others while the shifts come back to back, and
// alone in every pause, so a check that only counts the shifts and finds the marker can pass.
// Every load of its cluster must fail all the same.
class tb_enable_test extends tb_length_test;
  int target;  // memory of the cluster that gets new spares from the analyzer, -1 for none

  virtual task body();
    string name = "stuck1";
    stop_at_failure = 0;
    cluster = 0;
    at = N_MEMS / 2;
    void'($value$plusargs("case=%s", name));
    void'($value$plusargs("cluster=%d", cluster));
    void'($value$plusargs("collar=%d", at));
    if (!(name inside {"stuck0", "stuck1"}) || cluster < 0 || cluster >= N_CLUSTERS || at < 0 || at >= N_MEMS) begin
      env.fail($sformatf("no enable case %s at cluster %0d, collar %0d", name, cluster, at));
      return;
    end
    stuck = name == "stuck1";
    fault = CHAIN_ENABLE_STUCK;
    label = $sformatf("enable %s (cluster %0d, chain_en_i of collar %0d held at %0d)", name, cluster, at, stuck);
    $display("[%0d] chain case %s", cycle, label);

    env.chain_fault(cluster, CHAIN_ENABLE_STUCK, stuck, at);
    tb_fuse_pkg::clear();
    env.reset();
    env.apb.write(REG_ERROR, 32'h0);
    build_chain();
    chain.hold_enable(at, stuck);
    run_case();
  endtask

  // The same load with every shift back to back, judged by the stream rules alone. With the
  // enable held at 1 it must pass, or the case would not show that the pauses are needed.
  function void check_back_to_back(link_chain_e command, repair_state_t states[$], bit data[$], string when);
    tj_chain_model probe = chain.copy();
    bit zeros[$];
    bit out[$];
    bit passes = 1;
    if (!stuck) return;
    repeat (chain.length) zeros.push_back(1'b0);
    probe.clear_shadow();
    if (command != LCH_OPEN) begin
      probe.shift_load(zeros, out);
      passes = tj_chain_model::stream_ok(out, chain.length);
      probe.capture(states, command == LCH_OPEN_NEW);
    end
    probe.shift_load(data, out);
    if (!tj_chain_model::stream_ok(out, chain.length, command == LCH_OPEN)) passes = 0;
    env.check(passes, $sformatf("%s, %s: the stream rules alone would fail it, so the case proves nothing", label,
                                when));
    if (command == LCH_OPEN) check_no_marker(data, when);
  endfunction

  // After a plain OPEN whose shifts pause, a collar held at 1 can pass the check only when the
  // data repeats the marker, so such data would leave the outcome open.
  function void check_no_marker(bit data[$], string when);
    for (int k = 0; k + 16 <= data.size(); k++) begin
      bit same = 1;
      for (int b = 0; b < 16; b++) if (data[k+b] != tj_chain_model::MARKER[b]) same = 0;
      if (same) begin
        env.fail($sformatf("%s, %s: the data holds the marker at bit %0d, so the check need not fail", label, when, k));
        return;
      end
    end
  endfunction

  // NEW SPARES
  // Rows and columns that only their own spares can repair, on the held collar when it has
  // spares and a small array, otherwise on the nearest collar of the cluster that does.
  function int spare_target();
    for (int distance = 0; distance < N_MEMS; distance++)
      for (int side = -1; side <= 1; side += 2) begin
        int m = at + side * distance;
        type_entry_t e;
        if (m < 0 || m >= N_MEMS) continue;
        e = env.entry_of(tb_env::number(cluster, m));
        if ((e.spare_rows != 0 || e.spare_cols != 0) && e.addr_bits <= 11) return tb_env::number(cluster, m);
      end
    return -1;
  endfunction

  task new_spares(output bit ok);
    type_entry_t e;
    tj_fault_map map;
    ok = 0;
    target = spare_target();
    if (target < 0) begin
      env.fail($sformatf("%s: no memory with spares in cluster %0d", label, cluster));
      return;
    end
    e = env.entry_of(target);
    map = env.fault_map(target);
    map.clear();
    for (int i = 0; i < int'(e.spare_rows); i++) map.add_row(e, STUCK1, phys_row_of(e, (5 * i + 3) % row_count(e)));
    for (int j = 0; j < int'(e.spare_cols); j++) map.add_column(e, STUCK0, 0, (7 * j + 2) % int'(e.width));
    standard_setup();
    env.enable_only('{target});
    run_and_check(CTRL_ALL);
    ok = env.active_of(target) != '0;
    env.check(ok, $sformatf("%s: memory %s got no new spares", label, tb_scoreboard::mem_name(target)));
  endtask
endclass

// APB CHAIN ACCESS
// A plain OPEN, an OPEN_ALL and an OPEN_NEW, each followed by a whole load and UPDATE, over
// new spares of the analyzer. The other cluster then loads as usual.
class test_enable_stuck extends tb_enable_test;
  virtual task run_case();
    repair_state_t data_image[int];
    bit data[$];
    bit ok;

    new_spares(ok);
    if (!ok) return;
    pattern_image(cluster, 2, data_image);
    env.encode_chain(cluster, data_image, data);
    load(2, data, "plain OPEN");
    load(0, data, "OPEN_ALL");
    load(1, data, "OPEN_NEW");
    other_cluster();
  endtask

  // The read-back is compared only with the enable held at 0. Held at 1 the collar also
  // shifts in the pauses between CHAIN_DATA writes, and their length is the hub's own.
  task load(int command, bit data[$], string what);
    link_chain_e kind = command == 2 ? LCH_OPEN : command == 1 ? LCH_OPEN_NEW : LCH_OPEN_ALL;
    repair_state_t states[$];
    bit out[$];
    bit opened;
    bit passed;
    bit [31:0] word;
    int length = env.chain_length(cluster);
    string when;

    collar_states(states);
    check_back_to_back(kind, states, data, what);
    opened = chain.open(kind, states);
    chain.shift_load(data, out);
    passed = opened && chain.load_ok(out, command == 2);
    env.check(!passed, $sformatf("%s, %s: the model passes the load", label, what));

    env.apb.write(REG_ERROR, 32'h0);
    env.chain_command(cluster, command);
    env.apb.read(REG_CHAIN_CTRL, word);
    when = $sformatf("%s answer", what);
    env.check(word[1] && word[2] == !opened && int'(word[27:16]) == length,
              $sformatf("%s, %s: CHAIN_CTRL 0x%08h, expected open, error %0d, length %0d", label, when, word, !opened,
                        length));
    check_error(opened ? ERR_NONE : ERR_CHAIN, {label, ", ", when});

    for (int k = 0; k < length; k += 32) begin
      bit [31:0] value = '0;
      bit [31:0] expected = '0;
      int gone = 16 + (length < k + 32 ? length : k + 32);
      for (int b = 0; b < 32 && k + b < length; b++) value[b] = data[k+b];
      for (int b = 0; b < 32; b++) if (k + b < gone) expected[b] = out[k+b];
      env.chain_command(cluster, -1, value);
      env.apb.read(REG_CHAIN_DATA, word);
      if (!stuck)
        env.check(word == expected, $sformatf("%s, %s: CHAIN_DATA word %0d reads 0x%08h, model 0x%08h", label, what,
                                              k / 32, word, expected));
    end

    env.chain_command(cluster, 4);
    when = $sformatf("UPDATE after %s", what);
    env.apb.read(REG_CHAIN_CTRL, word);
    env.check(!word[1] && word[2] == !passed, $sformatf("%s, %s: CHAIN_CTRL 0x%08h, expected closed with error %0d",
                                                       label, when, word, !passed));
    check_error(passed ? ERR_NONE : ERR_CHAIN, {label, ", ", when});
    env.apb.read(REG_LINK_STATUS + 16'(4 * cluster), word);
    env.check(word[3] == !passed, $sformatf("%s, %s: LINK_STATUS 0x%04h, expected chain_error %0d", label, when,
                                            word[15:0], !passed));
    if (passed)
      for (int m = 0; m < N_MEMS; m++) env.active[tb_env::number(cluster, m)] = chain.collar_state(m);
    check_ports(when);
  endtask

  task other_cluster();
    repair_state_t image[int];
    int other = (cluster + 1) % N_CLUSTERS;
    if (other == cluster) return;
    pattern_image(other, 3, image);
    env.chain_load(other, image);
    for (int m = 0; m < N_MEMS; m++) begin
      int num = tb_env::number(other, m);
      repair_state_t port = env.port_state(num);
      if (port != tb_env::spares_only(env.active_of(num)))
        env.fail($sformatf("%s, load of cluster %0d: memory %s repair port%s, expected%s", label, other,
                           tb_scoreboard::mem_name(num), tb_env::state_text(port),
                           tb_env::state_text(env.active_of(num))));
    end
  endtask
endclass

// FUSE READ-OUTS
// The count read-out meets the held enable from the start. For the program read-out the
// enable is released until the header is being blown, because the count read-out would
// refuse the pass first, and then held again to the end of the test.
class test_fuse_enable_stuck extends tb_enable_test;
  virtual task run_case();
    bit ok;

    require_fuse(ok);
    if (!ok) return;
    new_store();
    set_pulse_width(4);
    new_spares(ok);
    if (!ok) return;
    count_readout();
    program_readout();
  endtask

  task count_readout();
    repair_state_t states[$];
    bit zeros[$];
    bit opened;
    string when = "count read-out";

    collar_states(states);
    repeat (chain.length) zeros.push_back(1'b0);
    check_back_to_back(LCH_OPEN_NEW, states, zeros, when);
    opened = chain.open(LCH_OPEN_NEW, states);
    env.check(!opened, $sformatf("%s: the model passes the length check", label));
    program_expecting_refusal(ERR_CHAIN, {label, ", ", when});
    check_ports(when);
  endtask

  task program_readout();
    tj_fuse_record_t records[$];
    tj_fuse_model found = new();
    repair_state_t states[$];
    bit zeros[$];
    bit stream[$];
    bit [31:0] status;
    bit opened;
    int start = store.next_free;
    longint unsigned from = cycle;
    string when = "program read-out";

    model.pass_records(records);
    tj_fuse_model::encode(records, stream);
    env.chain_fault(cluster, CHAIN_INTACT);
    fork
      begin
        wait (tb_fuse_pkg::pulses.size() != 0 || tb_fuse_pkg::pulse_active);
        env.chain_fault(cluster, CHAIN_ENABLE_STUCK, stuck, at);
      end
      program_pass(status);
    join
    collar_states(states);
    repeat (chain.length) zeros.push_back(1'b0);
    check_back_to_back(LCH_OPEN_NEW, states, zeros, when);
    opened = chain.open(LCH_OPEN_NEW, states);
    env.check(!opened, $sformatf("%s: the model passes the length check", label));

    // the header as intended, the CRC complemented, nothing committed
    env.check(status[1] && status[2] && !status[3],
              $sformatf("%s, %s: FUSE_STATUS 0x%08h, expected an error after the header", label, when, status));
    check_error(ERR_CHAIN, {label, ", ", when});
    foreach (tb_fuse_pkg::pulses[p])
      if (tb_fuse_pkg::pulses[p].start >= from &&
          (tb_fuse_pkg::pulses[p].addr < start || tb_fuse_pkg::pulses[p].addr >= start + stream.size()))
        env.fail($sformatf("%s, %s: bit %0d pulsed outside the pass at %0d to %0d", label, when,
                           tb_fuse_pkg::pulses[p].addr, start, start + stream.size() - 1));
    for (int k = 0; k < 32; k++)
      env.check(tb_fuse_pkg::contents[start+k] == stream[k], $sformatf("%s, %s: header bit %0d", label, when, k));
    found.set_layout(N_CLUSTERS, N_MEMS, env.types, TYPE_MAP);
    found.image = tb_fuse_pkg::contents;
    found.walk();
    if (found.passes.size() == 0 || found.passes[$].start != start) begin
      env.fail($sformatf("%s, %s: no pass found at bit %0d", label, when, start));
    end else begin
      tj_fuse_pass pass = found.passes[$];
      env.check(pass.count == records.size() && pass.crc_stored == ~pass.crc_computed,
                $sformatf("%s, %s: %s, expected %0d records and the complement of the CRC", label, when,
                          pass.describe(), records.size()));
    end
    check_ports(when);
  endtask
endclass

// BOOT LOAD
// The cluster with the held enable boots twice, from a chip reset and after a reset of the hub
// alone, and must keep no repair either time. Only the slot of the held collar has records,
// with every spare of that collar in each cluster, so no slot waits for its records while the
// marker passes the held collar.
class test_boot_enable_stuck extends tb_enable_test;
  virtual task run_case();
    bit ok;
    bit done;
    repair_state_t states[int];
    repair_state_t merged[int];
    tj_fuse_record_t records[$];
    bit data[$];

    require_fuse(ok);
    if (!ok) return;
    new_store();
    for (int c = 0; c < N_CLUSTERS; c++) begin
      repair_state_t image[int];
      pattern_image(c, c + 1, image);
      states[tb_env::number(c, at)] = image[tb_env::number(c, at)];
    end
    store.records_of(states, records);
    void'(store.append(records));
    preset(store.image);
    store.merge(merged);
    env.encode_chain(cluster, merged, data);
    check_back_to_back(LCH_OPEN, '{}, data, "boot");

    boot(done);
    if (!done) return;
    check_load(merged, data, "boot after a chip reset");

    env.pulse_reset(BLOCK_HUB, 0, 0, 3);
    wait (env.sys.repair_done !== 1'b1);
    env.idle(4);
    wait_boot();
    restore_setup();
    check_load(merged, data, "boot after a hub reset");
  endtask

  task check_load(repair_state_t merged[int], bit data[$], string when);
    repair_state_t expected[int] = merged;
    bit out[$];
    bit passed;

    void'(chain.open(LCH_OPEN, '{}));
    chain.shift_load(data, out);
    passed = chain.load_ok(out);
    env.check(!passed, $sformatf("%s, %s: the model passes the load", label, when));
    check_boot_status(passed ? 0 : 32'(1) << cluster);
    if (!passed) for (int m = 0; m < N_MEMS; m++) expected[tb_env::number(cluster, m)] = '0;
    check_registers(expected, {label, ", ", when});
    check_busy(passed ? -1 : cluster, when);
  endtask
endclass
