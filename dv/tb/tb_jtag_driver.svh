// JTAG PINS AND TAP STATES
localparam bit [3:0] IR_IDCODE = 4'h1;
localparam bit [3:0] IR_REGACC = 4'h8;
localparam bit [3:0] IR_NETWORK = 4'h9;
localparam bit [3:0] IR_BYPASS = 4'hF;
localparam bit [31:0] TAP_IDCODE = 32'h1544_A001;
localparam int REGACC_LEN = 52;
localparam int SEGMENT_LEN = 49;
localparam int JTAG_MAX = 1024;

typedef bit [JTAG_MAX-1:0] tb_jtag_bits_t;

typedef enum {
  TAP_RESET,
  TAP_IDLE,
  TAP_SELECT_DR,
  TAP_CAPTURE_DR,
  TAP_SHIFT_DR,
  TAP_EXIT1_DR,
  TAP_PAUSE_DR,
  TAP_EXIT2_DR,
  TAP_UPDATE_DR,
  TAP_SELECT_IR,
  TAP_CAPTURE_IR,
  TAP_SHIFT_IR,
  TAP_EXIT1_IR,
  TAP_PAUSE_IR,
  TAP_EXIT2_IR,
  TAP_UPDATE_IR
} tb_tap_state_e;

// What Capture-DR of REGACC reports.
typedef struct {
  bit        busy;
  bit        done;
  bit        error;
  bit        lost;
  bit [15:0] addr;
  bit [31:0] data;
} tb_regacc_report_t;

typedef struct {
  bit [31:0] enable;
  bit [15:0] status;
  bit        stale;
} tb_segment_t;

function automatic tb_tap_state_e tap_next(tb_tap_state_e state, bit tms);
  case (state)
    TAP_RESET: return tms ? TAP_RESET : TAP_IDLE;
    TAP_IDLE: return tms ? TAP_SELECT_DR : TAP_IDLE;
    TAP_SELECT_DR: return tms ? TAP_SELECT_IR : TAP_CAPTURE_DR;
    TAP_CAPTURE_DR: return tms ? TAP_EXIT1_DR : TAP_SHIFT_DR;
    TAP_SHIFT_DR: return tms ? TAP_EXIT1_DR : TAP_SHIFT_DR;
    TAP_EXIT1_DR: return tms ? TAP_UPDATE_DR : TAP_PAUSE_DR;
    TAP_PAUSE_DR: return tms ? TAP_EXIT2_DR : TAP_PAUSE_DR;
    TAP_EXIT2_DR: return tms ? TAP_UPDATE_DR : TAP_SHIFT_DR;
    TAP_UPDATE_DR: return tms ? TAP_SELECT_DR : TAP_IDLE;
    TAP_SELECT_IR: return tms ? TAP_RESET : TAP_CAPTURE_IR;
    TAP_CAPTURE_IR: return tms ? TAP_EXIT1_IR : TAP_SHIFT_IR;
    TAP_SHIFT_IR: return tms ? TAP_EXIT1_IR : TAP_SHIFT_IR;
    TAP_EXIT1_IR: return tms ? TAP_UPDATE_IR : TAP_PAUSE_IR;
    TAP_PAUSE_IR: return tms ? TAP_EXIT2_IR : TAP_PAUSE_IR;
    TAP_EXIT2_IR: return tms ? TAP_UPDATE_IR : TAP_SHIFT_IR;
    default: return tms ? TAP_SELECT_DR : TAP_IDLE;
  endcase
endfunction

