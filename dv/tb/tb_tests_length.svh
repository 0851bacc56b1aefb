// CHAIN LENGTH AND CONNECTIVITY
// The images put the marker where a check of the marker alone would look, so the segment cases
// pass that check and fail only on the shadow clear and the zero window.
class tb_length_test extends tb_fuse_test;
  typedef enum {
    LENGTH_BIT_SHORT,
    LENGTH_BIT_LONG,
    LENGTH_SEGMENT_SHORT,
    LENGTH_SEGMENT_LONG,
    LENGTH_STUCK0,
    LENGTH_STUCK1
  } length_case_e;

  length_case_e which;
  string label;
  int cluster;
  tb_chain_fault_e fault;
  int at;
  int extra;
  bit stuck;
  int window;  // stream bit where the marker sits for this case, -1 for none
  tj_chain_model chain;  // the target cluster's chain as wired

  // images with the marker inside a collar, one for each segment case
  int long_cluster = -1;
  int long_window;
  repair_state_t long_image[int];
  int short_cluster = -1;
  int short_collar;
  int short_window;
  repair_state_t short_image[int];

  virtual task body();
    string name;
    stop_at_failure = 0;
    find_images();
    if ($value$plusargs("case=%s", name)) begin
      bit found = 0;
      for (int k = 0; k <= int'(LENGTH_STUCK1); k++)
        if (case_name(length_case_e'(k)) == name) begin
          found = 1;
          if (choose(length_case_e'(k))) run_case();
        end
      if (!found) env.fail($sformatf("no chain case named %s", name));
      return;
    end
    for (int k = 0; k <= int'(LENGTH_STUCK1); k++) if (choose(length_case_e'(k))) run_case();
  endtask

  virtual task run_case();
  endtask

  static function string case_name(length_case_e k);
    case (k)
      LENGTH_BIT_SHORT: return "bit_short";
      LENGTH_BIT_LONG: return "bit_long";
      LENGTH_SEGMENT_SHORT: return "segment_short";
      LENGTH_SEGMENT_LONG: return "segment_long";
      LENGTH_STUCK0: return "stuck0";
      default: return "stuck1";
    endcase
  endfunction

  // CASES
  function bit choose(length_case_e k);
    which = k;
    extra = 0;
    stuck = 0;
    window = -1;
    case (k)
      LENGTH_BIT_SHORT: begin
        cluster = -1;
        for (int c = 0; c < N_CLUSTERS && cluster < 0; c++)
          for (int m = 0; m < N_MEMS && cluster < 0; m++)
            if (env.segment_length(tb_env::number(c, m)) == 1) begin
              cluster = c;
              at = m;
            end
        fault = CHAIN_BYPASS;
        if (cluster < 0) begin
          env.fail("no memory without spares in this configuration, so no chain one bit short");
          return 0;
        end
      end
      LENGTH_BIT_LONG: begin
        cluster = N_CLUSTERS - 1;
        fault = CHAIN_EXTRA_FLOP;
        at = N_MEMS / 2;
        extra = 1;
      end
      LENGTH_SEGMENT_SHORT: begin
        cluster = short_cluster;
        fault = CHAIN_BYPASS;
        at = short_collar;
        window = short_window;
      end
      LENGTH_SEGMENT_LONG: begin
        cluster = long_cluster;
        fault = CHAIN_EXTRA_FLOP;
        at = 0;
        extra = long_cluster < 0 ? 0 : env.segment_length(tb_env::number(long_cluster, 0));
        window = long_window;
      end
      default: begin
        cluster = 0;
        fault = CHAIN_BROKEN;
        at = N_MEMS / 2;
        stuck = k == LENGTH_STUCK1;
      end
    endcase
    if (cluster < 0) begin
      env.fail($sformatf("no image puts the marker in place for %s in this configuration", case_name(k)));
      return 0;
    end
    label = $sformatf("%s (cluster %0d, %s at collar %0d%s)", case_name(k), cluster, fault.name(), at,
                      fault == CHAIN_EXTRA_FLOP ? $sformatf(", %0d flops", extra) :
                      fault == CHAIN_BROKEN ? $sformatf(", value %0d", stuck) : "");
    $display("[%0d] chain case %s", cycle, label);
    return 1;
  endfunction

  // A segment too many after collar 0 puts collar 0's first 16 bits where the marker belongs.
  // A collar of S bits left out puts data bits S-16 to S-1 there.
  function void find_images();
    for (int c = 0; c < N_CLUSTERS && long_cluster < 0; c++) begin
      int size = env.segment_length(tb_env::number(c, 0));
      if (size < 16 || N_MEMS < 2) continue;
      if (marker_image(c, env.chain_length(c) - size, long_image)) begin
        long_cluster = c;
        long_window = env.chain_length(c) - size;
      end
    end
    for (int c = N_CLUSTERS - 1; c >= 0 && short_cluster < 0; c--)
      for (int m = 0; m < N_MEMS - 1 && short_cluster < 0; m++) begin
        int size = env.segment_length(tb_env::number(c, m));
        if (size < 16) continue;
        if (marker_image(c, size - 16, short_image)) begin
          short_cluster = c;
          short_collar = m;
          short_window = size - 16;
        end
      end
  endfunction

  // Repairs of one cluster whose stream holds the marker at bit first and zeros elsewhere. A
  // spare with a nonzero address is enabled, and a column must name a data bit, so the image
  // can come from the analyzer or the fuses.
  function bit marker_image(int c, int first, ref repair_state_t states[int]);
    bit stream[$];
    bit again[$];
    states.delete();
    for (int k = 0; k < env.chain_length(c); k++)
      stream.push_back(k >= first && k < first + 16 ? tj_chain_model::MARKER[k-first] : 1'b0);
    env.decode_chain(c, stream, states);
    foreach (states[num]) begin
      type_entry_t e = env.entry_of(num);
      repair_state_t st = states[num];
      for (int i = 0; i < int'(e.spare_rows); i++) if (st.row_addr[i] != 0) st.row_en[i] = 1'b1;
      for (int j = 0; j < int'(e.spare_cols); j++) begin
        if (st.col_bit[j] != 0) st.col_en[j] = 1'b1;
        if (st.col_en[j] && int'(st.col_bit[j]) >= int'(e.width)) return 0;
      end
      states[num] = st;
    end
    env.encode_chain(c, states, again);
    for (int b = 0; b < 16; b++) if (again[first+b] != tj_chain_model::MARKER[b]) return 0;
    return 1;
  endfunction

  // Every spare of a cluster enabled at an address that depends on the salt, so that an image
  // loaded in the wrong place shows on the repair ports.
  function void pattern_image(int c, int salt, ref repair_state_t states[int]);
    states.delete();
    for (int m = 0; m < N_MEMS; m++) begin
      int num = tb_env::number(c, m);
      type_entry_t e = env.entry_of(num);
      repair_state_t st = '0;
      for (int i = 0; i < int'(e.spare_rows); i++) begin
        st.row_en[i] = 1'b1;
        st.row_addr[i] = ROW_W'((salt * 7 + m * 3 + i * 5) % row_count(e));
      end
      for (int j = 0; j < int'(e.spare_cols); j++) begin
        st.col_en[j] = 1'b1;
        st.col_bit[j] = BIT_W'((salt + m + j * 3) % int'(e.width));
      end
      states[num] = st;
    end
  endfunction

  // CHAIN MODEL
  // The collars are built with the reset type table, whatever software writes later.
  function void build_chain();
    type_entry_t collars[$];
    for (int m = 0; m < N_MEMS; m++) collars.push_back(TYPE_RESET[type_of(cluster, m)]);
    chain = new();
    chain.build(collars, env.chain_length(cluster));
  endfunction

  function void wire_fault();
    env.chain_fault(cluster, fault, stuck, at, extra);
    case (fault)
      CHAIN_BYPASS: chain.bypass(at);
      CHAIN_EXTRA_FLOP: chain.add_cells(at, extra);
      CHAIN_BROKEN: chain.stick(at, stuck);
      default: ;
    endcase
  endfunction

  function void unwire();
    for (int c = 0; c < N_CLUSTERS; c++) env.chain_fault(c, CHAIN_INTACT);
  endfunction

  function void collar_states(ref repair_state_t states[$]);
    states.delete();
    for (int m = 0; m < N_MEMS; m++) states.push_back(env.active_of(tb_env::number(cluster, m)));
  endfunction

  function void states_of(int c, repair_state_t image[int], ref repair_state_t states[int]);
    for (int m = 0; m < N_MEMS; m++) begin
      int num = tb_env::number(c, m);
      states[num] = image.exists(num) ? image[num] : '0;
    end
  endfunction

  // A check of the marker alone, without the clear, on a copy of the chain. The segment cases
  // must pass it, or they would not show that the clear and the zero window are needed.
  function void check_window_only(tj_chain_model wired, bit capture, repair_state_t states[$], bit data[$],
                                  string when);
    tj_chain_model probe = wired.copy();
    bit out[$];
    bit passes = 1;
    if (window < 0) return;
    if (capture) probe.capture(states, 1);
    probe.shift_load(data, out);
    for (int b = 0; b < 16; b++) if (out[probe.length+b] != tj_chain_model::MARKER[b]) passes = 0;
    env.check(passes, $sformatf("%s, %s: the marker alone would not pass, so the case proves nothing", label, when));
  endfunction

  // CHECKS
  function void check_ports(string when);
    for (int m = 0; m < N_MEMS; m++) begin
      int num = tb_env::number(cluster, m);
      repair_state_t port = env.port_state(num);
      if (port != tb_env::spares_only(env.active_of(num)))
        env.fail($sformatf("%s, %s: memory %s repair port%s, expected%s", label, when, tb_scoreboard::mem_name(num),
                           tb_env::state_text(port), tb_env::state_text(env.active_of(num))));
    end
  endfunction

  function void check_busy(int failed, string when);
    for (int c = 0; c < N_CLUSTERS; c++)
      for (int m = 0; m < N_MEMS; m++) begin
        int num = tb_env::number(c, m);
        logic want = c == failed;
        if (func_vifs[num].busy !== want)
          env.fail($sformatf("%s, %s: memory %s func_busy %b, expected %b", label, when, tb_scoreboard::mem_name(num),
                             func_vifs[num].busy, want));
      end
  endfunction
endclass

// APB CHAIN ACCESS
// A plain OPEN and an OPEN_ALL, each followed by a whole load and UPDATE. The image in the
// collars before the fault comes from a load over the intact chain.
class test_chain_length extends tb_length_test;
  virtual task run_case();
    repair_state_t old_image[int];
    repair_state_t data_image[int];
    bit data[$];
    bit out[$];

    unwire();
    env.reset();
    build_chain();
    if (which == LENGTH_SEGMENT_LONG) old_image = long_image;
    else pattern_image(cluster, 1, old_image);
    if (which == LENGTH_SEGMENT_SHORT) data_image = short_image;
    else pattern_image(cluster, 2, data_image);

    env.chain_load(cluster, old_image);
    void'(chain.open(LCH_OPEN, '{}));
    env.encode_chain(cluster, old_image, data);
    chain.shift_load(data, out);
    check_ports("load over the intact chain");

    wire_fault();
    env.encode_chain(cluster, data_image, data);
    check_window_only(chain, 0, '{}, data, "plain OPEN");
    load(2, data, "plain OPEN");
    load(0, data, "OPEN_ALL");
  endtask

  // One load, its read-back and the UPDATE against the model.
  task load(int command, bit data[$], string what);
    repair_state_t states[$];
    bit out[$];
    bit opened;
    bit passed;
    bit [31:0] word;
    int length = env.chain_length(cluster);
    string when;

    collar_states(states);
    opened = chain.open(command == 2 ? LCH_OPEN : command == 1 ? LCH_OPEN_NEW : LCH_OPEN_ALL, states);
    chain.shift_load(data, out);
    passed = opened && tj_chain_model::stream_ok(out, length, command == 2);

    env.apb.write(REG_ERROR, 32'h0);
    env.chain_command(cluster, command);
    env.apb.read(REG_CHAIN_CTRL, word);
    when = $sformatf("%s answer", what);
    env.check(word[1] && word[2] == !opened && int'(word[27:16]) == length,
              $sformatf("%s, %s: CHAIN_CTRL 0x%08h, expected open, error %0d, length %0d", label, when, word, !opened,
                        length));
    check_error(opened ? ERR_NONE : ERR_CHAIN, {label, ", ", when});

    // every bit that has left the chain by the end of a write reads back
    for (int k = 0; k < length; k += 32) begin
      bit [31:0] value = '0;
      bit [31:0] expected = '0;
      int gone = 16 + (length < k + 32 ? length : k + 32);
      for (int b = 0; b < 32 && k + b < length; b++) value[b] = data[k+b];
      for (int b = 0; b < 32; b++) if (k + b < gone) expected[b] = out[k+b];
      env.chain_command(cluster, -1, value);
      env.apb.read(REG_CHAIN_DATA, word);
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
endclass

// FUSE READ-OUTS
// The count read-out meets the fault from the start of the pass, and the program read-out
// meets it once the header is being blown. The new spares are collar 0's part of the image
// that makes a segment too many pass the marker alone, written by the analyzer. Both read-outs
// shift zeros behind the marker, so only the long chain can show the marker at the checked bits.
class test_fuse_chain_length extends tb_length_test;
  virtual task run_case();
    bit ok;
    int target;

    unwire();
    tb_fuse_pkg::clear();
    env.reset();
    require_fuse(ok);
    if (!ok) return;
    if (long_cluster < 0) return;
    new_store();
    standard_setup();
    set_pulse_width(4);
    target = tb_env::number(long_cluster, 0);
    new_spares(target, ok);
    if (!ok) return;
    count_readout();
    program_readout(target);
  endtask

  // Rows and a column that only their own spare can repair.
  task new_spares(int target, output bit ok);
    type_entry_t e = env.entry_of(target);
    repair_state_t want = long_image[target];
    repair_state_t got;
    tj_fault_map map = env.fault_map(target);

    map.clear();
    for (int i = 0; i < int'(e.spare_rows); i++) if (want.row_en[i]) map.add_row(e, STUCK1, phys_row_of(e, want.row_addr[i]));
    for (int j = 0; j < int'(e.spare_cols); j++) if (want.col_en[j]) map.add_column(e, STUCK0, 0, int'(want.col_bit[j]));
    env.enable_only('{target});
    run_and_check(CTRL_ALL);
    got = state_new_only(model.outcome[long_cluster][0].final_state);
    ok = tb_env::spares_only(got) == tb_env::spares_only(want);
    env.check(ok, $sformatf("%s: the analyzer gives memory %s%s, the image needs%s", label,
                            tb_scoreboard::mem_name(target), tb_env::state_text(got), tb_env::state_text(want)));
  endtask

  task count_readout();
    repair_state_t states[$];
    bit zeros[$];
    bit opened;
    string when = "count read-out";

    build_chain();
    wire_fault();
    collar_states(states);
    repeat (env.chain_length(cluster)) zeros.push_back(1'b0);
    if (which == LENGTH_SEGMENT_LONG) check_window_only(chain, 1, states, zeros, when);
    opened = chain.open(LCH_OPEN_NEW, states);
    env.check(!opened, $sformatf("%s: the model passes the length check", label));
    program_expecting_refusal(ERR_CHAIN, {label, ", ", when});
    check_ports(when);
    unwire();
  endtask

  task program_readout(int target);
    tj_fuse_record_t records[$];
    tj_fuse_model found = new();
    repair_state_t states[$];
    repair_state_t seen[int];
    repair_state_t none[int];
    bit zeros[$];
    bit stream[$];
    bit [31:0] status;
    bit opened;
    int start = store.next_free;
    longint unsigned from = cycle;
    string when = "program read-out";

    model.pass_records(records);
    tj_fuse_model::encode(records, stream);
    build_chain();
    fork
      begin
        wait (tb_fuse_pkg::pulses.size() != 0 || tb_fuse_pkg::pulse_active);
        wire_fault();
      end
      program_pass(status);
    join
    collar_states(states);
    repeat (env.chain_length(cluster)) zeros.push_back(1'b0);
    if (which == LENGTH_SEGMENT_LONG) check_window_only(chain, 1, states, zeros, when);
    opened = chain.open(LCH_OPEN_NEW, states);
    env.check(!opened, $sformatf("%s: the model passes the length check", label));

    // the header as intended, the CRC complemented, nothing committed
    env.check(status[1] && status[2] && !status[3], $sformatf("%s, %s: FUSE_STATUS 0x%08h, expected an error after the header",
                                                             label, when, status));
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
    store.image = tb_fuse_pkg::contents;
    store.walk();

    unwire();
    check_ports(when);
    env.chain_transfer(long_cluster, 1, none, 0, seen);
    env.check(seen[target] == tb_env::spares_only(long_image[target]),
              $sformatf("%s, %s: memory %s reads%s as new spares, expected%s", label, when,
                        tb_scoreboard::mem_name(target), tb_env::state_text(seen[target]),
                        tb_env::state_text(long_image[target])));
  endtask
endclass

// BOOT LOAD
// Every case boots twice with the fault: from a chip reset, when the shadow registers are
// zero, and after a reset of the hub alone, when they hold what the first boot left.
class test_boot_chain_length extends tb_length_test;
  virtual task run_case();
    bit ok;
    bit done;
    repair_state_t merged[int];
    repair_state_t states[int];
    tj_fuse_record_t records[$];
    bit data[$];

    unwire();
    tb_fuse_pkg::clear();
    env.reset();
    require_fuse(ok);
    if (!ok) return;
    new_store();
    if (long_cluster >= 0) states_of(long_cluster, long_image, states);
    if (short_cluster >= 0 && short_cluster != long_cluster) states_of(short_cluster, short_image, states);
    store.records_of(states, records);
    void'(store.append(records));
    preset(store.image);
    store.merge(merged);
    env.encode_chain(cluster, merged, data);

    build_chain();
    wire_fault();
    if (which == LENGTH_SEGMENT_SHORT) check_window_only(chain, 0, '{}, data, "boot after a chip reset");
    boot(done);
    if (!done) return;
    check_load(merged, data, "boot after a chip reset");

    check_window_only(chain, 0, '{}, data, "boot after a hub reset");
    env.pulse_reset(BLOCK_HUB, 0, 0, 3);
    wait (env.sys.repair_done !== 1'b1);
    env.idle(4);
    wait_boot();
    restore_setup();
    check_load(merged, data, "boot after a hub reset");

    unwire();
    boot(done);
    if (!done) return;
    check_boot_status();
    check_registers(merged, {label, ", boot with the chain intact"});
  endtask

  task check_load(repair_state_t merged[int], bit data[$], string when);
    repair_state_t expected[int] = merged;
    bit out[$];
    bit passed;

    void'(chain.open(LCH_OPEN, '{}));
    chain.shift_load(data, out);
    passed = tj_chain_model::stream_ok(out, chain.length);
    env.check(!passed, $sformatf("%s, %s: the model passes the load", label, when));
    check_boot_status(passed ? 0 : 32'(1) << cluster);
    if (!passed) for (int m = 0; m < N_MEMS; m++) expected[tb_env::number(cluster, m)] = '0;
    check_registers(expected, {label, ", ", when});
    check_busy(passed ? -1 : cluster, when);
  endtask
endclass
