// LINK REGISTERS
localparam bit [15:0] REG_LINK_READY = 16'h0038;
localparam bit [15:0] REG_LINK_STATUS = 16'h0280;

// TAP TEST BASE
class tb_tap_test extends tb_test;
  tb_jtag jtag;

  task open_tap();
    jtag = new(env.jtag, env.sys);
    jtag.start_pins();
    jtag.reset_tms();
  endtask

  function void close_tap();
    if (jtag != null && jtag.problems != 0)
      env.fail($sformatf("%0d JTAG problems, first: %s", jtag.problems, jtag.first_problem));
  endfunction

  static function bit [31:0] present_mask();
    return 32'((64'd1 << N_MEMS) - 1);
  endfunction

  static function bit [31:0] build_word();
    bit [31:0] word = '0;
    word[0] = HAS_OPTIONS;
    word[1] = HAS_OPTIONS;
    word[2] = HAS_OPTIONS;
    word[12:8] = 5'(N_CLUSTERS - 1);
    word[20:16] = 5'(N_MEMS - 1);
    return word;
  endfunction

  task tap_expect(bit [15:0] addr, bit [31:0] expected, string what);
    bit [31:0] value;
    jtag.read(addr, value);
    env.check(value == expected, $sformatf("%s over REGACC: 0x%08h, expected 0x%08h", what, value, expected));
  endtask

  task apb_expect(bit [15:0] addr, bit [31:0] expected, string what);
    bit [31:0] value;
    env.apb.read(addr, value);
    env.check(value == expected, $sformatf("%s over APB: 0x%08h, expected 0x%08h", what, value, expected));
  endtask

  // A report with nothing in it, as after a TAP reset.
  task expect_empty_report(string when);
    tb_regacc_report_t report;
    jtag.regacc_poll(report);
    env.check(!report.busy && !report.done && !report.error && !report.lost && report.addr == 0 && report.data == 0,
              $sformatf("REGACC report %s: busy %0d done %0d error %0d lost %0d address 0x%04h data 0x%08h", when,
                        report.busy, report.done, report.error, report.lost, report.addr, report.data));
  endtask

  // Cluster status the hub should hold after a finished run, from the model's verdicts.
  function bit [15:0] expected_status(int cluster);
    net_status_t status = '0;
    int finished = 0;
    status.ready = 1'b1;
    for (int m = 0; m < N_MEMS; m++) begin
      verdict_e verdict = model.outcome[cluster][m].verdict;
      if (verdict != VERDICT_NOT_TESTED) finished++;
      if (verdict == VERDICT_REPAIRED) status.any_repaired = 1'b1;
      if (verdict == VERDICT_UNREPAIRABLE) status.any_unrepairable = 1'b1;
      if (verdict == VERDICT_VERIFY_FAIL) status.any_verify_fail = 1'b1;
      if (verdict == VERDICT_SKIPPED || verdict == VERDICT_ABORTED) status.any_other = 1'b1;
    end
    status.finished = 6'(finished);
    return 16'(status);
  endfunction

  // Small memories only, so a run stays short. The 8,192-word memory is left out.
  function void short_list(ref int list[$]);
    list.delete();
    for (int c = 0; c < N_CLUSTERS; c++)
      for (int m = 0; m < N_MEMS; m++) begin
        int num = tb_env::number(c, m);
        if (row_count(env.entry_of(num)) * mux_count(env.entry_of(num)) <= 1024) list.push_back(num);
      end
  endfunction

  function void pick_memories(int count, ref int list[$]);
    int all[$];
    short_list(all);
    all.shuffle();
    list.delete();
    for (int k = 0; k < count && k < all.size(); k++) list.push_back(all[k]);
  endfunction
endclass

