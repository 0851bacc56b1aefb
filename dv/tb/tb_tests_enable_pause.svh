// CHAIN OF ONE CLUSTER, CYCLE BY CYCLE
// Each cell holds the stream bit it came from (marker bit b as b, data bit k as 16 + k) or -1
// for a cleared zero. Collars shift only in the cycles of a link shift, except the one whose
// chain_en_i is held, which shifts in every cycle or never. chain_si_o is 0 between shifts.
class tb_cycle_chain;
  localparam int ZERO = -1;

  int lengths[N_MEMS];  // segment of each collar, collar 0 first
  int held;
  bit value;
  int cells[N_MEMS][$];  // bit 0 of each segment first

  function new(int lengths[N_MEMS], int held, bit value);
    this.lengths = lengths;
    this.held = held;
    this.value = value;
  endfunction

  // Symbols of the bits that leave the chain, one per shift, for a plain OPEN whose shifts
  // come in the given cycles (any common offset).
  function void run(longint unsigned shifts[$], ref int out[$]);
    int outputs[N_MEMS];
    int k = 0;
    out.delete();
    foreach (cells[m]) begin
      cells[m].delete();
      repeat (lengths[m]) cells[m].push_back(ZERO);
    end
    if (shifts.size() == 0) return;
    for (longint unsigned t = shifts[0]; t <= shifts[$]; t++) begin
      bit shift_now = k < shifts.size() && shifts[k] == t;
      foreach (cells[m]) outputs[m] = cells[m][0];
      if (shift_now) out.push_back(outputs[N_MEMS-1]);
      foreach (cells[m])
        if (m == held ? value : shift_now) begin
          void'(cells[m].pop_front());
          cells[m].push_back(m == 0 ? (shift_now ? k : ZERO) : outputs[m-1]);
        end
      if (shift_now) k++;
    end
  endfunction

  // Data bits that make the out-stream pass the rules of a plain load: zeros below bit L and
  // the marker at L to L+15. Returns 0 when no data can.
  static function bit data_for(int out[$], int length, ref int want[int]);
    want.delete();
    if (out.size() != length + 16) return 0;
    foreach (out[p]) begin
      bit needed = p < length ? 1'b0 : tj_chain_model::MARKER[p-length];
      if (out[p] == ZERO) begin
        if (needed) return 0;
      end else if (out[p] < 16) begin
        if (tj_chain_model::MARKER[out[p]] != needed) return 0;
      end else begin
        int bit_index = out[p] - 16;
        if (want.exists(bit_index) && want[bit_index] != int'(needed)) return 0;
        want[bit_index] = int'(needed);
      end
    end
    return 1;
  endfunction

  // Values of the out-stream for the given data.
  static function void values(int out[$], bit data[$], ref bit stream[$]);
    stream.delete();
    foreach (out[p])
      stream.push_back(out[p] == ZERO ? 1'b0 : out[p] < 16 ? tj_chain_model::MARKER[out[p]] : data[out[p]-16]);
  endfunction
endclass

// HELD SHIFT ENABLE WITH PAUSED PLAIN LOADS
// Base of the APB and boot cases. A calibration load with the same timing gives the cycles of
// the shifts, and the data is then chosen so that the out-stream of the held collar would pass
// the rules of a plain load. The UPDATE must fail all the same.
class tb_enable_pause_test extends tb_enable_test;
  int lengths[N_MEMS];
  int crafted;  // loads whose out-stream passes the rules
  int tried;

  function void chain_lengths();
    for (int m = 0; m < N_MEMS; m++) lengths[m] = env.segment_length(tb_env::number(cluster, m));
  endfunction

  function int prefix(int collar);
    int total = 0;
    for (int m = 0; m < collar; m++) total += lengths[m];
    return total;
  endfunction

  function void shifts_since(int from, ref longint unsigned shifts[$]);
    shifts.delete();
    for (int k = from; k < tb_link_pkg::shift_log[cluster].size(); k++) shifts.push_back(tb_link_pkg::shift_log[cluster][k]);
  endfunction

  // Out-stream of the held chain for the shifts seen, and whether it passes the stream rules.
  function bit predicted(longint unsigned shifts[$], bit data[$], ref bit stream[$]);
    tb_cycle_chain model = new(lengths, at, stuck);
    int out[$];
    model.run(shifts, out);
    tb_cycle_chain::values(out, data, stream);
    return tj_chain_model::stream_ok(stream, chain.length);
  endfunction

  function bit plan_data(longint unsigned shifts[$], ref int want[int]);
    tb_cycle_chain model = new(lengths, at, stuck);
    int out[$];
    model.run(shifts, out);
    return tb_cycle_chain::data_for(out, chain.length, want);
  endfunction

  static function bit same_spacing(longint unsigned a[$], longint unsigned b[$]);
    if (a.size() != b.size()) return 0;
    for (int k = 1; k < a.size(); k++) if (a[k] - a[k-1] != b[k] - b[k-1]) return 0;
    return 1;
  endfunction

  function string gap_text(longint unsigned shifts[$]);
    string text = "";
    for (int k = 1; k < shifts.size(); k++)
      if (shifts[k] - shifts[k-1] != 2) text = {text, $sformatf(" %0d:%0d", k, shifts[k] - shifts[k-1])};
    return text == "" ? " none" : text;
  endfunction
endclass

// APB CHAIN ACCESS
// Every collar first gets committed spares over the intact chain. With the enable held, plain
// loads then pause between CHAIN_DATA writes, for hundreds of cycles where the marker sits in
// the held collar and at random elsewhere. Every other load keeps one set of pauses and carries
// data crafted for the spacing of the previous load with those pauses. The spacing can move by
// a few cycles from one load to the next, so crafted loads are repeated, up to 16 more, until
// enough of them pass the stream rules.
class test_enable_pause extends tb_enable_pause_test;
  virtual task run_case();
    repair_state_t image[int];
    int loads = 8;
    int wanted = 2;  // loads that must pass the stream rules with the enable held at 1
    int plan[$];
    longint unsigned timing[$];
    bit [31:0] reads[$];
    bit zeros[$];
    void'($value$plusargs("loads=%d", loads));
    void'($value$plusargs("crafted=%d", wanted));

    env.chain_fault(cluster, CHAIN_INTACT);
    pattern_image(cluster, 1, image);
    env.chain_load(cluster, image);
    env.chain_fault(cluster, CHAIN_ENABLE_STUCK, stuck, at);
    chain_lengths();
    check_ports("load over the intact chain");

    // a closed load measures the spacing for the first crafted load
    plan_gaps(1, plan);
    repeat (chain.length) zeros.push_back(1'b0);
    paced_load(plan, zeros, 0, timing, reads);

    for (int n = 0; n < loads; n++) begin
      int gaps[$];
      longint unsigned shifts[$];
      if (n % 2 == 0) gaps = plan;
      else plan_gaps(0, gaps);
      one_load(n, gaps, stuck && n % 2 == 0, timing, shifts);
      if (n % 2 == 0) timing = shifts;
    end

    // more crafted loads until enough of them met the spacing they were made for
    for (int n = loads; stuck && crafted < wanted && n < loads + 16; n++) begin
      longint unsigned shifts[$];
      one_load(n, plan, 1, timing, shifts);
      timing = shifts;
    end
    $display("[%0d] %s: %0d of %0d loads pass the stream rules", cycle, label, crafted, tried);
    if (stuck) env.check(crafted >= wanted, $sformatf("%s: %0d loads passed the stream rules, %0d needed to prove the case",
                                                      label, crafted, wanted));
  endtask

  // Pauses before each CHAIN_DATA write and before UPDATE. A write whose first shift meets the
  // marker inside the held collar gets a long one.
  function void plan_gaps(bit steady, ref int gaps[$]);
    int writes = (chain.length + 31) / 32;
    int first = prefix(at) + 16;
    int last = prefix(at) + lengths[at];
    gaps.delete();
    for (int w = 0; w <= writes; w++) begin
      int shifted = 16 + 32 * w;
      bit marker_held = w < writes && shifted >= first && shifted <= last;
      if (marker_held) gaps.push_back($urandom_range(150, 600));
      else if (steady || $urandom_range(1)) gaps.push_back(0);
      else gaps.push_back($urandom_range(1, 600));
    end
  endfunction

  // One plain load with the given pauses. With update clear it only measures the shifts.
  task paced_load(int gaps[$], bit data[$], bit update, ref longint unsigned shifts[$], ref bit [31:0] reads[$]);
    int from;
    bit [31:0] word;
    reads.delete();
    from = tb_link_pkg::shift_log[cluster].size();
    env.chain_command(cluster, 2);
    for (int k = 0; 32 * k < chain.length; k++) begin
      bit [31:0] value = '0;
      for (int b = 0; b < 32 && 32 * k + b < chain.length; b++) value[b] = data[32*k+b];
      env.idle(gaps[k]);
      env.chain_command(cluster, -1, value);
      env.apb.read(REG_CHAIN_DATA, word);
      reads.push_back(word);
    end
    env.idle(gaps[$]);
    shifts_since(from, shifts);
    env.chain_command(cluster, update ? 4 : 5);
  endtask

  task one_load(int n, int gaps[$], bit craft, longint unsigned timing[$], ref longint unsigned shifts[$]);
    bit data[$];
    bit stream[$];
    bit [31:0] reads[$];
    bit [31:0] word;
    int want[int];
    bit passes;
    string what;

    repeat (chain.length) data.push_back(1'($urandom_range(1)));
    if (craft) begin
      if (plan_data(timing, want)) foreach (want[k]) data[k] = 1'(want[k]);
      else craft = 0;
    end
    what = $sformatf("load %0d (%s, pauses", n, craft ? "crafted data" : "random data");
    foreach (gaps[k]) what = {what, $sformatf(" %0d", gaps[k])};
    what = {what, ")"};

    tried++;
    env.apb.write(REG_ERROR, 32'h0);
    paced_load(gaps, data, 1, shifts, reads);
    if (craft && !same_spacing(shifts, timing))
      $display("[%0d] %s: spacing differs from the load it was crafted for, gaps%s against%s", cycle, what,
               gap_text(shifts), gap_text(timing));

    // the bits read back follow the held chain at the spacing seen
    passes = predicted(shifts, data, stream);
    if (passes) crafted++;
    $display("[%0d] %s, %s: %0d shifts, gaps%s, stream rules %s", cycle, label, what, shifts.size(), gap_text(shifts),
             passes ? "pass" : "fail");
    env.check(shifts.size() == chain.length + 16, $sformatf("%s, %s: %0d shifts, expected %0d", label, what,
                                                            shifts.size(), chain.length + 16));
    foreach (reads[k]) begin
      bit [31:0] expected = '0;
      int gone = 16 + (chain.length < 32 * k + 32 ? chain.length : 32 * k + 32);
      for (int b = 0; b < 32; b++) if (32 * k + b < gone && 32 * k + b < stream.size()) expected[b] = stream[32*k+b];
      env.check(reads[k] == expected, $sformatf("%s, %s: CHAIN_DATA word %0d reads 0x%08h, held-chain model 0x%08h",
                                                label, what, k, reads[k], expected));
    end

    // the UPDATE fails whatever the stream shows
    env.apb.read(REG_CHAIN_CTRL, word);
    env.check(!word[1] && word[2], $sformatf("%s, UPDATE after %s: CHAIN_CTRL 0x%08h, expected closed with error",
                                             label, what, word));
    check_error(ERR_CHAIN, {label, ", UPDATE after ", what});
    env.apb.read(REG_LINK_STATUS + 16'(4 * cluster), word);
    env.check(word[3], $sformatf("%s, UPDATE after %s: LINK_STATUS 0x%04h, expected chain_error", label, what,
                                 word[15:0]));
    check_ports({"UPDATE after ", what});
  endtask
endclass

// BOOT LOAD
// The held cluster's records are chosen for the timing of the boot, and records of an absent
// cluster (which the loader reads and drops) are placed ahead of one slot. The timing is taken
// from a boot with the same image, until the image repeats. A first load keeps its pace, so the
// loader should not wait for that slot. A boot whose shifts of the held chain come exactly two
// cycles apart proves the case for every image when the cycle model finds no data that passes
// the stream rules at that spacing.
class test_boot_enable_pause extends tb_enable_pause_test;
  int wait_slot = 2;  // slot the filler records stand ahead of
  int filler = 40;  // records of the absent cluster ahead of that slot

  virtual task run_case();
    tj_fuse_record_t records[$];
    repair_state_t states[int];
    repair_state_t merged[int];
    longint unsigned shifts[$];
    bit data[$];
    bit stream[$];
    bit ok;
    bit done;
    bit settled = 0;
    bit paced;
    bit possible;
    int round;
    int last = 0;  // the boot whose shifts are judged

    require_fuse(ok);
    if (!ok) return;
    void'($value$plusargs("wait_slot=%d", wait_slot));
    void'($value$plusargs("filler=%d", filler));
    chain_lengths();
    new_store();

    for (round = 0; round < 5 && !settled; round++) begin
      repair_state_t next[int];
      int want[int];
      int from;
      image_of(states, records);
      preset(store.image);
      store.merge(merged);
      env.encode_chain(cluster, merged, data);
      from = tb_link_pkg::shift_log[cluster].size();
      boot(done);
      if (!done) return;
      last = round;
      shifts_since(from, shifts);
      $display("[%0d] %s, boot %0d: %0d records, %0d shifts, gaps%s", cycle, label, round, records.size(),
               shifts.size(), gap_text(shifts));
      if (!plan_data(shifts, want)) break;
      if (!states_for(want, next)) break;
      settled = same_states(next, states);
      states = next;
    end

    // the last boot ran with the image its timing asks for, when one was found
    ok = predicted(shifts, data, stream);
    paced = shifts.size() == chain.length + 16 && gap_text(shifts) == " none";
    begin
      int any[int];
      possible = plan_data(shifts, any);
    end
    $display("[%0d] %s: boot %0d %s, stream rules %s, %s", cycle, label, last,
             settled ? "crafted" : "not crafted", ok ? "pass" : "fail",
             paced ? "paced with no gap" : "paused");
    if (stuck && paced)
      env.check(!possible, $sformatf("%s: the boot kept its pace, yet data exists that passes the stream rules", label));
    else if (stuck)
      env.check(settled && ok, $sformatf("%s: no record image passes the stream rules, so the case proves nothing",
                                         label));
    check_load(merged, "boot with filler records");
  endtask

  // Records of the held cluster's states, with filler records ahead of the waiting slot.
  function void image_of(repair_state_t states[int], ref tj_fuse_record_t records[$]);
    tj_fuse_record_t real_records[$];
    int placed = 0;
    store = new();
    store.set_layout(N_CLUSTERS, N_MEMS, env.types, TYPE_MAP);
    store.records_of(states, real_records);
    records.delete();
    foreach (real_records[k]) begin
      if (placed == 0 && N_MEMS - 1 - real_records[k].mem > wait_slot) begin
        add_filler(records);
        placed = 1;
      end
      records.push_back(real_records[k]);
    end
    if (placed == 0) add_filler(records);
    void'(store.append(records));
  endfunction

  function void add_filler(ref tj_fuse_record_t records[$]);
    repeat (filler)
      records.push_back('{cluster: MAX_CLUSTERS - 1, mem: N_MEMS - 1 - wait_slot, col: 0, spare: 0, addr: 1});
  endfunction

  // Repairs whose chain stream holds the wanted bits, zeros elsewhere, with every spare that
  // has an address bit set enabled. Returns 0 when a wanted enable of 0 forbids that.
  function bit states_for(int want[int], ref repair_state_t states[int]);
    bit wanted[$];
    bit again[$];
    repeat (chain.length) wanted.push_back(1'b0);
    foreach (want[k]) wanted[k] = 1'(want[k]);
    states.delete();
    env.decode_chain(cluster, wanted, states);
    foreach (states[num]) begin
      type_entry_t e = env.entry_of(num);
      repair_state_t st = states[num];
      for (int i = 0; i < int'(e.spare_rows); i++) if (st.row_addr[i] != 0) st.row_en[i] = 1'b1;
      for (int j = 0; j < int'(e.spare_cols); j++) if (st.col_bit[j] != 0) st.col_en[j] = 1'b1;
      states[num] = st;
    end
    env.encode_chain(cluster, states, again);
    foreach (want[k]) if (again[k] != 1'(want[k])) return 0;
    return 1;
  endfunction

  static function bit same_states(repair_state_t a[int], repair_state_t b[int]);
    if (a.size() != b.size()) return 0;
    foreach (a[num]) if (!b.exists(num) || a[num] != b[num]) return 0;
    return 1;
  endfunction

  task check_load(repair_state_t merged[int], string when);
    repair_state_t expected[int] = merged;
    check_boot_status(32'(1) << cluster);
    for (int m = 0; m < N_MEMS; m++) expected[tb_env::number(cluster, m)] = '0;
    check_registers(expected, {label, ", ", when});
    check_busy(cluster, when);
  endtask
endclass

function automatic tb_test create_enable_pause_test(string name);
  case (name)
    "enable_pause": begin
      test_enable_pause t = new();
      return t;
    end
    "boot_enable_pause": begin
      test_boot_enable_pause t = new();
      return t;
    end
    default: return null;
  endcase
endfunction
