// MESSAGES WITHOUT A PAYLOAD ON A LATE LINK
// After a chip reset cluster 0's answers are removed at the hub's input until the DN_SYNC of a
// chosen epoch has left the hub, so its link comes up on that epoch. DN_RELEASE (from boot in the
// default build and from CTRL.RELEASE in both), DN_CLEAR of a START with no phase and DN_ABORT of
// an aborted run must then reach cluster 0 with every payload bit zero. Epochs 1, 2 and 255 run in
// turn, or the one given by +epoch.
class test_link_zero_payload extends tb_link_test;
  localparam int ABORT_OP = 6;
  localparam int CLEAR_OP = 7;
  localparam int RELEASE_OP = 11;
  localparam int TARGET = 0;

  int sync_base;  // DN_SYNCs sent to the target before the round's reset

  virtual task body();
    int epochs[$] = '{1, 2, 255};
    int one;
    if ($value$plusargs("epoch=%d", one)) epochs = '{one};
    foreach (epochs[k]) begin
      round(epochs[k]);
      if (env.failures != 0) return;
    end
  endtask

  task round(int epoch);
    int big = tb_env::number(TARGET, 2);  // 512 x 144, long enough to abort
    int mark;
    int waited = 0;
    bit done;
    bit [31:0] word;

    late_start(epoch);
    if (env.failures != 0) return;
    check_link(epoch, "after the link start");
    expect_faults('0, $sformatf("a link start at epoch %0d", epoch));

    // release
    mark = 0;
    env.check(env.sys.cb.repair_done === HAS_OPTIONS, $sformatf("repair_done %b after boot", env.sys.cb.repair_done));
    expect_count(RELEASE_OP, mark, HAS_OPTIONS ? 1 : 0, "boot");
    mark = tb_link_pkg::hub_log[TARGET].size();
    release_repair();
    env.idle(40);
    env.check(env.sys.cb.repair_done === 1'b1, "repair_done low after CTRL.RELEASE");
    expect_count(RELEASE_OP, mark, 1, "CTRL.RELEASE");

    // START with no phase
    mark = tb_link_pkg::hub_log[TARGET].size();
    env.set_budget(100);
    env.start(0);
    env.wait_done(20_000, done);
    if (!done) return;
    expect_count(CLEAR_OP, mark, 1, "START with no phase");
    for (int m = 0; m < N_MEMS; m++) begin
      mem_result_t seen;
      env.read_result(tb_env::number(TARGET, m), seen);
      env.check(seen.verdict == VERDICT_PASS, $sformatf("memory %s %s after a run with no phase",
                                                        tb_scoreboard::mem_name(tb_env::number(TARGET, m)),
                                                        seen.verdict.name()));
    end

    // ABORT during a run
    standard_setup();
    env.enable_only('{big});
    mark = tb_link_pkg::hub_log[TARGET].size();
    env.start(CTRL_ALL);
    while (srams[big].ops.size() < 20 && waited < 20_000) begin
      @(env.sys.cb);
      waited++;
    end
    env.check(srams[big].ops.size() >= 20, $sformatf("memory %s not tested 20,000 cycles after START",
                                                     tb_scoreboard::mem_name(big)));
    env.abort();
    env.wait_done(100_000, done);
    if (!done) return;
    expect_count(CLEAR_OP, mark, 1, "START of the aborted run");
    expect_count(ABORT_OP, mark, 1, "ABORT");
    begin
      mem_result_t seen;
      env.read_result(big, seen);
      env.check(seen.verdict == VERDICT_ABORTED, $sformatf("memory %s %s after ABORT", tb_scoreboard::mem_name(big),
                                                           seen.verdict.name()));
    end
    env.apb.read(REG_ERROR, word);
    env.check(word[3:0] == ERR_NONE, $sformatf("ERROR %0d at the end of the round", word[3:0]));

    check_link(epoch, "at the end of the round");
    check_payloads(epoch);
    $display("[%0d] epoch %0d round checked", cycle, epoch);
  endtask

  // Chip reset with the target's upstream beats removed until the DN_SYNC of the epoch has left
  // the hub. The drop ends at the falling edge after that DN_SYNC is on the pins, a cycle before
  // its UP_READY can be.
  task late_start(int epoch);
    int waited = 0;
    int limit = LINK_DRAIN + 2 + 80 * (epoch + 1);

    @(negedge env.links.clk);
    env.links.up_drop[TARGET] = 1'b1;
    env.sys.rst_n <= 1'b0;
    env.active.delete();
    env.idle(4);
    env.sys.rst_n <= 1'b1;
    @(env.sys.cb);
    sync_base = tb_link_pkg::syncs_sent[TARGET];
    clear_logs();

    while (tb_link_pkg::syncs_sent[TARGET] < sync_base + epoch + 1 && waited < limit) begin
      @(negedge env.links.clk);
      waited++;
    end
    env.links.up_drop[TARGET] = 1'b0;
    if (tb_link_pkg::syncs_sent[TARGET] != sync_base + epoch + 1) begin
      env.fail($sformatf("%0d DN_SYNC sent to cluster %0d within %0d cycles of reset, expected %0d",
                         tb_link_pkg::syncs_sent[TARGET] - sync_base, TARGET, limit, epoch + 1));
      return;
    end
    env.wait_ready(4000 + 80 * epoch);
  endtask

  // The target's link must be ready on the DN_SYNC of the epoch and must not have restarted.
  function void check_link(int epoch, string what);
    env.check(tb_link_pkg::ready[TARGET] && int'(tb_link_pkg::epoch[TARGET]) == epoch &&
              tb_link_pkg::syncs_sent[TARGET] == sync_base + epoch + 1,
              $sformatf("%s: cluster %0d link ready %0d with epoch %0d after %0d DN_SYNC, expected epoch %0d after %0d",
                        what, TARGET, tb_link_pkg::ready[TARGET], tb_link_pkg::epoch[TARGET],
                        tb_link_pkg::syncs_sent[TARGET] - sync_base, epoch, epoch + 1));
  endfunction

  // First beats of one opcode on the hub's pins from log entry from on.
  function int count_of(int op, int from);
    int count = 0;
    for (int k = from; k < tb_link_pkg::hub_log[TARGET].size(); k++) begin
      bit [39:0] raw = tb_link_pkg::hub_log[TARGET][k].beat;
      if (raw[39] && int'(raw[38:34]) == op) count++;
    end
    return count;
  endfunction

  function void expect_count(int op, int from, int expected, string what);
    int count = count_of(op, from);
    env.check(count == expected, $sformatf("%0d messages of opcode %0d to cluster %0d after %s, expected %0d", count, op,
                                           TARGET, what, expected));
  endfunction

  // Every beat of the three messages carries opcode and first bit only.
  function void check_payloads(int epoch);
    foreach (tb_link_pkg::hub_log[TARGET][k]) begin
      bit [39:0] raw = tb_link_pkg::hub_log[TARGET][k].beat;
      int op = int'(raw[38:34]);
      if (!raw[39] || !(op inside {ABORT_OP, CLEAR_OP, RELEASE_OP})) continue;
      env.check(raw[33:0] == '0, $sformatf("epoch %0d: opcode %0d to cluster %0d in cycle %0d with payload 0x%09h",
                                           epoch, op, TARGET, tb_link_pkg::hub_log[TARGET][k].cycle, raw[33:0]));
    end
    $display("[%0d] epoch %0d: %0d DN_RELEASE, %0d DN_CLEAR and %0d DN_ABORT to cluster %0d, payloads checked", cycle,
             epoch, count_of(RELEASE_OP, 0), count_of(CLEAR_OP, 0), count_of(ABORT_OP, 0), TARGET);
  endfunction
endclass

function automatic tb_test create_payload_test(string name);
  case (name)
    "link_zero_payload": begin
      test_link_zero_payload t = new();
      return t;
    end
    default: return null;
  endcase
endfunction
