// ABORT AND RELEASE IN ONE WRITE
// The write completes in every cycle from three before to three after each launch (L) of the
// same run from idle. A launch is not seen at the pins, so L is taken from the run from idle as
// two cycles before DN_LAUNCH's first beat, where nothing else is sent to that cluster. Both
// clusters are reset alone before every run, so their collars stay busy until DN_RELEASE.
// +write=abort writes ABORT alone and +write=release RELEASE alone, which lets the run finish.
class test_abort_release extends tb_race_test;
  tb_race_config cfg;
  bit with_abort = 1;
  bit with_release = 1;
  string write_name;
  int span = 3;  // cycles swept on each side of a launch
  int points;
  int late_points;  // points with a DN_ABORT past its bound
  int delayed_releases;  // DN_RELEASE after t+2

  localparam int LAUNCH_LEAD = 2;  // launch to DN_LAUNCH's first beat on an idle port
  localparam int RELEASE_LEAD = 2;  // RELEASE write to DN_RELEASE on a port with nothing else due
  localparam int COLLAR_LEAD = 4;  // DN_RELEASE on the pins to the collars' release, plus Sd
  localparam int RELEASE_LATEST = 7;  // RELEASE write to the latest release, plus Sd and M
  localparam int END_LIMIT = 20_000;

  // PIN MONITOR
  // Sampled at the rising edge before the edge's own updates, like the link logs. Entry k of a
  // trace holds cycle watch_from + k.
  bit watching;
  longint unsigned watch_from;
  logic [N_MEMS-1:0] busy_trace[N_CLUSTERS][$];
  logic [N_MEMS-1:0] group_trace[N_CLUSTERS][$];
  int done_errors;
  string first_done;

  task watch_pins();
    forever begin
      @(posedge env.sys.clk);
      if (!watching || cycle < watch_from) continue;
      if (env.sys.repair_done !== 1'b1) begin
        if (done_errors == 0) first_done = $sformatf("repair_done low in t+%0d", cycle - watch_from + 1);
        done_errors++;
      end
      for (int c = 0; c < N_CLUSTERS; c++) begin
        logic [N_MEMS-1:0] busy;
        logic [N_MEMS-1:0] in_group;
        for (int m = 0; m < N_MEMS; m++) begin
          virtual tb_func_if func = func_vifs[tb_env::number(c, m)];
          busy[m] = func.busy;
          in_group[m] = func.in_group;
        end
        busy_trace[c].push_back(busy);
        group_trace[c].push_back(in_group);
      end
    end
  endtask

  virtual task body();
    string write = "abort_release";
    int last = -1;

    stop_at_failure = 0;
    void'($value$plusargs("write=%s", write));
    void'($value$plusargs("span=%d", span));
    void'($value$plusargs("launches=%d", last));
    case (write)
      "abort_release": write_name = "ABORT|RELEASE";
      "abort": begin
        with_release = 0;
        write_name = "ABORT";
      end
      "release": begin
        with_abort = 0;
        write_name = "RELEASE";
      end
      default: begin
        env.fail($sformatf("+write=%s is none of abort_release, abort and release", write));
        return;
      end
    endcase
    members = '{tb_env::number(0, 0), tb_env::number(0, 1), tb_env::number(0, 4), tb_env::number(1, 1),
                tb_env::number(1, 2), tb_env::number(1, 3)};
    cfg = new("sweep", members, 30, CTRL_ALL);
    race_setup(30);
    fork
      watch_pins();
    join_none

    busy_collars();
    reference(cfg);
    if (env.failures != 0) return;
    if (last < 0 || last > cfg.launches.size()) last = cfg.launches.size();

    for (int k = 0; k < last; k++)
      for (int offset = -span; offset <= span; offset++) sweep_point(k, offset);

    $display("[%0d] abort_release: %s at %0d points around %0d launches, %0d with a DN_ABORT past its bound, %0d DN_RELEASE after t+%0d",
             cycle, write_name, points, last, late_points, delayed_releases, RELEASE_LEAD);
  endtask

  // COLLARS BUSY AGAIN
  // A cluster reset alone lowers repair_done_o. Its UP_HELLO records ERR_LINK, which is cleared.
  task busy_collars();
    int losses[N_CLUSTERS];
    longint unsigned limit;
    bit back;

    watching = 0;
    for (int c = 0; c < N_CLUSTERS; c++) begin
      losses[c] = tb_link_pkg::link_losses[c];
      env.drive_reset(BLOCK_CLUSTER, c, 1'b0);
    end
    env.idle(4);
    for (int c = 0; c < N_CLUSTERS; c++) env.drive_reset(BLOCK_CLUSTER, c, 1'b1);
    limit = cycle + 3000;
    do begin
      @(env.sys.cb);
      back = 1;
      for (int c = 0; c < N_CLUSTERS; c++)
        if (tb_link_pkg::link_losses[c] == losses[c] || !tb_link_pkg::ready[c]) back = 0;
    end while (!back && cycle < limit);
    env.check(back, "links not back within 3000 cycles of the cluster resets");
    env.wait_ready();
    env.apb.write(REG_ERROR, 32'h0);
  endtask

  // ONE POINT
  task sweep_point(int target, int offset);
    tb_launch_t aim = cfg.launches[target];
    longint unsigned started;
    longint unsigned aimed;
    longint unsigned written;
    longint unsigned cleared;
    longint unsigned limit;
    bit [31:0] data = (with_abort ? CTRL_ABORT : 32'h0) | (with_release ? CTRL_RELEASE : 32'h0);
    bit slverr;
    bit ready[N_CLUSTERS];
    string label;

    busy_collars();
    tb_link_pkg::clear_logs();
    clear_and_start(cfg, started);
    aimed = started + aim.at - LAUNCH_LEAD + longint'(offset);
    timed_write(REG_CTRL, data, aimed, written, slverr);
    for (int c = 0; c < N_CLUSTERS; c++) begin
      ready[c] = tb_link_pkg::ready[c];
      busy_trace[c].delete();
      group_trace[c].delete();
    end
    done_errors = 0;
    watch_from = written + 1;
    watching = 1;
    label = $sformatf("%s in L%s, launch %0d to cluster %0d (L = START+%0d, t = %0d)", write_name,
                      offset_text(offset), target, aim.cluster, aim.at - LAUNCH_LEAD, written);
    env.check(!slverr, $sformatf("%s: write refused", label));
    env.check(written == aimed, $sformatf("%s: write completed %0d cycles after START, aimed at %0d", label,
                                          written - started, aimed - started));

    // one end, with irq cleared at once so that a second end would show
    limit = cycle + END_LIMIT;
    while (first_rise(started + 1) == 0 && cycle < limit) @(env.sys.cb);
    env.check(first_rise(started + 1) != 0, $sformatf("%s: no irq within %0d cycles", label, END_LIMIT));
    clear_irq(cleared);
    wait_end(label);
    env.idle(60);
    watching = 0;

    check_links(started, written, ready, label);
    env.check(done_errors == 0, $sformatf("%s: %0d cycles of repair_done low, first: %s", label, done_errors,
                                          first_done));
    if (with_abort) begin
      check_operations(written, label);
      check_aborted_run(cfg, started, written, label);
      check_swept_group(aim, started, written, label);
    end else check_full_run(started, label);
    points++;
  endtask

  // LINK MESSAGES AT THE HUB'S PINS
  task check_links(longint unsigned started, longint unsigned written, bit ready[N_CLUSTERS], string label);
    bit late = 0;
    bit delayed = 0;

    for (int c = 0; c < N_CLUSTERS; c++) begin
      tb_message_t down[$];
      tb_message_t up[$];
      tb_message_t sent[$];
      longint unsigned planned[$];
      tb_launch_t expected[$];
      longint unsigned done_at[$];
      longint unsigned abort_at = 0;
      longint unsigned release_sent = 0;
      longint unsigned release_at = 0;
      longint unsigned bound = 0;
      int due = 0;
      int running = -1;
      int releases = 0;
      string ahead = "";
      string text;

      messages(hub_log[c], down);
      messages(up_log[c], up);
      foreach (cfg.launches[k])
        if (cfg.launches[k].cluster == c) begin
          planned.push_back(started + cfg.launches[k].at - LAUNCH_LEAD);
          expected.push_back(cfg.launches[k]);
          if (started + cfg.launches[k].at - LAUNCH_LEAD <= written) due++;
        end
      foreach (up[k]) if (up[k].op == int'(UP_DONE) && up[k].cycle >= started) done_at.push_back(up[k].cycle);
      foreach (down[k]) begin
        if (down[k].cycle < started) continue;
        if (down[k].op == int'(DN_LAUNCH)) sent.push_back(down[k]);
        if (down[k].op == int'(DN_RELEASE) && down[k].cycle > written) begin
          if (releases == 0) release_sent = down[k].cycle;
          releases++;
        end
        if (down[k].op == int'(DN_ABORT) && down[k].cycle > written && abort_at == 0) abort_at = down[k].cycle;
      end
      foreach (down[k])
        if (down[k].cycle > written && (abort_at == 0 ? down[k].cycle <= written + 8 : down[k].cycle < abort_at))
          ahead = {ahead, $sformatf(" %s in t+%0d", op_name(down[k].op), down[k].cycle - written)};

      // launches up to an abort, or every launch of the run from idle
      if (with_abort)
        env.check(sent.size() == due, $sformatf("%s: %0d DN_LAUNCH to cluster %0d, %0d launches due by the write",
                                                label, sent.size(), c, due));
      else
        env.check(sent.size() == expected.size(), $sformatf(
                  "%s: %0d DN_LAUNCH to cluster %0d, %0d in the run from idle", label, sent.size(), c, expected.size()));
      foreach (sent[k]) begin
        dn_launch_t launch = dn_launch_t'(sent[k].payload[DN_LAUNCH_W-1:0]);
        tb_launch_t seen;
        if (k >= expected.size()) break;
        seen = expected[k];
        seen.lanes = launch.lane_valid;
        seen.mems = launch.lane_mem;
        env.check(seen.lanes == expected[k].lanes && same_mems(seen, expected[k]), $sformatf(
                  "%s: DN_LAUNCH %0d to cluster %0d has lanes %b, not the group of the run from idle", label, k, c,
                  launch.lane_valid));
      end

      // DN_ABORT by t+3, or t+4 after a launch in cycle t
      if (with_abort && due != 0 && (due > done_at.size() || done_at[due-1] > written)) running = due - 1;
      if (running >= 0) begin
        bound = written + (planned[running] == written ? 4 : 3);
        if (abort_at == 0 || abort_at > bound) late = 1;
        env.check(abort_at != 0 && abort_at <= bound, $sformatf(
                  "%s: cluster %0d (group launched in t%s) DN_ABORT %s, bound t+%0d, sent ahead of it:%s", label, c,
                  offset_text(longint'(planned[running]) - longint'(written)),
                  abort_at == 0 ? "never" : $sformatf("in t+%0d", abort_at - written), bound - written,
                  ahead == "" ? " nothing" : ahead));
        if (running < sent.size())
          env.check(abort_at > sent[running].cycle + longint'(sent[running].beats) - 1, $sformatf(
                    "%s: cluster %0d DN_ABORT in cycle %0d, ahead of its group's DN_LAUNCH in %0d", label, c, abort_at,
                    sent[running].cycle));
      end
      if (!with_abort)
        env.check(abort_at == 0, $sformatf("%s: DN_ABORT to cluster %0d in t+%0d without an ABORT", label, c,
                                           abort_at - written));

      // DN_RELEASE to every ready link, once
      env.check(releases == (with_release && ready[c] ? 1 : 0), $sformatf(
                "%s: %0d DN_RELEASE to cluster %0d (link %s)", label, releases, c, ready[c] ? "ready" : "not ready"));
      if (with_release && ready[c] && release_sent != 0) begin
        check_release(c, written, release_sent, down, label);
        if (release_sent > written + RELEASE_LEAD) delayed = 1;
        release_at = release_sent + longint'(env.stages_down(c) + COLLAR_LEAD);
      end

      // DN_RELEASE ahead of DN_ABORT, unless the group was launched in t or t-1
      if (running >= 0 && with_release && abort_at != 0 && release_sent != 0) begin
        bit launch_first = planned[running] + 1 >= written;
        env.check(launch_first ? abort_at < release_sent : release_sent < abort_at, $sformatf(
                  "%s: cluster %0d (group launched in t%s) DN_ABORT in t+%0d and DN_RELEASE in t+%0d, expected %s first",
                  label, c, offset_text(longint'(planned[running]) - longint'(written)), abort_at - written,
                  release_sent - written, launch_first ? "DN_ABORT" : "DN_RELEASE"));
      end
      check_busy(c, written, release_at, label);

      text = !with_abort ? "no abort" : running < 0 ? "no running group" : $sformatf("group launched in t%s, DN_ABORT %s (bound t+%0d)",
                                                           offset_text(longint'(planned[running]) - longint'(written)),
                                                           abort_at == 0 ? "never" : $sformatf("in t+%0d",
                                                                                               abort_at - written),
                                                           bound - written);
      if (release_sent != 0) text = {text, $sformatf(", DN_RELEASE in t+%0d", release_sent - written)};
      $display("[%0d] %s: cluster %0d %s, sent from t+1:%s", cycle, label, c, text, ahead == "" ? " nothing" : ahead);
    end
    if (late) late_points++;
    if (delayed) delayed_releases++;
  endtask

  // RELEASE TIMING
  // DN_RELEASE leaves in t+2 plus one cycle for every beat of another message on the pins from
  // t+2 on, and only messages that go ahead of it in the send order may take those cycles.
  function void check_release(int c, longint unsigned written, longint unsigned release_sent, tb_message_t down[$],
                              string label);
    longint unsigned first = written + RELEASE_LEAD;
    longint unsigned latest = written + N_MEMS + RELEASE_LATEST - COLLAR_LEAD;
    int beats = 0;
    string ahead = "";

    foreach (hub_log[c][k]) if (hub_log[c][k].cycle >= first && hub_log[c][k].cycle < release_sent) beats++;
    foreach (down[k])
      if (down[k].cycle >= first && down[k].cycle < release_sent) begin
        ahead = {ahead, $sformatf(" %s in t+%0d", op_name(down[k].op), down[k].cycle - written)};
        env.check(send_rank(down[k].op) < send_rank(int'(DN_RELEASE)), $sformatf(
                  "%s: cluster %0d %s in t+%0d went ahead of DN_RELEASE, which the send order puts first", label, c,
                  op_name(down[k].op), down[k].cycle - written));
      end
    env.check(release_sent == first + longint'(beats), $sformatf(
              "%s: cluster %0d DN_RELEASE in t+%0d with %0d beats ahead of it from t+%0d, expected t+%0d (ahead:%s)", label,
              c, longint'(release_sent) - longint'(written), beats, RELEASE_LEAD, first + beats - written,
              ahead == "" ? " nothing" : ahead));
    env.check(release_sent <= latest, $sformatf(
              "%s: cluster %0d DN_RELEASE in t+%0d releases the collars in t+Sd+%0d, after the latest case t+Sd+%0d",
              label, c, release_sent - written, release_sent - written + COLLAR_LEAD, N_MEMS + RELEASE_LATEST));
  endfunction

  static function int send_rank(int op);
    case (op)
      int'(DN_SYNC): return 0;
      int'(DN_ABORT): return 1;
      int'(DN_CLEAR): return 2;
      int'(DN_MARK): return 3;
      int'(DN_LAUNCH): return 4;
      int'(DN_RESULT): return 5;
      int'(DN_CHAIN): return 6;
      int'(DN_RELEASE): return 7;
      default: return 8;  // program copy
    endcase
  endfunction

  // COLLAR BUSY
  // Busy while in a group, and otherwise until release_at (never released for 0).
  function void check_busy(int c, longint unsigned written, longint unsigned release_at, string label);
    int errors = 0;
    string first = "";
    foreach (busy_trace[c][k])
      for (int m = 0; m < N_MEMS; m++) begin
        longint unsigned at = watch_from + longint'(k);
        logic expected = group_trace[c][k][m] === 1'b1 || release_at == 0 || at < release_at;
        if (busy_trace[c][k][m] !== expected) begin
          if (errors == 0)
            first = $sformatf("memory %s func_busy_o %b in t+%0d, expected %0b (in group %b, released from %s)",
                              tb_scoreboard::mem_name(tb_env::number(c, m)), busy_trace[c][k][m], at - written,
                              expected, group_trace[c][k][m],
                              release_at == 0 ? "never" : $sformatf("t+%0d", release_at - written));
          errors++;
        end
      end
    env.check(errors == 0, $sformatf("%s: cluster %0d %0d busy mismatches, first: %s", label, c, errors, first));
  endfunction

  // RUN WITHOUT ABORT
  // RELEASE alone lets the run end as it would from idle, with the model's verdicts.
  task check_full_run(longint unsigned started, string label);
    bit [31:0] word;
    env.apb.read(REG_STATUS, word);
    env.check(word[STATUS_DONE] && !word[STATUS_BUSY], $sformatf("%s: STATUS 0x%08h after the run", label, word));
    env.check(rises_between(started + 1, cycle) == 1, $sformatf("%s: irq rose %0d times", label,
                                                               rises_between(started + 1, cycle)));
    model = cfg.model;
    check_results(cfg.phases);
  endtask

  static function string offset_text(longint offset);
    if (offset == 0) return "";
    return offset > 0 ? $sformatf("+%0d", offset) : $sformatf("%0d", offset);
  endfunction

  static function string op_name(int op);
    down_op_e name = down_op_e'(op);
    return op inside {[int'(DN_SYNC) : int'(DN_RELEASE)]} ? name.name() : $sformatf("op%0d", op);
  endfunction

  // The swept group, when launched, is stopped long before its end step.
  task check_swept_group(tb_launch_t aim, longint unsigned started, longint unsigned written, string label);
    if (started + aim.at - LAUNCH_LEAD > written) return;
    for (int k = 0; k < LANES; k++)
      if (aim.lanes[k]) begin
        int num = tb_env::number(aim.cluster, int'(aim.mems[k]));
        mem_result_t seen;
        env.read_result(num, seen);
        env.check(seen.verdict == VERDICT_ABORTED, $sformatf("%s: memory %s of the swept group reads %s", label,
                                                             tb_scoreboard::mem_name(num), seen.verdict.name()));
      end
  endtask
endclass

function automatic tb_test create_abort_release_test(string name);
  case (name)
    "abort_release": begin
      test_abort_release t = new();
      return t;
    end
    default: return null;
  endcase
endfunction