// JTAG MASTER
// Pins change on the falling edge of clk, so no TCK edge meets a clk edge. tck runs at an
// eighth of clk, as 50 MHz against 400 MHz. tdo is sampled just before each rising TCK edge.
class tb_jtag;
  virtual tb_jtag_if vif;
  virtual tb_sys_if sys;
  int half = 4;  // clk cycles per TCK half period
  tb_tap_state_e state = TAP_RESET;
  bit [3:0] ir = IR_IDCODE;
  bit [MAX_CLUSTERS-1:0] sib_open;
  int problems;
  string first_problem;
  longint unsigned tck_cycles;

  function new(virtual tb_jtag_if vif, virtual tb_sys_if sys);
    this.vif = vif;
    this.sys = sys;
    sib_open = '0;
  endfunction

  function void problem(string text);
    if (problems == 0) first_problem = text;
    problems++;
    $display("[%0d] JTAG: %s", cycle, text);
  endfunction

  task wait_clk(int cycles);
    repeat (cycles) @(negedge sys.clk);
  endtask

  // PINS
  // The pins idle with trst_n low from time zero, which gives the TAP no reset edge in
  // simulation. A fresh TRST pulse with TCK low starts every session from a real reset.
  task start_pins();
    @(negedge sys.clk);
    vif.tck = 1'b0;
    vif.tms = 1'b1;
    vif.tdi = 1'b0;
    vif.trst_n = 1'b1;
    trst(4);
    wait_clk(2 * half);
  endtask

  task trst(int clk_cycles);
    @(negedge sys.clk);
    vif.trst_n = 1'b0;
    forget();
    wait_clk(clk_cycles);
    vif.trst_n = 1'b1;
  endtask

  // What every TAP reset does to the state this master keeps.
  function void forget();
    state = TAP_RESET;
    ir = IR_IDCODE;
    sib_open = '0;
  endfunction

  // One TCK cycle. tdo_en must be high exactly while the TAP is in a shift state.
  task clock(bit tms, bit tdi, output bit tdo);
    bit shifting = state inside {TAP_SHIFT_DR, TAP_SHIFT_IR};
    @(negedge sys.clk);
    vif.tms = tms;
    vif.tdi = tdi;
    wait_clk(half - 1);
    tdo = vif.tdo;
    if (vif.tdo_en !== shifting) problem($sformatf("tdo_en %b in %s", vif.tdo_en, state.name()));
    if (!vif.tdo_en && vif.tdo !== 1'b0) problem($sformatf("tdo %b while tdo_en is low", vif.tdo));
    vif.tck = 1'b1;
    wait_clk(half);
    vif.tck = 1'b0;
    state = tap_next(state, tms);
    if (state == TAP_RESET) forget();
    tck_cycles++;
  endtask

  task step(bit tms);
    bit tdo;
    clock(tms, 1'b0, tdo);
  endtask

  task idle(int tck_count);
    repeat (tck_count) step(0);
  endtask

  // Five TCK cycles with TMS high, then Run-Test/Idle.
  task reset_tms();
    repeat (5) step(1);
    step(0);
  endtask

  // SCANS
  // Both start and end in Run-Test/Idle. Bit 0 goes in first and comes out first. With
  // in_update set a scan ends in Update-DR, and the next one goes on from there to Select-DR
  // without a cycle in Run-Test/Idle.
  task shift(int length, tb_jtag_bits_t data_in, output tb_jtag_bits_t data_out, input bit in_update = 0);
    data_out = '0;
    for (int k = 0; k < length; k++) begin
      bit tdo;
      clock(k == length - 1, data_in[k], tdo);
      data_out[k] = tdo;
    end
    step(1);  // Update
    if (!in_update) step(0);
  endtask

  function bit scan_start_ok();
    return state inside {TAP_IDLE, TAP_UPDATE_DR, TAP_UPDATE_IR};
  endfunction

  task scan_ir(bit [3:0] value, output bit [3:0] captured);
    tb_jtag_bits_t out;
    if (!scan_start_ok()) problem($sformatf("IR scan from %s", state.name()));
    step(1);
    step(1);
    step(0);
    step(0);
    shift(4, tb_jtag_bits_t'(value), out);
    captured = out[3:0];
    ir = value;
  endtask

  task select(bit [3:0] value);
    bit [3:0] captured;
    if (ir == value && scan_start_ok()) return;
    scan_ir(value, captured);
    if (captured != 4'b0001) problem($sformatf("IR captured %b", captured));
  endtask

  task scan_dr(int length, tb_jtag_bits_t data_in, output tb_jtag_bits_t data_out, input bit in_update = 0);
    if (!scan_start_ok()) problem($sformatf("DR scan from %s", state.name()));
    step(1);
    step(0);
    step(0);
    shift(length, data_in, data_out, in_update);
  endtask

  // Length of the selected data register: zeros flush it, then a single one is timed through.
  // Zeros are left behind, so an Update-DR of NETWORK closes every SIB.
  task measure_dr(int max_length, output int length);
    tb_jtag_bits_t data_in = '0;
    tb_jtag_bits_t data_out;
    data_in[max_length] = 1'b1;
    scan_dr(2 * max_length + 1, data_in, data_out);
    length = -1;
    for (int k = max_length; k <= 2 * max_length; k++)
      if (data_out[k]) begin
        length = k - max_length;
        break;
      end
    if (ir == IR_NETWORK) sib_open = '0;
  endtask

  task read_idcode(output bit [31:0] value);
    tb_jtag_bits_t out;
    select(IR_IDCODE);
    scan_dr(32, '0, out);
    value = out[31:0];
  endtask

  // REGACC
  static function tb_regacc_report_t report_of(tb_jtag_bits_t bits);
    tb_regacc_report_t r;
    r.busy = bits[0];
    r.done = bits[1];
    r.error = bits[2];
    r.lost = bits[3];
    r.addr = bits[19:4];
    r.data = bits[51:20];
    return r;
  endfunction

  task regacc_scan(bit go, bit write, bit [15:0] addr, bit [31:0] data, output tb_regacc_report_t captured);
    tb_jtag_bits_t word = '0;
    tb_jtag_bits_t out;
    word[0] = go;
    word[1] = write;
    word[19:4] = addr;
    word[51:20] = data;
    select(IR_REGACC);
    scan_dr(REGACC_LEN, word, out);
    captured = report_of(out);
  endtask

  // A poll scan never starts an access, because GO is clear.
  task regacc_poll(output tb_regacc_report_t report);
    regacc_scan(0, 0, '0, '0, report);
  endtask

  // Start one access, retrying while an earlier one is still busy.
  task regacc_start(bit write, bit [15:0] addr, bit [31:0] data, int max_polls = 400);
    tb_regacc_report_t report;
    for (int n = 0; n < max_polls; n++) begin
      regacc_scan(1, write, addr, data, report);
      if (!report.busy) return;
    end
    problem($sformatf("REGACC still busy after %0d scans", max_polls));
  endtask

  // Poll until the reported access to addr has finished.
  task regacc_wait(bit [15:0] addr, output tb_regacc_report_t report, input int max_polls = 400);
    for (int n = 0; n < max_polls; n++) begin
      regacc_poll(report);
      if (!report.busy && report.done && report.addr == addr) return;
    end
    problem($sformatf("REGACC access to 0x%04h not done after %0d scans (busy %0d done %0d addr 0x%04h)", addr,
                      max_polls, report.busy, report.done, report.addr));
  endtask

  task regacc(bit write, bit [15:0] addr, bit [31:0] data, output tb_regacc_report_t report);
    regacc_start(write, addr, data);
    regacc_wait(addr, report);
  endtask

  task write(bit [15:0] addr, bit [31:0] data, bit expect_error = 0);
    tb_regacc_report_t report;
    regacc(1, addr, data, report);
    if (report.error != expect_error || report.lost)
      problem($sformatf("REGACC write 0x%04h = 0x%08h: error %0d lost %0d, expected error %0d", addr, data,
                        report.error, report.lost, expect_error));
    if (report.data != 0) problem($sformatf("REGACC write 0x%04h returned data 0x%08h", addr, report.data));
  endtask

  task read(bit [15:0] addr, output bit [31:0] data, input bit expect_error = 0);
    tb_regacc_report_t report;
    regacc(0, addr, '0, report);
    data = report.data;
    if (report.error != expect_error || report.lost)
      problem($sformatf("REGACC read 0x%04h: error %0d lost %0d, expected error %0d", addr, report.error, report.lost,
                        expect_error));
  endtask

  // NETWORK
  // Builds the register from the SIBs open now, shifts masks into the open segments, and sets
  // the SIBs to open_next at Update-DR.
  task net_scan(bit [MAX_CLUSTERS-1:0] open_next, bit [31:0] masks[MAX_CLUSTERS], output tb_segment_t seen[int],
                output bit [MAX_CLUSTERS-1:0] sib_seen, input bit in_update = 0);
    tb_jtag_bits_t word = '0;
    tb_jtag_bits_t out;
    int at = 0;
    int starts[int];

    select(IR_NETWORK);
    for (int c = 0; c < N_CLUSTERS; c++) begin
      word[at] = open_next[c];
      at++;
      if (sib_open[c]) begin
        starts[c] = at;
        word[at+:32] = masks[c];
        at += SEGMENT_LEN;
      end
    end
    scan_dr(at, word, out, in_update);
    seen.delete();
    sib_seen = '0;
    at = 0;
    for (int c = 0; c < N_CLUSTERS; c++) begin
      sib_seen[c] = out[at];
      at++;
      if (starts.exists(c)) begin
        tb_segment_t s;
        s.enable = out[at+:32];
        s.status = out[at+32+:16];
        s.stale = out[at+48];
        seen[c] = s;
        at += SEGMENT_LEN;
      end
    end
    if (sib_seen != sib_open) problem($sformatf("SIBs captured %b, open %b", sib_seen, sib_open));
    sib_open = open_next;
  endtask

  // A copy takes a few TCK cycles, so these polls wait in Run-Test/Idle between scans.
  int net_gap = 24;  // TCK cycles between polling scans

  // Writes the masks into the open segments, then polls with the same masks until no segment
  // is stale. The first scan's capture comes before its own write, so it never counts.
  task net_fresh(bit [31:0] masks[MAX_CLUSTERS], output tb_segment_t seen[int], input int max_scans = 100);
    bit [MAX_CLUSTERS-1:0] sibs;
    net_scan(sib_open, masks, seen, sibs);
    for (int n = 0; n < max_scans; n++) begin
      bit stale = 0;
      idle(net_gap);
      net_scan(sib_open, masks, seen, sibs);
      foreach (seen[c]) stale |= seen[c].stale;
      if (!stale) return;
    end
    problem($sformatf("segments still stale after %0d scans", max_scans));
  endtask
endclass