// BASIC ACCESS
// IDCODE, BYPASS, register lengths, REGACC reads, writes and refusals, with APB traffic on
// another register at the same time.
class test_tap_access extends tb_tap_test;
  virtual task body();
    bit [31:0] value;
    bit [15:0] unmapped[$] = '{16'h0180, 16'h0308, 16'h0800, 16'h001E};
    bit apb_running = 1;
    int apb_rounds;

    process::self().srandom(env.seed);
    open_tap();
    fork
      while (apb_running) begin
        bit [31:0] pattern = $urandom & 32'h0000_1F1F;
        env.apb.write(REG_SEC_VERIFY, pattern);
        apb_expect(REG_SEC_VERIFY, pattern, "SEC_VERIFY under TAP traffic");
        apb_expect(REG_ID, 32'h544A_0100, "ID under TAP traffic");
        apb_rounds++;
      end
      begin
        // identification and register lengths
        jtag.read_idcode(value);
        env.check(value == TAP_IDCODE, $sformatf("IDCODE 0x%08h", value));
        check_length(IR_IDCODE, 32, "IDCODE");
        check_length(IR_REGACC, REGACC_LEN, "REGACC");
        check_length(IR_NETWORK, N_CLUSTERS, "NETWORK with every SIB closed");
        check_length(IR_BYPASS, 1, "BYPASS");
        check_length(4'h3, 1, "unused code 0x3");
        check_length(4'h0, 1, "unused code 0x0");
        check_bypass();
        expect_empty_report("before any access");

        // reads and writes of real registers
        tap_expect(REG_ID, 32'h544A_0100, "ID");
        tap_expect(REG_BUILD, build_word(), "BUILD");
        tap_expect(REG_LINK_READY, 32'((64'd1 << N_CLUSTERS) - 1), "LINK_READY");
        value = 32'($urandom_range(1, 16'hFFFF));
        jtag.write(REG_BUDGET, value);
        tap_expect(REG_BUDGET, value, "BUDGET");
        apb_expect(REG_BUDGET, value, "BUDGET written over REGACC");
        env.apb.write(REG_BUDGET, value ^ 32'h0000_00FF);
        tap_expect(REG_BUDGET, value ^ 32'h0000_00FF, "BUDGET written over APB");
        for (int c = 0; c < N_CLUSTERS; c++) begin
          bit [31:0] mask = $urandom;
          jtag.write(REG_ENABLE + 16'(4 * c), mask);
          tap_expect(REG_ENABLE + 16'(4 * c), mask & present_mask(), $sformatf("ENABLE[%0d]", c));
          apb_expect(REG_ENABLE + 16'(4 * c), mask & present_mask(), $sformatf("ENABLE[%0d]", c));
        end
        jtag.write(REG_IRQ_EN, 32'h7);
        tap_expect(REG_IRQ_EN, 32'h7, "IRQ_EN");
        jtag.write(REG_IRQ_EN, 32'h0);

        // refusals set the report's ERROR flag and return zero
        jtag.write(REG_ID, 32'h1, 1);
        jtag.write(REG_STATUS, 32'h1, 1);
        jtag.write(result_addr(0, 0), 32'h1, 1);
        foreach (unmapped[k]) begin
          jtag.read(unmapped[k], value, 1);
          env.check(value == 0, $sformatf("refused REGACC read of 0x%04h returned 0x%08h", unmapped[k], value));
          jtag.write(unmapped[k], 32'h1, 1);
        end
        if (N_CLUSTERS < MAX_CLUSTERS) jtag.write(REG_ENABLE + 16'(4 * N_CLUSTERS), 32'h1, 1);
        apb_expect(REG_ERROR, 32'h0, "ERROR after refused REGACC accesses that carry no code");

        // Test-Logic-Reset clears the report
        jtag.reset_tms();
        expect_empty_report("after Test-Logic-Reset");
        jtag.read_idcode(value);
        env.check(value == TAP_IDCODE, $sformatf("IDCODE 0x%08h after Test-Logic-Reset", value));
        apb_running = 0;
      end
    join
    env.check(apb_rounds > 5, $sformatf("only %0d APB rounds ran beside the TAP", apb_rounds));
    close_tap();
  endtask

  task check_length(bit [3:0] code, int expected, string what);
    int length;
    jtag.select(code);
    jtag.measure_dr(128, length);
    env.check(length == expected, $sformatf("%s register is %0d bits, expected %0d", what, length, expected));
  endtask

  task check_bypass();
    tb_jtag_bits_t out;
    jtag.select(IR_BYPASS);
    jtag.scan_dr(8, tb_jtag_bits_t'(8'hFF), out);
    env.check(out[7:0] == 8'hFE, $sformatf("BYPASS shifted 0xff out as 0x%02h, expected 0xfe", out[7:0]));
  endtask
endclass

// TAP RESETS
// TRST with TCK stopped, TRST and Test-Logic-Reset with a REGACC access in flight, and an
// access in the first TCK cycle after each reset. APB traffic runs throughout.
class test_tap_trst extends tb_tap_test;
  virtual task body();
    bit apb_running = 1;
    int apb_rounds;
    bit [31:0] value;

    process::self().srandom(env.seed);
    open_tap();
    fork
      while (apb_running) begin
        bit [31:0] pattern = $urandom & 32'h0000_1F1F;
        env.apb.write(REG_SEC_SPARE, pattern);
        apb_expect(REG_SEC_SPARE, pattern, "SEC_SPARE under TAP resets");
        apb_rounds++;
      end
      begin
        trst_in_shift();
        trst_with_sibs_open();
        for (int k = 0; k < 8; k++) reset_in_flight(k % 4 == 3, 4 * k + $urandom_range(3));
        jtag.read_idcode(value);
        env.check(value == TAP_IDCODE, $sformatf("IDCODE 0x%08h at the end", value));
        apb_running = 0;
      end
    join
    env.check(apb_rounds > 5, $sformatf("only %0d APB rounds ran beside the TAP", apb_rounds));
    close_tap();
  endtask

  // TRST in Shift-DR of REGACC with TCK stopped: tdo_en falls at once and IDCODE is selected.
  task trst_in_shift();
    tb_jtag_bits_t out;
    jtag.select(IR_REGACC);
    jtag.step(1);
    jtag.step(0);
    jtag.step(0);
    jtag.wait_clk(2);
    env.check(jtag.vif.tdo_en === 1'b1, "tdo_en low in Shift-DR");
    @(negedge env.sys.clk);
    jtag.vif.trst_n = 1'b0;
    jtag.forget();
    jtag.wait_clk(2);
    env.check(jtag.vif.tdo_en === 1'b0 && jtag.vif.tdo === 1'b0,
              $sformatf("tdo_en %b tdo %b two clk cycles into TRST with TCK stopped", jtag.vif.tdo_en, jtag.vif.tdo));
    jtag.wait_clk(3);
    jtag.vif.trst_n = 1'b1;
    jtag.step(0);
    jtag.scan_dr(32, '0, out);
    env.check(out[31:0] == TAP_IDCODE, $sformatf("data register after TRST captured 0x%08h, not IDCODE", out[31:0]));
    expect_empty_report("after TRST");
  endtask

  // TRST with TCK stopped closes every SIB.
  task trst_with_sibs_open();
    bit [31:0] masks[MAX_CLUSTERS];
    tb_segment_t seen[int];
    bit [MAX_CLUSTERS-1:0] sibs;
    int length;
    foreach (masks[c]) masks[c] = present_mask();
    jtag.net_scan(MAX_CLUSTERS'((64'd1 << N_CLUSTERS) - 1), masks, seen, sibs);
    jtag.net_scan(jtag.sib_open, masks, seen, sibs);
    env.check(seen.size() == N_CLUSTERS, $sformatf("%0d segments open, expected %0d", seen.size(), N_CLUSTERS));
    jtag.trst(3);
    jtag.step(0);
    jtag.select(IR_NETWORK);
    jtag.measure_dr(200, length);
    env.check(length == N_CLUSTERS, $sformatf("NETWORK is %0d bits after TRST, expected %0d", length, N_CLUSTERS));
  endtask

  // A REGACC write of IRQ_EN, then a TAP reset some clk cycles after Update-DR with TCK
  // stopped. The write either took effect or was dropped and is never reported. A second
  // write begun in the first TCK cycle after the reset must be carried out, and last.
  task reset_in_flight(bit by_tms, int delay);
    bit [31:0] previous;
    bit [31:0] first = 32'($urandom_range(1, 7));
    bit [31:0] second = 32'($urandom_range(0, 7));
    bit [31:0] value;
    string how = by_tms ? "Test-Logic-Reset" : "TRST";
    tb_regacc_report_t report;

    env.apb.read(REG_IRQ_EN, previous);
    if (first == previous) first = first ^ 32'h1;
    jtag.regacc_start(1, REG_IRQ_EN, first);
    jtag.wait_clk(delay);
    if (by_tms) begin
      jtag.reset_tms();
    end else begin
      jtag.trst(2);
      jtag.step(0);
    end
    jtag.regacc_poll(report);
    env.check(!report.done && !report.busy, $sformatf("%s %0d clk cycles into a write: report busy %0d done %0d",
                                                       how, delay, report.busy, report.done));
    jtag.regacc_start(1, REG_IRQ_EN, second);
    jtag.regacc_wait(REG_IRQ_EN, report);
    env.check(!report.error && !report.lost, $sformatf("write after %s: error %0d lost %0d", how, report.error,
                                                       report.lost));
    jtag.wait_clk(64);
    env.apb.read(REG_IRQ_EN, value);
    env.check(value == second, $sformatf("IRQ_EN 0x%0h after %s %0d clk cycles into a write of 0x%0h, later write 0x%0h (before 0x%0h)",
                                         value, how, delay, first, second, previous));

    // a read cut off by TRST is never reported either
    if (by_tms) return;
    jtag.regacc_start(0, REG_ID, '0);
    jtag.wait_clk(delay);
    jtag.trst(2);
    jtag.step(0);
    expect_empty_report($sformatf("after TRST %0d clk cycles into a read", delay));
    jtag.idle(32);
    expect_empty_report($sformatf("32 TCK cycles after TRST %0d clk cycles into a read", delay));
  endtask
endclass

// CLK RESETS
// The hub's reset alone while a REGACC write to ENABLE is in flight, shorter than a TCK
// period with TCK running, and with TCK stopped. The write may have happened before the
// reset, so ENABLE ends at its reset value whatever the report says. An access whose
// Update-DR comes in the first cycle after the reset ends is carried out once.
class test_tap_clk_reset extends tb_tap_test;
  virtual task body();
    process::self().srandom(env.seed);
    open_tap();
    for (int k = 0; k < 6; k++) short_reset(3 * k + $urandom_range(2), $urandom_range(1, 7));
    for (int k = 0; k < 3; k++) stopped_reset(6 * k + $urandom_range(5), $urandom_range(1, 10));
    first_cycle_access();
    network_reset();
    close_tap();
  endtask

  function bit [31:0] other_mask();
    bit [31:0] mask;
    do mask = $urandom & present_mask(); while (mask == present_mask());
    return mask;
  endfunction

  // The links come up again and boot runs, then ENABLE must hold its reset value.
  task settle_and_check(int cluster, string what);
    env.wait_ready();
    jtag.idle(64);
    apb_expect(REG_ENABLE + 16'(4 * cluster), present_mask(), what);
    tap_expect(REG_ENABLE + 16'(4 * cluster), present_mask(), what);
  endtask

  // A reset that begins before the third rising TCK edge after Update-DR, or while TCK is
  // stopped, comes before the answer can reach the tck side, so the access must read as cut off.
  function void check_report(tb_regacc_report_t report, string what, bit must_lose);
    env.check(report.done && !report.busy, $sformatf("%s: access not reported done", what));
    env.check(report.lost == report.error && (!report.lost || report.data == 0),
              $sformatf("%s: error %0d lost %0d data 0x%08h", what, report.error, report.lost, report.data));
    if (must_lose) env.check(report.lost, $sformatf("%s: access reported finished, not cut off", what));
  endfunction

  task short_reset(int delay, int length);
    int cluster = $urandom_range(N_CLUSTERS - 1);
    bit [15:0] addr = REG_ENABLE + 16'(4 * cluster);
    tb_regacc_report_t report;
    string what = $sformatf("clk reset of %0d cycles %0d cycles after a REGACC write", length, delay);

    // Update-DR's rising edge came half a TCK period before regacc_start returned.
    jtag.regacc_start(1, addr, other_mask());
    env.pulse_reset(BLOCK_HUB, 0, delay, length);
    jtag.regacc_wait(addr, report);
    check_report(report, what, delay < 5 * jtag.half);
    settle_and_check(cluster, what);
  endtask

  task stopped_reset(int delay, int length);
    int cluster = $urandom_range(N_CLUSTERS - 1);
    bit [15:0] addr = REG_ENABLE + 16'(4 * cluster);
    tb_regacc_report_t report;
    string what = $sformatf("clk reset of %0d cycles with TCK stopped, %0d cycles after a REGACC write", length,
                            delay);

    jtag.regacc_start(1, addr, other_mask());
    env.pulse_reset(BLOCK_HUB, 0, delay, length);
    jtag.wait_clk(delay + length + 300);
    env.wait_ready();
    apb_expect(addr, present_mask(), {what, ", TCK still stopped"});
    jtag.regacc_wait(addr, report);
    check_report(report, what, 1);
    settle_and_check(cluster, what);
  endtask

  // The hub leaves reset in the clk cycle in which TCK leaves Update-DR.
  task first_cycle_access();
    int cluster = N_CLUSTERS - 1;
    bit [15:0] addr = REG_ENABLE + 16'(4 * cluster);
    bit [31:0] mask = other_mask();
    tb_regacc_report_t report;

    env.drive_reset(BLOCK_HUB, 0, 1'b0);
    jtag.wait_clk(20);
    fork
      jtag.regacc_scan(1, 1, addr, mask, report);
      begin
        while (jtag.state != TAP_UPDATE_DR) @(negedge env.sys.clk);
        jtag.wait_clk(jtag.half - 1);
        env.drive_reset(BLOCK_HUB, 0, 1'b1);
      end
    join
    env.check(!report.busy, "REGACC busy before the access in the first cycle after reset");
    jtag.regacc_wait(addr, report);
    env.check(report.done && !report.error && !report.lost,
              $sformatf("access in the first cycle after reset: error %0d lost %0d", report.error, report.lost));
    env.wait_ready();
    apb_expect(addr, mask, "ENABLE written in the first cycle after reset");
    env.apb.write(addr, present_mask());
  endtask

  // A clk reset while NETWORK fetches copies: STALE until a fresh copy, then the reset mask.
  task network_reset();
    bit [31:0] masks[MAX_CLUSTERS];
    tb_segment_t seen[int];
    bit [MAX_CLUSTERS-1:0] sibs;
    bit ready;
    foreach (masks[c]) masks[c] = present_mask();
    jtag.net_scan(MAX_CLUSTERS'(1), masks, seen, sibs);
    jtag.net_fresh(masks, seen);
    env.pulse_reset(BLOCK_HUB, 0, 0, 5);
    for (int n = 0; n < 200 && !ready; n++) begin
      jtag.idle(jtag.net_gap);
      jtag.net_scan(jtag.sib_open, masks, seen, sibs);
      ready = seen.exists(0) && !seen[0].stale && seen[0].status[0];
    end
    env.check(ready, "cluster 0 segment never fresh and ready after a clk reset");
    if (ready)
      env.check(seen[0].enable == present_mask(), $sformatf("cluster 0 segment ENABLE 0x%08h after a clk reset",
                                                            seen[0].enable));
    env.wait_ready();
    jtag.net_scan('0, masks, seen, sibs);
  endtask
endclass

// NETWORK WRITE AND RUN
// ENABLE masks written through the segments, a run that must use them, and then the
// segments' status against the model's verdicts.
class test_tap_network_run extends tb_tap_test;
  virtual task body();
    bit [31:0] masks[MAX_CLUSTERS];
    tb_segment_t seen[int];
    bit [MAX_CLUSTERS-1:0] sibs;
    bit [MAX_CLUSTERS-1:0] all_open = MAX_CLUSTERS'((64'd1 << N_CLUSTERS) - 1);
    int list[$];
    int length;

    process::self().srandom(env.seed);
    standard_setup();
    open_tap();
    pick_memories(5, list);
    foreach (list[k]) random_faults(list[k]);

    // open every SIB, then write masks that also name absent memories
    foreach (masks[c]) masks[c] = present_mask();
    jtag.net_scan(all_open, masks, seen, sibs);
    foreach (masks[c]) masks[c] = {8'($urandom_range(255)), 24'h0};
    foreach (list[k]) masks[list[k]/MAX_MEMS][list[k]%MAX_MEMS] = 1'b1;
    jtag.net_fresh(masks, seen);
    for (int c = 0; c < N_CLUSTERS; c++) begin
      bit [31:0] expected = masks[c] & present_mask();
      env.check(seen.exists(c), $sformatf("segment %0d not open", c));
      if (!seen.exists(c)) continue;
      env.check(seen[c].enable == expected, $sformatf("segment %0d ENABLE 0x%08h after a network write, expected 0x%08h",
                                                      c, seen[c].enable, expected));
      env.check(seen[c].status[0] && !seen[c].status[1] && !seen[c].status[2] && seen[c].status[15:14] == 0,
                $sformatf("segment %0d status 0x%04h before the run", c, seen[c].status));
      apb_expect(REG_ENABLE + 16'(4 * c), expected, $sformatf("ENABLE[%0d] after a network write", c));
      env.enables[c] = expected;
    end

    // the run takes the masks written through the network
    run_and_check(CTRL_ALL);

    jtag.net_fresh(masks, seen);
    for (int c = 0; c < N_CLUSTERS; c++) begin
      if (seen.exists(c))
        env.check(seen[c].status == expected_status(c), $sformatf("segment %0d status 0x%04h after the run, expected 0x%04h",
                                                                   c, seen[c].status, expected_status(c)));
      apb_expect(REG_LINK_STATUS + 16'(4 * c), 32'(expected_status(c)), $sformatf("LINK_STATUS[%0d] after the run", c));
    end

    // close every SIB with the same masks
    jtag.net_scan('0, masks, seen, sibs);
    jtag.select(IR_NETWORK);
    jtag.measure_dr(200, length);
    env.check(length == N_CLUSTERS, $sformatf("NETWORK is %0d bits with every SIB closed", length));
    for (int c = 0; c < N_CLUSTERS; c++)
      apb_expect(REG_ENABLE + 16'(4 * c), env.enables[c], $sformatf("ENABLE[%0d] after closing", c));
    close_tap();
  endtask
endclass

// NETWORK POLLING WITHOUT IDLE CYCLES
// Masks written through the segments, then polled with scans that go from Update-DR straight to
// Select-DR, each writing the same masks again, until no open segment captures STALE. The fresh
// copy must show the masks, and so must ENABLE over APB. Rounds use every SIB, one SIB, and a
// mask change in the middle of a poll.
class test_tap_network_poll extends tb_tap_test;
  int max_scans = 40;

  virtual task body();
    bit [31:0] masks[MAX_CLUSTERS];
    bit [MAX_CLUSTERS-1:0] all_open = MAX_CLUSTERS'((64'd1 << N_CLUSTERS) - 1);
    tb_segment_t seen[int];
    bit [MAX_CLUSTERS-1:0] sibs;

    process::self().srandom(env.seed);
    void'($value$plusargs("net_scans=%d", max_scans));
    open_tap();
    foreach (masks[c]) masks[c] = present_mask();
    jtag.net_scan(all_open, masks, seen, sibs);

    for (int round = 0; round < 6; round++) begin
      bit [MAX_CLUSTERS-1:0] open_next = round % 3 == 1 ? MAX_CLUSTERS'(1) << $urandom_range(N_CLUSTERS - 1) : all_open;
      foreach (masks[c]) masks[c] = $urandom;
      if (jtag.sib_open != open_next) jtag.net_scan(open_next, masks, seen, sibs, 1);
      poll(masks, round % 3 == 2, $sformatf("round %0d", round));
    end

    jtag.net_scan('0, masks, seen, sibs);
    close_tap();
  endtask

  // A capture comes before its own scan's write, so a fresh one must show the masks of the scan
  // before. The poll ends at a fresh capture once that scan wrote the masks in force.
  task poll(bit [31:0] masks[MAX_CLUSTERS], bit change, string what);
    tb_segment_t seen[int];
    bit [MAX_CLUSTERS-1:0] sibs;
    bit [31:0] earlier[MAX_CLUSTERS];
    bit done = 0;
    int scans = 0;

    jtag.net_scan(jtag.sib_open, masks, seen, sibs, 1);
    earlier = masks;
    while (!done && scans < max_scans) begin
      bit stale = 0;
      if (change && scans == 2) foreach (masks[c]) masks[c] = ~masks[c];
      jtag.net_scan(jtag.sib_open, masks, seen, sibs, 1);
      scans++;
      foreach (seen[c]) stale |= seen[c].stale;
      foreach (seen[c])
        if (!seen[c].stale)
          env.check(seen[c].enable == (earlier[c] & present_mask()), $sformatf(
                    "%s, poll %0d: segment %0d captured ENABLE 0x%08h with STALE clear, written before 0x%08h", what,
                    scans, c, seen[c].enable, earlier[c] & present_mask()));
      done = !stale;
      foreach (masks[c]) if (earlier[c] != masks[c]) done = 0;
      earlier = masks;
    end
    jtag.step(0);

    $display("[%0d] %s: %0d SIBs open, %0d back-to-back polls", cycle, what, $countones(jtag.sib_open), scans);
    env.check(done, $sformatf("%s: segments still stale after %0d back-to-back polls", what, scans));
    if (!done) return;
    foreach (seen[c]) begin
      env.check(seen[c].status[0] && seen[c].status[15:14] == 0,
                $sformatf("%s: segment %0d status 0x%04h", what, c, seen[c].status));
      apb_expect(REG_ENABLE + 16'(4 * c), masks[c] & present_mask(), $sformatf("%s: ENABLE[%0d]", what, c));
    end
  endtask
endclass

// CHAIN_CTRL OVER REGACC
// The open flag of CHAIN_CTRL read over REGACC while a chain is open, with the commands
// given from either side.
class test_tap_chain_open extends tb_tap_test;
  virtual task body();
    process::self().srandom(env.seed);
    open_tap();
    for (int c = 0; c < N_CLUSTERS; c++) begin
      bit [31:0] closed = 32'(c) << 8 | 32'(env.chain_length(c)) << 16;

      // opened over APB, read and closed over REGACC
      env.chain_command(c, CHAIN_OPEN);
      tap_expect(REG_CHAIN_CTRL, closed | 32'h2, $sformatf("CHAIN_CTRL of cluster %0d opened over APB", c));
      env.chain_command(c, -1, $urandom);
      tap_expect(REG_CHAIN_CTRL, closed | 32'h2, $sformatf("CHAIN_CTRL of cluster %0d after a shift", c));
      jtag.write(REG_CHAIN_CTRL, 32'(CHAIN_CLOSE) | 32'(c) << 8);
      wait_idle();
      tap_expect(REG_CHAIN_CTRL, closed, $sformatf("CHAIN_CTRL of cluster %0d closed over REGACC", c));

      // opened over REGACC, read over both, updated with the missing bits as zeros
      jtag.write(REG_CHAIN_CTRL, 32'(CHAIN_OPEN_ALL) | 32'(c) << 8);
      wait_idle();
      apb_expect(REG_CHAIN_CTRL, closed | 32'h2, $sformatf("CHAIN_CTRL of cluster %0d opened over REGACC", c));
      tap_expect(REG_CHAIN_CTRL, closed | 32'h2, $sformatf("CHAIN_CTRL of cluster %0d opened over REGACC", c));
      jtag.write(REG_CHAIN_CTRL, 32'(CHAIN_UPDATE) | 32'(c) << 8);
      wait_idle();
      tap_expect(REG_CHAIN_CTRL, closed, $sformatf("CHAIN_CTRL of cluster %0d after UPDATE", c));
    end
    close_tap();
  endtask

  task wait_idle();
    bit [31:0] word;
    int polls = 0;
    do begin
      env.apb.read(REG_CHAIN_CTRL, word);
      polls++;
    end while (word[0] && polls < 500);
    env.check(!word[0], "chain still busy");
  endtask
endclass

// OPENOCD OVER REMOTE_BITBANG
// OpenOCD runs the session script against the TAP: IDCODE, REGACC reads and writes, a run
// started and read back over REGACC, a NETWORK read and write, and TRST. The testbench loads
// the program and faults over APB, predicts the run, and checks every line OpenOCD prints.
class test_tap_openocd extends tb_tap_test;
  string lines[$];  // "tj" lines of the log, in order
  int next_line;
  int found;  // chain examinations that saw the IDCODE

  virtual task body();
    tb_bitbang server;
    string tool = "openocd";
    string script = "dv/tests/cases/tap_openocd.tcl";
    string setup;
    string enable_list = "";
    bit [31:0] masks[MAX_CLUSTERS];
    bit [31:0] net_mask;
    bit [31:0] start_word = CTRL_START | CTRL_ALL;
    int list[$];
    int budget;
    int sib;

    process::self().srandom(env.seed);
    void'($value$plusargs("openocd=%s", tool));
    void'($value$plusargs("openocd_script=%s", script));

    // program and faults over APB, budget and masks left to OpenOCD
    env.load_program(tb_program::standard());
    pick_memories(5, list);
    foreach (list[k]) random_faults(list[k]);
    budget = $urandom_range(15, 200);
    foreach (masks[c]) masks[c] = '0;
    foreach (list[k]) masks[list[k]/MAX_MEMS][list[k]%MAX_MEMS] = 1'b1;
    for (int c = 0; c < N_CLUSTERS; c++) begin
      env.enables[c] = masks[c];
      enable_list = {enable_list, $sformatf(" 0x%08h", masks[c])};
    end
    // The real-power check learns the budget from APB writes only, so the final value goes
    // over APB first and OpenOCD writes another value before it.
    env.set_budget(budget);
    sib = $urandom_range(N_CLUSTERS - 1);
    net_mask = $urandom;

    // prediction of the run OpenOCD will start
    foreach (srams[num]) srams[num].scramble_contents();
    build_model();
    model.predict_all(phase_sel(start_word));
    foreach (srams[num]) srams[num].ops.delete();

    // session
    jtag = new(env.jtag, env.sys);
    jtag.start_pins();
    server = new(jtag);
    setup = $sformatf({"set tj_clusters %0d; set tj_mems %0d; set tj_budget 0x%0h; set tj_enable {%s}; ",
                       "set tj_start 0x%0h; set tj_polls 2000; set tj_sib %0d; set tj_net_mask 0x%08h"}, N_CLUSTERS,
                      N_MEMS, budget, enable_list, start_word, sib, net_mask);
    server.serve(tool, setup, script, "/tmp/tj_openocd");
    foreach (server.problems[k]) env.fail($sformatf("OpenOCD session: %s", server.problems[k]));
    read_log(server.log);
    if (server.problems.size() == 0) void'(tb_bitbang_remove(server.log));
    $display("[%0d] OpenOCD: %0d pin writes, %0d samples, %0d resets, %0d tj lines", cycle, server.writes,
             server.samples, server.resets, lines.size());

    // every line against the specification and the model
    expect_line($sformatf("tj idcode 0x%08h", TAP_IDCODE));
    expect_line($sformatf("tj read 0x%04h 0x%08h error 0", REG_ID, 32'h544A_0100));
    expect_line($sformatf("tj write 0x%04h 0x%08h error 0", REG_BUDGET, 32'(budget) ^ 32'h5A5A));
    expect_line($sformatf("tj read 0x%04h 0x%08h error 0", REG_BUDGET, 32'(budget) ^ 32'h5A5A));
    expect_line($sformatf("tj write 0x%04h 0x%08h error 0", REG_BUDGET, 32'(budget)));
    expect_line($sformatf("tj read 0x%04h 0x%08h error 0", REG_BUDGET, 32'(budget)));
    for (int c = 0; c < N_CLUSTERS; c++) begin
      expect_line($sformatf("tj write 0x%04h 0x%08h error 0", REG_ENABLE + 16'(4 * c), masks[c]));
      expect_line($sformatf("tj read 0x%04h 0x%08h error 0", REG_ENABLE + 16'(4 * c), masks[c]));
    end
    expect_line($sformatf("tj write 0x%04h 0x%08h error 0", REG_CTRL, start_word));
    check_status_line();
    for (int c = 0; c < N_CLUSTERS; c++)
      for (int m = 0; m < N_MEMS; m++)
        expect_line($sformatf("tj read 0x%04h 0x%08h error 0", result_addr(c, m),
                              32'(model.outcome[c][m].result)));
    expect_line($sformatf("tj segment %0d enable 0x%08h status 0x%04h stale 0 sib 1", sib, masks[sib],
                          expected_status(sib)));
    expect_line($sformatf("tj segment %0d enable 0x%08h status 0x%04h stale 0 sib 1", sib,
                          net_mask & present_mask(), expected_status(sib)));
    expect_line($sformatf("tj read 0x%04h 0x%08h error 0", REG_ENABLE + 16'(4 * sib), net_mask & present_mask()));
    expect_line($sformatf("tj idcode_trst 0x%08h", TAP_IDCODE));
    env.check(found == 2, $sformatf("OpenOCD found the TAP %0d times, expected at init and after TRST", found));
    expect_line("tj end");
    env.check(next_line == lines.size(), $sformatf("%0d unexpected tj lines at the end", lines.size() - next_line));

    // the same run seen over APB
    apb_expect(REG_ENABLE + 16'(4 * sib), net_mask & present_mask(), "ENABLE written through the network");
    apb_expect(REG_BUDGET, 32'(budget), "BUDGET written by OpenOCD");
    check_results(start_word);
    close_tap();
  endtask

  task read_log(string path);
    int fd = $fopen(path, "r");
    string line;
    string key = $sformatf("tap/device found: 0x%08h", TAP_IDCODE);
    if (fd == 0) begin
      env.fail($sformatf("no OpenOCD log %s", path));
      return;
    end
    while ($fgets(line, fd)) begin
      $write("OpenOCD: %s", line);
      while (line.len() > 0 && (line[line.len()-1] == "\n" || line[line.len()-1] == "\r"))
        line = line.substr(0, line.len() - 2);
      if (line.len() > 3 && line.substr(0, 2) == "tj ") lines.push_back(line);
      for (int k = 0; k + key.len() <= line.len(); k++)
        if (line.substr(k, k + key.len() - 1).tolower() == key) found++;
    end
    $fclose(fd);
  endtask

  // Lines are taken in order, so a missing line also shows as the next mismatch.
  function void expect_line(string expected);
    string seen = next_line < lines.size() ? lines[next_line] : "(none)";
    env.check(seen.tolower() == expected.tolower(), $sformatf("OpenOCD printed \"%s\", expected \"%s\"", seen, expected));
    next_line++;
  endfunction

  function void check_status_line();
    string seen = next_line < lines.size() ? lines[next_line] : "";
    int status;
    int polls;
    next_line++;
    if ($sscanf(seen, "tj status 0x%h polls %d", status, polls) != 2) begin
      env.fail($sformatf("OpenOCD status line \"%s\"", seen));
      return;
    end
    env.check(status[STATUS_DONE] && !status[STATUS_BUSY] && !status[STATUS_ERROR],
              $sformatf("STATUS 0x%08h after %0d REGACC polls", status, polls));
  endfunction
endclass
