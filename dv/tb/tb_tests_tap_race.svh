// RESETS ACROSS A TAP TRANSFER
typedef enum {
  CUT_TRST,
  CUT_CLK,
  CUT_BOTH
} tb_cut_kind_e;

typedef struct {
  tb_cut_kind_e kind;
  int half;  // clk cycles per TCK half period
  int pulses;  // pulses of each reset, one after another
  int clk_offset[3];  // clk cycles from the launching TCK edge to rst_n low
  int clk_length[3];
  int trst_offset[3];  // trst_n falls half a clk cycle after this many clk cycles, -1 is before the edge
  int trst_length[3];
  bit tck_runs;  // TCK keeps running in Run-Test/Idle through the resets
  int tck_after;  // TCK cycles run after the resets, or clk cycles of stopped TCK
  bit after_done;  // the cut comes after the access was reported finished
} tb_cut_t;

// Rows of the REGACC capture table a report may show.
typedef struct {
  bit [15:0] addr;
  bit [31:0] data;  // read data of a finished access
  bit [31:0] data_alt;  // the other value a read may return where the cut leaves two
  bit alt_ok;
  bit empty_ok;
  bit busy_ok;
  bit done_ok;
  bit lost_ok;
} tb_report_rule_t;

class tb_tap_race_test extends tb_tap_test;
  int cuts = 28;
  int fixed_half;  // from +race_half, 0 draws a ratio per cut
  int only_kind = -1;  // from +race_reset, -1 takes the three kinds in turn
  bit [31:0] shadow[bit [15:0]];
  int serial;
  int rows[string];
  int outcomes[string];
  string where;  // the cut in progress, for messages
  bit clk_busy;  // the hub reset of the cut has not ended
  bit clk_low;  // the hub reset of the cut has begun
  tb_report_rule_t rule;  // what the next capture may show

  // REGISTERS
  // Writable in every state, so a stale write that lands during boot is still seen.
  function void clk_safe_regs(ref bit [15:0] list[$]);
    list.delete();
    for (int c = 0; c < N_CLUSTERS; c++) list.push_back(REG_ENABLE + 16'(4 * c));
    list.push_back(REG_DIAG_INDEX);
  endfunction

  // Background tiles are locked during boot, so they serve only when no clk reset is cut in.
  function void all_regs(ref bit [15:0] list[$]);
    clk_safe_regs(list);
    for (int k = 0; k < 8; k++) list.push_back(REG_BG_TILE + 16'(4 * k));
  endfunction

  function bit [31:0] mask_of(bit [15:0] addr);
    if (addr == REG_DIAG_INDEX) return 32'h1FF;
    if (addr >= REG_ENABLE && addr < REG_ENABLE + 16'(4 * N_CLUSTERS)) return present_mask();
    return 32'hFFFF_FFFF;
  endfunction

  function bit [31:0] reset_of(bit [15:0] addr);
    if (addr >= REG_ENABLE && addr < REG_ENABLE + 16'(4 * N_CLUSTERS)) return present_mask();
    return '0;
  endfunction

  function void reset_shadow();
    bit [15:0] list[$];
    all_regs(list);
    foreach (list[k]) shadow[list[k]] = reset_of(list[k]);
  endfunction

  // A value no register of the cut holds or held, built from a running count.
  function bit [31:0] fresh(bit [15:0] addr, bit [31:0] avoid[$] = {});
    bit [31:0] value;
    bit clash;
    do begin
      serial++;
      value = (32'(serial) * 32'h9E37_79B1 ^ {16'(serial), 16'hC35A}) & mask_of(addr);
      clash = value == reset_of(addr) || value == shadow[addr];
      foreach (avoid[k]) clash |= (value & mask_of(addr)) == (avoid[k] & mask_of(addr));
    end while (clash);
    return value;
  endfunction

  task apb_set(bit [15:0] addr, bit [31:0] value);
    env.apb.write(addr, value);
    shadow[addr] = value;
  endtask

  // CUT CHOICE
  // Offsets step through four bands of the window by cut number, at a random point in each
  // band, so every seed covers the start of the transfer and well past its answer.
  function tb_cut_t draw_cut(int number);
    tb_cut_t cut;
    int period;
    int band_low;
    int band_high;

    cut.kind = only_kind >= 0 ? tb_cut_kind_e'(only_kind) : tb_cut_kind_e'(number % 3);
    cut.half = fixed_half != 0 ? fixed_half : pick_half();
    period = 2 * cut.half;
    case ((number / 3) % 4)
      0: begin
        band_low = 0;
        band_high = period - 1;
      end
      1: begin
        band_low = period;
        band_high = 4 * period - 1;
      end
      2: begin
        band_low = 4 * period;
        band_high = 8 * period - 1;
      end
      default: begin
        band_low = 8 * period;
        band_high = 16 * period;
      end
    endcase
    cut.clk_offset[0] = $urandom_range(band_low, band_high);
    case ($urandom_range(9))
      0, 1, 2, 3, 4: cut.clk_length[0] = $urandom_range(1, period);
      5, 6, 7: cut.clk_length[0] = $urandom_range(period, 8 * period);
      default: cut.clk_length[0] = $urandom_range(200, 900);
    endcase
    cut.trst_offset[0] = cut.clk_offset[0];
    if (cut.kind == CUT_BOTH) cut.trst_offset[0] += $urandom_range(0, 4 * period) - 2 * period;
    if (cut.kind == CUT_TRST && number % 12 == 0) cut.trst_offset[0] = -1;
    if (cut.trst_offset[0] < -1) cut.trst_offset[0] = -1;
    cut.trst_length[0] = $urandom_range(1, 6 * period);

    // Later pulses are short and close, so a second reset meets the recovery from the first.
    cut.pulses = $urandom_range(2) == 0 ? $urandom_range(2, 3) : 1;
    if (cut.clk_length[0] > 8 * period) cut.pulses = 1;
    for (int p = 1; p < cut.pulses; p++) begin
      cut.clk_offset[p] = cut.clk_offset[p-1] + cut.clk_length[p-1] + $urandom_range(1, 6 * period);
      cut.clk_length[p] = $urandom_range(1, 2 * period);
      cut.trst_offset[p] = cut.trst_offset[p-1] + cut.trst_length[p-1] + $urandom_range(1, 6 * period);
      cut.trst_length[p] = $urandom_range(1, 2 * period);
    end
    cut.tck_runs = $urandom_range(9) < 7;
    cut.tck_after = cut.tck_runs ? $urandom_range(0, 3) : $urandom_range(0, 300);
    cut.after_done = 0;
    return cut;
  endfunction

  // TCK at 50 MHz or slower. The slow ratios leave a fixed hold in clk cycles short of three TCK
  // cycles.
  function int pick_half();
    case ($urandom_range(9))
      0, 1, 2, 3: return 4;
      4: return 5;
      5: return 6;
      6, 7: return 8;
      8: return 12;
      default: return 16;
    endcase
  endfunction

  function string cut_text(tb_cut_t cut);
    string text = $sformatf("%s, TCK half period %0d clk", cut.kind.name(), cut.half);
    for (int p = 0; p < cut.pulses; p++) begin
      if (cut.kind != CUT_TRST)
        text = {text, $sformatf(", rst_n low %0d clk after the launching edge for %0d", cut.clk_offset[p],
                                cut.clk_length[p])};
      if (cut.kind != CUT_CLK)
        text = {text, $sformatf(", trst_n low %0.1f clk after the launching edge for %0d",
                                real'(cut.trst_offset[p]) + 0.5, cut.trst_length[p])};
    end
    text = {text, cut.tck_runs ? $sformatf(", TCK running then %0d more", cut.tck_after) :
        $sformatf(", TCK stopped for %0d clk more", cut.tck_after)};
    if (cut.after_done) text = {text, ", after the access finished"};
    return text;
  endfunction

  // SCANS
  // A DR scan that stops in Update-DR with TCK low, so the caller owns the launching edge.
  task shift_to_update(int length, tb_jtag_bits_t data_in, output tb_jtag_bits_t data_out);
    if (jtag.state != TAP_IDLE) jtag.problem($sformatf("DR scan from %s", jtag.state.name()));
    jtag.step(1);
    jtag.step(0);
    jtag.step(0);
    data_out = '0;
    for (int k = 0; k < length; k++) begin
      bit tdo;
      jtag.clock(k == length - 1, data_in[k], tdo);
      data_out[k] = tdo;
    end
    jtag.step(1);
  endtask

  // The rising TCK edge that leaves Update-DR, with the resets of the cut placed around it. TCK
  // runs past every TRST pulse and, where there are several, past every clk reset, so the next
  // access starts after the last one. A single long clk reset lets it start during the reset.
  task launch_with_cut(tb_cut_t cut);
    bit trst = cut.kind != CUT_CLK;
    bit clk = cut.kind != CUT_TRST;
    int last = cut.pulses - 1;
    int trst_end = trst ? cut.trst_offset[last] + cut.trst_length[last] + 2 : 0;
    int clk_end = !clk ? 0 : cut.pulses == 1 ? cut.clk_offset[0] + 1 : cut.clk_offset[last] + cut.clk_length[last] + 1;
    int span = trst_end > clk_end ? trst_end : clk_end;
    int period = 2 * cut.half;

    clk_busy = clk;
    clk_low = !clk;
    if (clk)
      fork
        begin
          jtag.wait_clk(cut.half + cut.clk_offset[0]);
          for (int p = 0; p < cut.pulses; p++) begin
            if (p > 0) jtag.wait_clk(cut.clk_offset[p] - cut.clk_offset[p-1] - cut.clk_length[p-1]);
            env.drive_reset(BLOCK_HUB, 0, 1'b0);
            clk_low = 1;
            jtag.wait_clk(cut.clk_length[p]);
            env.drive_reset(BLOCK_HUB, 0, 1'b1);
          end
          clk_busy = 0;
        end
      join_none

    fork
      begin
        jtag.step(0);
        if (cut.tck_runs) jtag.idle((span + period - 1) / period + cut.tck_after);
      end
      begin
        if (trst) begin
          jtag.wait_clk(cut.half + cut.trst_offset[0]);
          for (int p = 0; p < cut.pulses; p++) begin
            if (p > 0) jtag.wait_clk(cut.trst_offset[p] - cut.trst_offset[p-1] - cut.trst_length[p-1]);
            @(posedge env.sys.clk);
            jtag.vif.trst_n = 1'b0;
            jtag.wait_clk(cut.trst_length[p]);
            @(posedge env.sys.clk);
            jtag.vif.trst_n = 1'b1;
          end
        end
      end
    join

    if (trst) begin
      jtag.forget();
      jtag.step(0);
    end
    if (!cut.tck_runs) jtag.wait_clk(cut.tck_after);

    // the next access is never launched ahead of the clk reset, nor between two of them
    while (!clk_low || cut.pulses > 1 && clk_busy) jtag.wait_clk(1);
  endtask

  // The answer of an access reaches the tck side on the third rising TCK edge after the clk
  // edge that samples its acknowledge at the earliest, and that edge comes after the launching
  // TCK edge. A clk reset whose first edge comes before the third rising TCK edge after the
  // launching one, or while TCK is stopped, therefore always cuts the access off.
  static function bit cut_before_answer(tb_cut_t cut);
    return cut.kind == CUT_CLK && !cut.after_done && (!cut.tck_runs || cut.clk_offset[0] < 6 * cut.half);
  endfunction

  task wait_clk_reset_over();
    while (clk_busy) jtag.wait_clk(1);
  endtask

  // REPORT RULES
  static function tb_report_rule_t rule_of(bit [15:0] addr, bit [31:0] data, bit empty_ok, bit busy_ok, bit done_ok,
                                           bit lost_ok);
    tb_report_rule_t r;
    r.addr = addr;
    r.data = data;
    r.empty_ok = empty_ok;
    r.busy_ok = busy_ok;
    r.done_ok = done_ok;
    r.lost_ok = lost_ok;
    r.alt_ok = 0;
    return r;
  endfunction

  // String literals of different lengths in a conditional come back padded, so pick them here.
  static function string either(bit choice, string yes, string no);
    if (choice) return yes;
    return no;
  endfunction

  static function string report_text(tb_regacc_report_t r);
    return $sformatf("busy %0d done %0d error %0d lost %0d address 0x%04h data 0x%08h", r.busy, r.done, r.error, r.lost,
                     r.addr, r.data);
  endfunction

  // Each capture must be one row of the table that the rule allows, with its own address.
  function string check_capture(tb_regacc_report_t r, string when);
    string row;
    bit ok;
    if (!r.busy && !r.done && !r.error && !r.lost && r.addr == 0 && r.data == 0) begin
      row = "no access";
      ok = rule.empty_ok;
    end else if (r.busy && !r.done && !r.error && !r.lost && r.addr == rule.addr && r.data == 0) begin
      row = "started";
      ok = rule.busy_ok;
    end else if (!r.busy && r.done && r.error && r.lost && r.addr == rule.addr && r.data == 0) begin
      row = "cut off";
      ok = rule.lost_ok;
    end else if (!r.busy && r.done && !r.error && !r.lost && r.addr == rule.addr &&
                 (r.data == rule.data || rule.alt_ok && r.data == rule.data_alt)) begin
      row = "finished";
      ok = rule.done_ok;
    end else begin
      row = "no row";
      ok = 0;
    end
    if (ok) rows[row]++;
    else
      env.fail($sformatf("%s: REGACC captured %s (%s), allowed%s%s%s%s for address 0x%04h data 0x%08h%s; %s", when,
                         report_text(r), row, either(rule.empty_ok, " no-access", ""), either(rule.busy_ok, " started", ""),
                         either(rule.done_ok, " finished", ""), either(rule.lost_ok, " cut-off", ""), rule.addr,
                         rule.data, either(rule.alt_ok, $sformatf(" or 0x%08h", rule.data_alt), ""), where));
    return row;
  endfunction

  // ACCESSES
  // Scans with GO until one captures BUSY clear, which is the one that starts the access.
  task start_access(bit write, bit [15:0] addr, bit [31:0] data, string when, output tb_regacc_report_t first);
    for (int n = 0; n < 400; n++) begin
      jtag.regacc_scan(1, write, addr, data, first);
      void'(check_capture(first, when));
      if (!first.busy) return;
    end
    env.fail($sformatf("%s: REGACC still busy after 400 scans; %s", when, where));
  endtask

  task wait_access(string when, output tb_regacc_report_t report);
    for (int n = 0; n < 400; n++) begin
      jtag.regacc_poll(report);
      if (check_capture(report, when) != "started") return;
    end
    env.fail($sformatf("%s: REGACC not finished after 400 scans; %s", when, where));
  endtask

  // A whole access that must finish normally, from the register shadow.
  task checked_access(bit write, bit [15:0] addr, bit [31:0] data, string when);
    tb_regacc_report_t report;
    start_access(write, addr, data, when, report);
    rule = rule_of(addr, write ? 32'h0 : shadow[addr], 0, 1, 1, 0);
    wait_access(when, report);
    if (write) shadow[addr] = data;
  endtask

  // APB CHECKS
  // The register must hold one of the values allowed for the cut, and that value becomes its shadow.
  task expect_one_of(bit [15:0] addr, bit [31:0] allowed[$], string what);
    bit [31:0] value;
    bit hit;
    string text = "";
    env.apb.read(addr, value);
    foreach (allowed[k]) begin
      hit |= value == (allowed[k] & mask_of(addr));
      text = {text, $sformatf(" 0x%08h", allowed[k] & mask_of(addr))};
    end
    env.check(hit, $sformatf("%s: register 0x%04h holds 0x%08h over APB, allowed%s; %s", what, addr, value, text, where));
    if (hit) shadow[addr] = value;
  endtask

  task apb_check(bit [15:0] addr, string what);
    bit [31:0] value;
    env.apb.read(addr, value);
    env.check(value == shadow[addr], $sformatf("%s: register 0x%04h holds 0x%08h over APB, expected 0x%08h; %s", what,
                                               addr, value, shadow[addr], where));
  endtask

  // After a hub reset the links come up and boot runs, then every register is at reset.
  task recover(tb_cut_t cut);
    wait_clk_reset_over();
    if (cut.kind == CUT_TRST) return;
    env.wait_ready();
  endtask

  function void note(string key);
    outcomes[key]++;
  endfunction

  function void summary(bit need_rows);
    string text = "";
    string needed[$] = '{"no access", "started", "finished", "cut off"};
    foreach (outcomes[key]) text = {text, $sformatf(" %s=%0d", key, outcomes[key])};
    $display("[%0d] cuts:%s", cycle, text);
    text = "";
    foreach (rows[key]) text = {text, $sformatf(" %s=%0d", key, rows[key])};
    $display("[%0d] REGACC captures:%s", cycle, text);
    // a clk reset alone leaves the only reports of a cut-off access, and TRST the only empty ones
    if (!outcomes.exists("CUT_CLK")) needed.delete(3);
    if (!outcomes.exists("CUT_TRST") && !outcomes.exists("CUT_BOTH")) needed.delete(0);
    if (need_rows)
      foreach (needed[k]) env.check(rows.exists(needed[k]), $sformatf("capture table row \"%s\" never seen", needed[k]));
  endfunction

  task setup_race();
    int value;
    string kind;
    process::self().srandom(env.seed);
    if ($value$plusargs("race_cuts=%d", value)) cuts = value;
    if ($value$plusargs("race_half=%d", value)) fixed_half = value;
    if ($value$plusargs("race_reset=%s", kind)) begin
      if (kind == "trst") only_kind = CUT_TRST;
      else if (kind == "clk") only_kind = CUT_CLK;
      else if (kind == "both") only_kind = CUT_BOTH;
      else env.fail($sformatf("+race_reset=%s is not trst, clk or both", kind));
    end
    if (fixed_half < 4 && fixed_half != 0) env.fail($sformatf("TCK half period %0d is faster than 50 MHz", fixed_half));
    reset_shadow();
    open_tap();
    rule = rule_of(16'h0, 32'h0, 1, 0, 0, 0);
  endtask
endclass

// REGACC ACROSS RESETS
// An access A to register X is launched, a reset is cut into it, and an access B to register Y
// starts as soon as TCK is free, in the first TCK cycle after the reset where the cut allows.
// The capture that starts B shows how A ended. Both registers are then checked over APB, set to
// sentinel values, read again over REGACC, and checked once more, so a late or repeated word
// shows as a changed register or a wrong report.
class test_tap_race_regacc extends tb_tap_race_test;
  bit write_first;  // A is a write, else a read

  function new(bit write_first);
    this.write_first = write_first;
  endfunction

  virtual task body();
    setup_race();
    for (int k = 0; k < cuts; k++) one_cut(k);
    jtag.half = 4;
    summary(1);
    close_tap();
  endtask

  task one_cut(int number);
    tb_cut_t cut = draw_cut(number);
    bit [15:0] pool[$];
    bit [15:0] x;
    bit [15:0] y;
    bit [31:0] x_before;
    bit [31:0] a_data;
    bit [31:0] b_data;
    bit [31:0] allowed[$];
    bit [31:0] b_seen;
    bit b_write = $urandom_range(1);
    bit clk = cut.kind != CUT_TRST;
    bit trst = cut.kind != CUT_CLK;
    bit launched = !(trst && cut.trst_offset[0] < 0);
    tb_jtag_bits_t word = '0;
    tb_jtag_bits_t out;
    tb_regacc_report_t report;

    if (clk) clk_safe_regs(pool);
    else all_regs(pool);
    pool.shuffle();
    x = pool[0];
    y = $urandom_range(3) == 0 ? x : pool[1];
    cut.after_done = launched && number % 5 == 4;
    where = $sformatf("cut %0d at %0d: %s %s of 0x%04h then %s of 0x%04h, %s", number, cycle,
                      either(write_first, "write", "read"), either(cut.after_done, "finished", "in flight"), x,
                      either(b_write, "write", "read"), y, cut_text(cut));
    $display("[%0d] %s", cycle, where);
    note(cut.kind.name());

    // known values in both registers
    apb_set(x, fresh(x));
    if (y != x) apb_set(y, fresh(y, '{shadow[x]}));
    x_before = shadow[x];
    a_data = write_first ? fresh(x, '{shadow[y]}) : 32'h0;
    b_data = b_write ? fresh(y, '{a_data, x_before}) : 32'h0;

    // access A, finished first or cut in flight
    jtag.half = cut.half;
    word[0] = 1'b1;
    word[1] = write_first;
    word[19:4] = x;
    word[51:20] = a_data;
    if (cut.after_done) begin
      checked_access(write_first, x, a_data, "access before the cut");
      word = '0;
    end
    jtag.select(IR_REGACC);
    shift_to_update(REGACC_LEN, word, out);
    void'(check_capture(tb_jtag::report_of(out), either(cut.after_done, "poll before the cut", "capture that starts A")));
    launch_with_cut(cut);

    // how A ended, from the capture that starts B
    if (trst) rule = rule_of(16'h0, 32'h0, 1, 0, 0, 0);
    else if (cut.after_done) rule = rule_of(x, write_first ? 32'h0 : x_before, 0, 0, 1, 0);
    else rule = rule_of(x, write_first ? 32'h0 : x_before, 0, 1, !cut_before_answer(cut), 1);
    start_access(b_write, y, b_data, "capture that starts B", report);
    if (!trst) note(either(report.lost, "A cut off", "A finished"));
    if (cut_before_answer(cut)) note("cut before the answer");

    // B runs to its end whatever the resets left behind
    if (clk) reset_shadow();
    rule = rule_of(y, b_write ? 32'h0 : shadow[y], 0, 1, 1, 0);
    if (x == y && !b_write && !clk && write_first && launched && !cut.after_done) begin
      rule.data_alt = a_data;
      rule.alt_ok = 1;
    end
    wait_access("access B after the cut", report);
    b_seen = report.data;
    recover(cut);

    // what the registers hold
    allowed = '{shadow[x]};
    if (!clk && write_first && launched && !cut.after_done) allowed.push_back(a_data);
    if (x != y) begin
      expect_one_of(x, allowed, "register of A");
      if (shadow[x] == a_data && write_first) note("A written");
      if (b_write) shadow[y] = b_data;
      apb_check(y, "register of B");
    end else if (b_write) begin
      shadow[y] = b_data;
      apb_check(y, "register of A and B");
    end else begin
      expect_one_of(x, allowed, "register of A and B");
      env.check(b_seen == shadow[x], $sformatf("read B returned 0x%08h, the register holds 0x%08h; %s", b_seen,
                                               shadow[x], where));
    end

    // sentinels, a fresh REGACC read, and a last look after TCK has run
    apb_set(x, fresh(x, '{a_data, b_data, x_before}));
    if (y != x) apb_set(y, fresh(y, '{a_data, b_data, shadow[x]}));
    checked_access(0, x, 32'h0, "read after the sentinels");
    checked_access(0, y, 32'h0, "second read after the sentinels");
    jtag.idle($urandom_range(8, 40));
    apb_check(x, "sentinel of A's register");
    apb_check(y, "sentinel of B's register");
  endtask
endclass

// NETWORK ACROSS RESETS
// A scan A writes ENABLE[c] through an open segment, a reset is cut into it, and a scan B writes
// a new mask. B's mask must be applied and shown fresh, and a sentinel written over APB must
// survive further TCK activity.
class test_tap_race_network extends tb_tap_race_test;
  bit [31:0] masks[MAX_CLUSTERS];

  function new();
    cuts = 24;
  endfunction

  virtual task body();
    setup_race();
    for (int c = 0; c < N_CLUSTERS; c++) masks[c] = shadow[REG_ENABLE+16'(4*c)];
    for (int k = 0; k < cuts; k++) one_cut(k);
    jtag.half = 4;
    summary(0);
    close_tap();
  endtask

  function bit [15:0] enable_reg(int cluster);
    return REG_ENABLE + 16'(4 * cluster);
  endfunction

  function bit [31:0] present(bit [31:0] mask);
    return mask & present_mask();
  endfunction

  // The register for the SIBs open now, with each open segment carrying masks[c].
  function int net_word(bit [MAX_CLUSTERS-1:0] open_next, ref tb_jtag_bits_t word, ref int starts[int]);
    int at = 0;
    word = '0;
    starts.delete();
    for (int c = 0; c < N_CLUSTERS; c++) begin
      word[at] = open_next[c];
      at++;
      if (jtag.sib_open[c]) begin
        starts[c] = at;
        word[at+:32] = masks[c];
        at += SEGMENT_LEN;
      end
    end
    return at;
  endfunction

  function void net_parse(tb_jtag_bits_t out, int starts[int], output tb_segment_t seen[int]);
    seen.delete();
    foreach (starts[c]) begin
      tb_segment_t s;
      s.enable = out[starts[c]+:32];
      s.status = out[starts[c]+32+:16];
      s.stale = out[starts[c]+48];
      seen[c] = s;
    end
  endfunction

  // One full scan. With check set, a fresh segment must show the mask the shadow expects. APB
  // writes are not tracked by STALE, so scans after one are not checked.
  task net_scan_checked(bit [MAX_CLUSTERS-1:0] open_next, bit check, string when, output tb_segment_t seen[int]);
    tb_jtag_bits_t word;
    tb_jtag_bits_t out;
    int starts[int];
    int length;
    jtag.select(IR_NETWORK);
    length = net_word(open_next, word, starts);
    jtag.scan_dr(length, word, out);
    net_parse(out, starts, seen);
    jtag.sib_open = open_next;
    foreach (seen[c])
      if (check && !seen[c].stale)
        env.check(seen[c].enable == shadow[enable_reg(c)],
                  $sformatf("%s: segment %0d captured ENABLE 0x%08h with STALE clear, expected 0x%08h; %s", when, c,
                            seen[c].enable, shadow[enable_reg(c)], where));
  endtask

  task one_cut(int number);
    tb_cut_t cut = draw_cut(number);
    int cluster = $urandom_range(N_CLUSTERS - 1);
    bit [15:0] addr = enable_reg(cluster);
    bit [31:0] prior;
    bit [31:0] a_mask;
    bit [31:0] b_mask;
    bit [31:0] allowed[$];
    bit clk = cut.kind != CUT_TRST;
    bit trst = cut.kind != CUT_CLK;
    bit launched = !(trst && cut.trst_offset[0] < 0);
    bit [MAX_CLUSTERS-1:0] only = MAX_CLUSTERS'(1) << cluster;
    tb_jtag_bits_t word;
    tb_jtag_bits_t out;
    tb_segment_t seen[int];
    int starts[int];
    int length;
    bit fresh_seen;
    bit landed;
    bit [31:0] last_mask;
    int busy_tck = $urandom_range(3) == 0 ? 0 : $urandom_range(1, 150);

    where = $sformatf("cut %0d at %0d: NETWORK write of ENABLE[%0d], %s", number, cycle, cluster, cut_text(cut));
    $display("[%0d] %s", cycle, where);
    note(cut.kind.name());

    // segment open, with a known mask behind it
    apb_set(addr, fresh(addr));
    prior = shadow[addr];
    for (int c = 0; c < N_CLUSTERS; c++) masks[c] = shadow[enable_reg(c)];
    jtag.half = cut.half;
    if (jtag.sib_open != only) net_scan_checked(only, 0, "opening scan", seen);

    // scan A with its own mask, cut by the resets
    a_mask = fresh(addr, '{prior});
    masks[cluster] = {8'($urandom_range(255)), 24'h0} | present(a_mask);
    a_mask = masks[cluster];
    where = {where, $sformatf(", ENABLE before 0x%08h, A's mask 0x%08h", prior, present(a_mask))};
    jtag.select(IR_NETWORK);
    length = net_word(only, word, starts);
    shift_to_update(length, word, out);
    launch_with_cut(cut);
    if (trst) jtag.sib_open = '0;

    // Copies keep crossing while clk recovers, because NETWORK fetches them on its own.
    fork
      begin
        jtag.select(IR_NETWORK);
        jtag.idle(busy_tck);
      end
      recover(cut);
    join

    // ENABLE holds its reset value after a clk reset, else the old or A's mask
    if (clk) reset_shadow();
    allowed = '{shadow[addr]};
    if (!clk && launched) allowed.push_back(a_mask);
    expect_one_of(addr, allowed, "ENABLE after scan A");
    if (shadow[addr] == present(a_mask)) note("A written");
    for (int c = 0; c < N_CLUSTERS; c++)
      if (c != cluster) apb_check(enable_reg(c), "ENABLE of another cluster");

    // Scan B writes its own mask, then polls until the copy is fresh. Copies are fetched one
    // after another, so after 40 TCK cycles the copy that scan B captures, if not stale, was
    // taken after the cut and shows the mask that ENABLE holds now. After a TAP reset alone
    // scan B may also come at once, because no copy from before the reset may count as fresh.
    for (int c = 0; c < N_CLUSTERS; c++) masks[c] = shadow[enable_reg(c)];
    if (jtag.sib_open != only) net_scan_checked(only, 0, "scan that reopens the SIB", seen);
    if (clk || busy_tck != 0) begin
      jtag.idle(40);
      apb_check(addr, "ENABLE 40 TCK cycles later");
    end
    b_mask = fresh(addr, '{prior, a_mask});
    masks[cluster] = {8'hA5, 24'h0} | b_mask;
    net_scan_checked(only, 1, "scan B", seen);
    shadow[addr] = present(masks[cluster]);
    for (int n = 0; n < 60 && !fresh_seen; n++) begin
      jtag.idle(jtag.net_gap);
      net_scan_checked(only, 1, "poll after scan B", seen);
      fresh_seen = seen.exists(cluster) && !seen[cluster].stale;
    end
    env.check(fresh_seen, $sformatf("segment %0d still stale 60 polls after scan B; %s", cluster, where));
    apb_check(addr, "ENABLE after scan B");

    // Every poll writes again, so a last scan with its own mask shows over APB when the last
    // write has landed. Only then can a sentinel go in.
    last_mask = fresh(addr, '{prior, a_mask, b_mask});
    masks[cluster] = last_mask;
    net_scan_checked(only, 1, "last scan", seen);
    jtag.select(IR_IDCODE);
    landed = 0;
    for (int n = 0; n < 100 && !landed; n++) begin
      bit [31:0] value;
      env.apb.read(addr, value);
      landed = value == last_mask;
      if (!landed) env.idle(20);
    end
    env.check(landed, $sformatf("ENABLE[%0d] never took the mask of the last scan; %s", cluster, where));
    shadow[addr] = last_mask;

    // a sentinel over APB must survive TCK running under another instruction
    apb_set(addr, fresh(addr, '{prior, a_mask, b_mask, last_mask}));
    masks[cluster] = shadow[addr];
    jtag.idle($urandom_range(16, 64));
    tap_expect(addr, shadow[addr], "ENABLE sentinel");
    apb_check(addr, "ENABLE sentinel after TCK ran");
  endtask
endclass

// TEST SELECTION
function automatic tb_test create_tap_race_test(string name);
  case (name)
    "tap_race_write": begin
      test_tap_race_regacc t = new(1);
      return t;
    end
    "tap_race_read": begin
      test_tap_race_regacc t = new(0);
      return t;
    end
    "tap_race_network": begin
      test_tap_race_network t = new();
      return t;
    end
    default: return null;
  endcase
endfunction
