// LAUNCH AFTER A CLUSTER RESET
// Cluster 0 is reset alone while its first group runs, so the hub takes its link down at the
// UP_HELLO and the cluster is idle again with memories pending. The reset end is swept over
// three scan periods at three lengths, so the link comes back at every point of the scan that
// leads to the next launch to cluster 0. A launch is not seen at the pins, so LINK_STATUS[0] is
// read back to back, and running, which rises in the cycle after a launch, bounds it.
class test_launch_after_reset extends tb_race_test;
  tb_race_config cfg;
  int lengths[$] = '{1, 6, 40};
  int ends = 33;  // reset ends swept per length
  int points;
  int close_launches;  // first DN_LAUNCH within SCAN_CYCLES of the copy's end
  int down_polls;  // polls with running set while the link was down
  longint unsigned nearest = 0;  // smallest DN_LAUNCH distance from the copy's end

  localparam int TARGET = 0;  // cluster reset alone
  localparam int LAUNCH_LEAD = 2;  // launch to DN_LAUNCH's first beat
  localparam int RESET_AFTER = 60;  // first DN_LAUNCH to the earliest reset end
  localparam int WINDOW = 400;  // cycles watched after the reset end
  localparam int SCAN_CYCLES = N_CLUSTERS + 20;  // scan start to launch, and one cycle more
  localparam int PROGRAM_MESSAGES = 41;  // 32 DN_ELEM, 8 DN_BG and DN_SECTIONS

  typedef struct {
    longint unsigned at;  // cycle the read samples, the one before PREADY
    bit ready;
    bit running;
  } poll_t;

  poll_t polls[$];
  bit polling;
  bit poll_idle = 1;

  // LINK_STATUS POLL
  task poll_status();
    while (polling) begin
      bit [31:0] word;
      poll_t entry;
      env.apb.read(REG_LINK_STATUS + 16'(4 * TARGET), word);
      entry.at = cycle - 1;
      entry.ready = word[0];
      entry.running = word[1];
      polls.push_back(entry);
    end
    poll_idle = 1;
  endtask

  virtual task body();
    void'($value$plusargs("ends=%d", ends));
    stop_at_failure = 0;
    members = '{tb_env::number(TARGET, 0), tb_env::number(TARGET, 1), tb_env::number(TARGET, 4),
                tb_env::number(TARGET, 5), tb_env::number(TARGET, 6)};

    // one type 0 memory fills the budget, so the cluster's groups run one after another
    cfg = new("reset", members, 10, CTRL_ALL);
    race_setup(10);
    use_config(cfg);

    foreach (lengths[k])
      for (int offset = 0; offset < ends; offset++) sweep_point(lengths[k], offset);

    $display("[%0d] launch_after_reset: %0d points, %0d with the first DN_LAUNCH within %0d cycles of the copy's end (nearest %0d), %0d polls with running on a link that was down",
             cycle, points, close_launches, SCAN_CYCLES, nearest, down_polls);
  endtask

  // ONE POINT
  task sweep_point(int length, int offset);
    longint unsigned started;
    longint unsigned first_launch;
    longint unsigned reset_end;
    longint unsigned written;
    longint unsigned cleared;
    longint unsigned limit;
    bit [31:0] word;
    bit slverr;
    string label;

    env.wait_ready();
    tb_link_pkg::clear_logs();
    polls.delete();
    clear_and_start(cfg, started);

    // reset the cluster while its first group runs
    limit = cycle + 5000;
    do begin
      @(env.sys.cb);
      first_launch = first_beat(hub_log[TARGET], int'(DN_LAUNCH), started);
    end while (first_launch == 0 && cycle < limit);
    label = $sformatf("cluster %0d reset for %0d cycles, ending %0d cycles after its first DN_LAUNCH", TARGET, length,
                      RESET_AFTER + offset);
    if (first_launch == 0) begin
      env.fail($sformatf("%s: no DN_LAUNCH to cluster %0d within 5000 cycles of START", label, TARGET));
      return;
    end
    reset_end = first_launch + RESET_AFTER + longint'(offset);
    while (cycle + longint'(length) < reset_end) @(env.sys.cb);
    polling = 1;
    poll_idle = 0;
    fork
      poll_status();
    join_none
    env.drive_reset(BLOCK_CLUSTER, TARGET, 1'b0);
    while (cycle < reset_end) @(env.sys.cb);
    env.drive_reset(BLOCK_CLUSTER, TARGET, 1'b1);
    while (cycle < reset_end + WINDOW) @(env.sys.cb);
    polling = 0;
    wait (poll_idle);

    // end the run
    timed_write(REG_CTRL, CTRL_ABORT, 0, written, slverr);
    env.check(!slverr, $sformatf("%s: ABORT refused", label));
    wait_end(label);
    env.check(rises_between(started + 1, cycle) == 1, $sformatf("%s: irq rose %0d times", label,
                                                               rises_between(started + 1, cycle)));
    clear_irq(cleared);
    env.apb.read(REG_POWER, word);
    env.check(word[15:0] == 0, $sformatf("%s: active power %0d after the run", label, word[15:0]));
    env.apb.write(REG_ERROR, 32'h0);

    check_restart(reset_end, written, label);
    points++;
  endtask

  // First cycle at or after since with the first beat of a message of opcode op, 0 for none.
  static function longint unsigned first_beat(tb_beat_t log[$], int op, longint unsigned since);
    foreach (log[k]) if (log[k].cycle >= since && opcode_of(log[k].beat) == op) return log[k].cycle;
    return 0;
  endfunction

  // RESTART CHECKS
  // After the DN_SYNC that brings the link back the port sends the whole program before any
  // DN_LAUNCH, and the cluster takes no launch until that copy has left, so a DN_LAUNCH leaves
  // two cycles after the copy's last beat at the earliest. Messages before the first DN_SYNC
  // after the UP_HELLO were chosen before the port acted on it, and are left out.
  function void check_restart(longint unsigned reset_end, longint unsigned written, string label);
    tb_message_t down[$];
    tb_message_t up[$];
    longint unsigned hello = 0;
    longint unsigned sync_at = 0;
    longint unsigned ready_at = 0;
    longint unsigned copy_end = 0;
    longint unsigned launch_at = 0;
    bit [31:0] elements;
    bit [7:0] backgrounds;
    bit sections;
    int copied = 0;
    string text;

    messages(hub_log[TARGET], down);
    messages(up_log[TARGET], up);
    foreach (up[k])
      if (up[k].op == int'(UP_HELLO) && up[k].cycle >= reset_end) begin
        hello = up[k].cycle;
        break;
      end
    if (hello == 0) begin
      env.fail($sformatf("%s: no UP_HELLO at the hub", label));
      return;
    end

    foreach (down[k]) begin
      if (down[k].cycle <= hello || down[k].cycle >= written) continue;
      if (down[k].op == int'(DN_SYNC)) begin
        sync_at = down[k].cycle;
        elements = '0;
        backgrounds = '0;
        sections = 0;
        copied = 0;
        copy_end = 0;
        continue;
      end
      if (sync_at == 0) continue;
      if (down[k].op == int'(DN_LAUNCH)) begin
        launch_at = down[k].cycle;
        break;
      end
      case (down[k].op)
        int'(DN_ELEM): elements[down[k].payload[4:0]] = 1'b1;
        int'(DN_BG): backgrounds[down[k].payload[2:0]] = 1'b1;
        int'(DN_SECTIONS): sections = 1'b1;
        default: continue;
      endcase
      copied++;
      copy_end = down[k].cycle + longint'(down[k].beats) - 1;
    end
    foreach (up[k])
      if (up[k].op == int'(UP_READY) && up[k].cycle > sync_at && sync_at != 0) begin
        ready_at = up[k].cycle;
        break;
      end
    env.check(sync_at != 0 && ready_at != 0, $sformatf("%s: link not back after the UP_HELLO in cycle %0d", label,
                                                       hello));

    text = $sformatf("UP_HELLO in %0d, DN_SYNC in h+%0d, UP_READY in h+%0d, %0d program messages ending in h+%0d", hello,
                     sync_at - hello, ready_at - hello, copied, copy_end - hello);
    if (launch_at != 0) begin
      text = {text, $sformatf(", first DN_LAUNCH in h+%0d (copy end +%0d)", launch_at - hello, launch_at - copy_end)};
      env.check(elements == '1 && backgrounds == '1 && sections, $sformatf(
                "%s: DN_LAUNCH in h+%0d after %0d program messages, not the whole program (elements %h, backgrounds %b, sections %b); %s",
                label, launch_at - hello, copied, elements, backgrounds, sections, text));
      env.check(copied != 0 && launch_at >= copy_end + LAUNCH_LEAD, $sformatf(
                "%s: DN_LAUNCH in h+%0d, %0d cycles after the copy's last beat, so its launch was taken before the copy had left; %s",
                label, launch_at - hello, launch_at - copy_end, text));
      if (copied != 0 && launch_at > copy_end) begin
        if (nearest == 0 || launch_at - copy_end < nearest) nearest = launch_at - copy_end;
        if (launch_at - copy_end <= SCAN_CYCLES) close_launches++;
      end
    end else text = {text, ", no DN_LAUNCH before the ABORT"};
    $display("[%0d] %s: %s", cycle, label, text);

    check_polls(down, hello, sync_at, copy_end, launch_at, label);
  endfunction

  // LAUNCH TIMES FROM THE POLLS
  // running low in a poll at p puts the next launch at p or later, and running high in every poll
  // from q on puts it at q-1 or earlier, so its DN_LAUNCH must leave in [p+2, q+1]. The first
  // launch after the restart must also come after the copy's last beat.
  function void check_polls(tb_message_t down[$], longint unsigned hello, longint unsigned sync_at,
                            longint unsigned copy_end, longint unsigned first_launch, string label);
    foreach (polls[k]) if (polls[k].running && !polls[k].ready && polls[k].at > hello + 4) down_polls++;
    foreach (down[k]) begin
      int last = -1;
      int rise;
      if (down[k].op != int'(DN_LAUNCH) || down[k].cycle <= sync_at || sync_at == 0) continue;
      foreach (polls[j]) if (polls[j].at < down[k].cycle) last = j;
      if (last < 0 || polls.size() == 0 || polls[$].at < down[k].cycle) continue;
      rise = last + 1;
      while (rise > 0 && polls[rise-1].running) rise--;
      if (rise == 0) continue;
      env.check(down[k].cycle >= polls[rise-1].at + LAUNCH_LEAD, $sformatf(
                "%s: DN_LAUNCH in h+%0d, but running was low in h+%0d", label, down[k].cycle - hello,
                polls[rise-1].at - hello));
      if (rise > last) continue;
      env.check(down[k].cycle <= polls[rise].at + LAUNCH_LEAD - 1, $sformatf(
                "%s: DN_LAUNCH in h+%0d, but running was high from h+%0d with no poll low since, so the launch was by h+%0d",
                label, down[k].cycle - hello, polls[rise].at - hello, polls[rise].at - 1 - hello));
      if (down[k].cycle == first_launch && copy_end != 0)
        env.check(polls[rise].at > copy_end, $sformatf(
                  "%s: running high in h+%0d while the program copy ran to h+%0d, so a launch was taken before the copy had left",
                  label, polls[rise].at - hello, copy_end - hello));
    end
  endfunction
endclass

function automatic tb_test create_launch_reset_test(string name);
  case (name)
    "launch_after_reset": begin
      test_launch_after_reset t = new();
      return t;
    end
    default: return null;
  endcase
endfunction
