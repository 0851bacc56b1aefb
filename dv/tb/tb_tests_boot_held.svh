// CLUSTER RESET WHILE THE BOOT'S DN_RELEASE WAITS
// One pass in key order. A RESULT read of cluster 0 is placed so that its DN_RESULT falls due in
// the cycle in which the DN_RELEASE of a reference boot left the hub, and the placement that
// makes that DN_RELEASE wait is kept. Cluster 0 is then reset alone for one cycle, each offset
// from a fresh chip reset, with its UP_HELLO swept across the wait. Each offset must end with
// DN_RELEASE and a clear BOOT_CHAIN_ERR bit, or with its bit set and no DN_RELEASE, and the last
// offset before the first release is run again without the read, where it must be released.
class test_boot_restart_release_held extends tb_boot_restart_test;
  localparam int FIRST = -6;  // UP_HELLO on the hub's pins against the reference DN_RELEASE
  localparam int LAST = 2;
  localparam int HELLO_DELAY = 2;  // reset end to UP_HELLO on the hub's pins, besides the up stages
  localparam int PLACES = 2;  // DN_RESULT placements tried on either side of the reference release
  localparam int READ_WAIT = 500;
  localparam longint NO_HELLO = -1000;

  int release_ref[N_CLUSTERS];  // reference DN_RELEASE, cycles after reset release
  int update_ref[N_CLUSTERS];  // reference UPDATE answers at the hub
  int done_gap;  // reference repair_done after the last DN_RELEASE
  int result_delay;  // setup phase of a RESULT read to its DN_RESULT on an idle port
  int place;  // DN_RESULT due against the reference release
  bit reads;  // a trial places the read
  string outcome[int];  // of the sweep with the read, by offset
  longint hello_seen[int];  // against the reference release
  string last_outcome;
  longint last_hello;

  // read thread
  longint unsigned read_target;
  longint unsigned read_setup;
  bit read_done;
  bit read_error;
  bit [31:0] read_word;

  virtual task body();
    bit ok;
    tj_fuse_record_t dropped;
    int offsets[$];
    int last_held;  // last offset not released, before the first that is
    string held_text;

    require_fuse(ok);
    if (!ok) return;
    process::self().srandom(env.seed);
    write_image(-1, dropped);
    if (env.failures != 0) return;
    $display("[%0d] %0d records, chains of %0d and %0d bits", cycle, store.valid_records(), env.chain_length(0),
             env.chain_length(1));

    reference();
    if (env.failures != 0) return;
    stop_at_failure = 0;
    calibrate(ok);
    if (!ok) return;

    // sweep with the release held
    reads = 1;
    for (int offset = FIRST; offset <= LAST; offset++) offsets.push_back(offset);
    sweep(offsets);
    check_outcomes(offsets, last_held);
    if (last_held < FIRST) return;

    // The port took this UP_HELLO while the release waited only if the same reset without the
    // read lets the release leave first.
    held_text = outcome[last_held];
    reads = 0;
    trial(last_held);
    $display("[%0d] UP_HELLO due at %0d: %s with the read, %s without it", cycle, last_held, held_text,
             last_outcome);
    env.check(last_outcome == "released" && last_hello == hello_seen[last_held],
              $sformatf({"UP_HELLO due at %0d (seen at %0d and %0d): %s without the read, expected released, ",
                         "so the sweep did not reach a cycle in which the release waited"}, last_held,
                        hello_seen[last_held], last_hello, last_outcome));
  endtask

  // REFERENCE BOOT
  // No read and no reset, then a RESULT read on the idle port for the delay to its DN_RESULT.
  task reference();
    bit ok;
    up_chain_t reply;
    longint unsigned cycles[$];
    longint unsigned sent[$];
    int last = 0;

    start_boot();
    wait_boot_end("reference boot", ok);
    if (!ok) return;
    for (int c = 0; c < N_CLUSTERS; c++) begin
      longint unsigned at = answer_at(c, LCH_UPDATE, reply);
      env.check(at != 0 && reply.marker_ok && !reply.refused,
                $sformatf("reference boot: cluster %0d UPDATE answered in cycle %0d, marker_ok %0d, refused %0d", c, at,
                          reply.marker_ok, reply.refused));
      check_commands(c, "LCH_OPEN_PACED LCH_UPDATE", "reference boot");
      hub_releases(c, 0, cycles);
      env.check(cycles.size() == 1, $sformatf("reference boot: %0d DN_RELEASE to cluster %0d", cycles.size(), c));
      if (at == 0 || cycles.size() != 1) return;
      update_ref[c] = int'(at - release_cycle);
      release_ref[c] = int'(cycles[0] - release_cycle);
      if (release_ref[c] > last) last = release_ref[c];
      check_busy(c, 0, "reference boot");
    end
    done_gap = boot_cycles - last;
    check_status(32'h0, ERR_NONE, "reference boot");
    check_registers(merged, "reference boot");

    read_target = cycle + 4;
    read_result();
    hub_opcodes(0, DN_RESULT, read_setup, sent);
    env.check(!read_error && read_word == 32'h0 && sent.size() == 1,
              $sformatf("RESULT[0][0] after the reference boot: 0x%08h, PSLVERR %0d, %0d DN_RESULT, expected 0, none and one",
                        read_word, read_error, sent.size()));
    env.check_waits("RESULT[0][0] after the reference boot", 14 + env.round_trip(0));
    if (sent.size() != 1) return;
    result_delay = int'(sent[0] - read_setup);
    $display("[%0d] reference boot: UPDATE answers %0d and %0d, DN_RELEASE %0d and %0d, repair_done %0d (cycles after reset release), DN_RESULT %0d cycles after the read's setup phase",
             cycle, update_ref[0], update_ref[1], release_ref[0], release_ref[1], boot_cycles, result_delay);
  endtask

  // PLACEMENT OF THE READ
  // Boots without a reset, each with the read due at another cycle around the reference release.
  task calibrate(output bit ok);
    int best = 0;
    string text = "";
    reads = 1;
    for (int due = -PLACES; due <= PLACES; due++) begin
      int waited;
      clean_trial(due, waited);
      text = {text, $sformatf(" %0d:%0d", due, waited)};
      if (waited > best) begin
        best = waited;
        place = due;
      end
    end
    $display("[%0d] cycles cluster 0's DN_RELEASE waited, by DN_RESULT due against the reference release:%s", cycle,
             text);
    ok = best > 0;
    if (!ok) env.fail("no placement of the RESULT read made cluster 0's DN_RELEASE wait, so no sweep can reach it");
    else $display("[%0d] the sweep places the DN_RESULT due at %0d, where the release waits %0d cycles", cycle, place, best);
  endtask

  // Every cluster released with the merge, the read answered, and repair_done following the last
  // DN_RELEASE as in the reference.
  task clean_trial(int due, output int waited);
    bit ok;
    longint unsigned cycles[$];
    longint unsigned sent[$];
    int last = 0;
    string when = $sformatf("DN_RESULT due at %0d without a reset", due);

    waited = -1;
    start_boot();
    read_target = release_cycle + longint'(release_ref[0] + due - result_delay);
    start_read();
    wait_boot_end(when, ok);
    if (!ok) return;
    wait_read(when, ok);
    if (!ok) return;
    check_boot_timing(when, 1);
    for (int c = 0; c < N_CLUSTERS; c++) begin
      int at;
      hub_releases(c, 0, cycles);
      env.check(cycles.size() == 1, $sformatf("%s: %0d DN_RELEASE to cluster %0d", when, cycles.size(), c));
      if (cycles.size() != 1) return;
      at = int'(cycles[0] - release_cycle);
      env.check(at >= release_ref[c], $sformatf("%s: DN_RELEASE to cluster %0d at %0d, before the reference %0d", when,
                                                c, at, release_ref[c]));
      if (at > last) last = at;
      if (c == 0) waited = at - release_ref[0];
      check_busy(c, 0, when);
    end
    env.check(boot_cycles - last == done_gap,
              $sformatf("%s: repair_done at %0d, %0d cycles after the last DN_RELEASE, expected %0d as in the reference",
                        when, boot_cycles, boot_cycles - last, done_gap));
    hub_opcodes(0, DN_RESULT, 0, sent);
    env.check(!read_error && read_word == 32'h0 && sent.size() == 1,
              $sformatf("%s: RESULT[0][0] 0x%08h, PSLVERR %0d, %0d DN_RESULT, expected 0, none and one", when,
                        read_word, read_error, sent.size()));
    $display("[%0d] %s: DN_RESULT %0d, DN_RELEASE %0d against the reference release, repair_done %0d", cycle, when,
             sent.size() == 0 ? 0 : longint'(sent[0] - release_cycle) - release_ref[0], waited, boot_cycles);
    check_status(32'h0, ERR_NONE, when);
    check_registers(merged, when);
  endtask

  // SWEEP
  virtual task trial(int offset);
    bit ok;
    bit answered_read;
    bit [31:0] chain_errors;
    longint unsigned cycles[$];
    longint unsigned other[$];
    longint unsigned sent[$];
    longint unsigned base;
    longint unsigned start_at;
    longint unsigned end_at;
    longint unsigned hello;
    int losses;
    string when = $sformatf("UP_HELLO due at %0d with the read", offset);

    if (!reads) when = $sformatf("UP_HELLO due at %0d without the read", offset);
    last_outcome = "none";
    last_hello = NO_HELLO;
    start_boot();
    base = release_cycle + longint'(release_ref[0]);
    losses = tb_link_pkg::link_losses[0];
    if (reads) begin
      read_target = base + longint'(place - result_delay);
      start_read();
    end
    start_at = base + longint'(offset - env.stages_up(0) - HELLO_DELAY - 1);
    while (cycle < start_at) @(env.sys.cb);
    env.drive_reset(BLOCK_CLUSTER, 0, 1'b0);
    env.idle(1);
    env.drive_reset(BLOCK_CLUSTER, 0, 1'b1);
    end_at = cycle;
    wait_boot_end(when, ok);
    if (!ok) return;
    wait_link_back(0, losses, when, ok);
    if (!ok) return;
    if (reads) begin
      wait_read(when, ok);
      if (!ok) return;
    end
    check_boot_timing(when, 0);

    hello = first_up(0, UP_HELLO, start_at);
    hub_releases(0, 0, cycles);
    hub_releases(1, 0, other);
    hub_opcodes(0, DN_RESULT, 0, sent);
    env.apb.read(REG_BOOT_CHAIN_ERR, chain_errors);
    if (hello != 0) last_hello = longint'(hello - base);
    if (reads) hello_seen[offset] = last_hello;
    $display("[%0d] %s: reset %0d to %0d, UP_HELLO %s, DN_RESULT %s, DN_RELEASE %s (against the reference release), BOOT_CHAIN_ERR 0x%08h",
             cycle, when, longint'(start_at - base), longint'(end_at - base),
             hello == 0 ? "none" : $sformatf("%0d", longint'(hello - base)),
             sent.size() == 0 ? "none" : $sformatf("%0d", longint'(sent[0] - base)),
             cycles.size() == 0 ? "none" : $sformatf("%0d", longint'(cycles[0] - base)), chain_errors);

    // released or failed, never neither and never both
    if (cycles.size() == 1 && chain_errors == 32'h0) last_outcome = "released";
    else if (cycles.size() == 0 && chain_errors == 32'h1) last_outcome = "failed";
    else begin
      last_outcome = "wrong";
      env.fail($sformatf("%s: %0d DN_RELEASE to cluster 0 with BOOT_CHAIN_ERR 0x%08h, expected one with 0x0 or none with 0x1",
                         when, cycles.size(), chain_errors));
    end
    if (reads) outcome[offset] = last_outcome;
    if (cycles.size() != 0) begin
      longint waited = longint'(cycles[0] - base);
      env.check(waited >= 0, $sformatf("%s: DN_RELEASE %0d cycles before the reference one", when, -waited));
      if (reads)
        env.check(waited >= 1, $sformatf("%s: DN_RELEASE left with the read placed but did not wait", when));
    end
    $display("[%0d] %s: cluster 0 %s%s", cycle, when, last_outcome,
             cycles.size() != 0 ? $sformatf(", its DN_RELEASE waited %0d cycles", longint'(cycles[0] - base)) :
             sent.size() != 0 && sent[0] == base ? ", its DN_RELEASE waited behind DN_RESULT until the link was lost" : "");

    // the read is answered unless the reset took its DN_RESULT, and a refused read returns zero
    if (reads) begin
      longint unsigned reply_at = first_up(0, UP_RESULT, sent.size() == 0 ? start_at : sent[0]);
      answered_read = sent.size() != 0 && reply_at != 0 && (hello == 0 || reply_at < hello);
      env.check(read_word == 32'h0 && read_error == !answered_read,
                $sformatf("%s: RESULT[0][0] 0x%08h with PSLVERR %0d, expected 0 with PSLVERR %0d", when, read_word,
                          read_error, !answered_read));
    end

    check_restart_end(chain_errors, hello, end_at, other.size(), when);
  endtask

  // Both outcomes, with a single change from failed to released.
  function void check_outcomes(int offsets[$], output int last_held);
    int released = 0;
    int failed = 0;
    string text = "";
    string first_released = "";
    last_held = FIRST - 1;
    foreach (offsets[k]) begin
      string seen = outcome.exists(offsets[k]) ? outcome[offsets[k]] : "none";
      text = {text, $sformatf(" %0d:%s", offsets[k], seen)};
      if (seen == "released") begin
        released++;
        if (first_released == "") first_released = $sformatf("%0d", offsets[k]);
      end else begin
        if (first_released == "") last_held = offsets[k];
        if (seen != "failed") continue;
        failed++;
        if (first_released != "")
          env.fail($sformatf("UP_HELLO due at %0d failed the boot, but the earlier offset %s was released", offsets[k],
                             first_released));
      end
    end
    $display("[%0d] outcome with the release held, by UP_HELLO due against the reference release:%s", cycle, text);
    env.check(released != 0 && failed != 0,
              $sformatf("the sweep from %0d to %0d missed the end of the boot: %0d offsets released, %0d failed",
                        offsets[0], offsets[$], released, failed));
    if (released == 0) last_held = FIRST - 1;
  endfunction

  // The UPDATE answers come in the reference cycles, so the release is requested in the same
  // cycle. A reset can take cluster 0's answer.
  function void check_boot_timing(string when, bit every);
    up_chain_t reply;
    for (int c = 0; c < N_CLUSTERS; c++) begin
      longint unsigned at = answer_at(c, LCH_UPDATE, reply);
      if (at == 0 && c == 0 && !every) continue;
      env.check(at != 0 && int'(at - release_cycle) == update_ref[c],
                $sformatf("%s: cluster %0d UPDATE answered at %0d, the reference at %0d", when, c,
                          at == 0 ? -1 : longint'(at - release_cycle), update_ref[c]));
    end
  endfunction

  // RESULT READ
  // Setup phase in cycle read_target exactly, with no gap drawn.
  task read_result();
    bit [31:0] word;
    bit slverr;
    env.apb.bus.get();
    @(env.apb.vif.cb);
    while (cycle < read_target) @(env.apb.vif.cb);
    read_setup = cycle;
    env.apb.transfer(0, result_addr(0, 0), 32'h0, 4'h0, word, slverr);
    env.apb.bus.put();
    read_word = word;
    read_error = slverr;
    read_done = 1;
  endtask

  task start_read();
    read_done = 0;
    fork
      read_result();
    join_none
  endtask

  task wait_read(string when, output bit ok);
    int waited = 0;
    while (!read_done && waited++ < READ_WAIT) @(env.sys.cb);
    ok = read_done && read_setup == read_target;
    if (!read_done) env.fail($sformatf("%s: RESULT[0][0] read not answered", when));
    else if (!ok)
      env.fail($sformatf("%s: RESULT[0][0] read placed at %0d, %0d cycles after its target", when,
                         read_setup - release_cycle, read_setup - read_target));
  endtask
endclass

function automatic tb_test create_boot_held_test(string name);
  case (name)
    "boot_restart_release_held": begin
      test_boot_restart_release_held t = new();
      return t;
    end
    default: return null;
  endcase
endfunction
