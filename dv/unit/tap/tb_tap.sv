// Unit testbench of tj_tap driven over its JTAG pins, with register and network responders.
module tb_tap;
  import tj_pkg::*;

  localparam int N_CLUSTERS = 3;
  localparam int N_MEMS = 24;  // bits 31:24 of a mask are absent memories
  localparam int CLK_HALF = 1;
  localparam int TCK_HALF = 8;  // 400 MHz against 50 MHz

  // SPECIFICATION VALUES
  localparam int IR_LEN = 4;
  localparam bit [3:0] IR_IDCODE = 4'h1;
  localparam bit [3:0] IR_REGACC = 4'h8;
  localparam bit [3:0] IR_NETWORK = 4'h9;
  localparam bit [3:0] IR_BYPASS = 4'hF;
  localparam bit [3:0] IR_CAPTURED = 4'b0001;
  localparam bit [31:0] IDCODE = 32'h1544_A001;
  localparam int REGACC_LEN = 52;
  localparam int SEG_LEN = 49;
  localparam bit [MAX_MEMS-1:0] PRESENT = MAX_MEMS'((64'd1 << N_MEMS) - 64'd1);

  // responder register map
  localparam bit [15:0] RESP_ID_ADDR = 16'h0000;
  localparam bit [31:0] RESP_ID_VALUE = 32'h544A_0100;
  localparam bit [15:0] RESP_RW_BASE = 16'h0100;
  localparam int RESP_RW_REGS = 8;

  typedef enum int {
    TEST_LOGIC_RESET,
    RUN_TEST_IDLE,
    SELECT_DR,
    CAPTURE_DR,
    SHIFT_DR,
    EXIT1_DR,
    PAUSE_DR,
    EXIT2_DR,
    UPDATE_DR,
    SELECT_IR,
    CAPTURE_IR,
    SHIFT_IR,
    EXIT1_IR,
    PAUSE_IR,
    EXIT2_IR,
    UPDATE_IR
  } jtag_state_e;

  typedef struct {
    bit        busy;
    bit        done;
    bit        error;
    bit        lost;
    bit [15:0] addr;
    bit [31:0] data;
  } regacc_result_t;

  logic clk;
  logic rst_n;

  tb_jtag_if pins ();
  tj_regacc_if regacc ();
  tj_net_if #(.N_CLUSTERS(N_CLUSTERS)) net ();

  tj_tap #(
      .N_CLUSTERS(N_CLUSTERS),
      .N_MEMS    (N_MEMS)
  ) u_tap (
      .clk   (clk),
      .rst_n (rst_n),
      .tck   (pins.tck),
      .trst_n(pins.trst_n),
      .tms   (pins.tms),
      .tdi   (pins.tdi),
      .tdo   (pins.tdo),
      .tdo_en(pins.tdo_en),
      .regacc(regacc),
      .net   (net)
  );

  int errors = 0;

  function automatic void note(string text);
    $display("%0t: %s", $time, text);
  endfunction

  function automatic void fail(string text);
    $display("ERROR %0t: %s", $time, text);
    errors++;
  endfunction

  // CLOCK
  initial begin
    clk = 1'b0;
    forever #(CLK_HALF) clk = ~clk;
  end

  // REGISTER RESPONDER
  // A small register file behind the register port, reset with rst_n.
  bit [31:0] rw_regs[RESP_RW_REGS];
  int unsigned reg_delay = 3;  // cycles from a request to its ack
  int unsigned reg_accesses = 0;
  int unsigned reg_writes = 0;
  int unsigned reg_wait;
  bit reg_active;
  logic reg_ack;
  logic [31:0] reg_rdata;
  logic reg_error;

  assign regacc.ack   = reg_ack;
  assign regacc.rdata = reg_ack ? reg_rdata : '0;
  assign regacc.error = reg_ack && reg_error;

  function automatic int rw_index(bit [15:0] addr);
    if (addr >= RESP_RW_BASE && addr < RESP_RW_BASE + 16'(4 * RESP_RW_REGS) && addr[1:0] == 2'b00) begin
      return int'((addr - RESP_RW_BASE) >> 2);
    end
    return -1;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      reg_ack    <= 1'b0;
      reg_active <= 1'b0;
      reg_rdata  <= '0;
      reg_error  <= 1'b0;
      foreach (rw_regs[i]) rw_regs[i] <= '0;
    end else begin
      reg_ack <= 1'b0;
      if (regacc.req && !reg_active && !reg_ack) begin
        reg_active <= 1'b1;
        reg_wait   <= reg_delay;
      end else if (reg_active) begin
        if (reg_wait > 1) begin
          reg_wait <= reg_wait - 1;
        end else begin
          int index;
          reg_active   <= 1'b0;
          reg_ack      <= 1'b1;
          reg_rdata    <= '0;
          reg_error    <= 1'b0;
          reg_accesses <= reg_accesses + 1;
          index = rw_index(regacc.addr);
          if (regacc.write) begin
            if (index >= 0) begin
              rw_regs[index] <= regacc.wdata;
              reg_writes     <= reg_writes + 1;
            end else begin
              reg_error <= 1'b1;
            end
          end else if (index >= 0) begin
            reg_rdata <= rw_regs[index];
          end else if (regacc.addr == RESP_ID_ADDR) begin
            reg_rdata <= RESP_ID_VALUE;
          end else begin
            reg_error <= 1'b1;
          end
        end
      end
    end
  end

  // NETWORK RESPONDER
  bit [N_CLUSTERS-1:0][NET_STATUS_W-1:0] status_value;
  bit [N_CLUSTERS-1:0][MAX_MEMS-1:0] enable_value;
  int unsigned net_writes[N_CLUSTERS];
  int unsigned net_wait;
  bit net_active;
  logic net_ack;

  assign net.status   = status_value;
  assign net.enable   = enable_value;
  assign net.wr_ack   = net_ack;
  assign net.wr_error = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      net_ack      <= 1'b0;
      net_active   <= 1'b0;
      enable_value <= {N_CLUSTERS{PRESENT}};
    end else begin
      net_ack <= 1'b0;
      if (net.wr_req && !net_active && !net_ack) begin
        net_active <= 1'b1;
        net_wait   <= 2;
      end else if (net_active) begin
        if (net_wait > 1) begin
          net_wait <= net_wait - 1;
        end else begin
          net_active <= 1'b0;
          net_ack    <= 1'b1;
          if (int'(net.wr_cluster) < N_CLUSTERS) begin
            enable_value[net.wr_cluster] <= net.wr_mask & PRESENT;
            net_writes[net.wr_cluster]   <= net_writes[net.wr_cluster] + 1;
          end else begin
            fail($sformatf("ENABLE write to absent cluster %0d", net.wr_cluster));
          end
        end
      end
    end
  end

  // JTAG DRIVER
  // A class, so the scan steps are methods rather than copies inlined at every
  // call site.
  class tap_driver;
    virtual tb_jtag_if pins;
    jtag_state_e state = TEST_LOGIC_RESET;  // follows the IEEE 1149.1 diagram
    int errors = 0;

    function new(virtual tb_jtag_if pins);
      this.pins = pins;
    endfunction

    function void fail(string text);
      $display("ERROR %0t: %s", $time, text);
      errors++;
    endfunction

    static function jtag_state_e next_state(jtag_state_e state, bit tms_value);
      case (state)
        TEST_LOGIC_RESET: return tms_value ? TEST_LOGIC_RESET : RUN_TEST_IDLE;
        RUN_TEST_IDLE:    return tms_value ? SELECT_DR : RUN_TEST_IDLE;
        SELECT_DR:        return tms_value ? SELECT_IR : CAPTURE_DR;
        CAPTURE_DR:       return tms_value ? EXIT1_DR : SHIFT_DR;
        SHIFT_DR:         return tms_value ? EXIT1_DR : SHIFT_DR;
        EXIT1_DR:         return tms_value ? UPDATE_DR : PAUSE_DR;
        PAUSE_DR:         return tms_value ? EXIT2_DR : PAUSE_DR;
        EXIT2_DR:         return tms_value ? UPDATE_DR : SHIFT_DR;
        UPDATE_DR:        return tms_value ? SELECT_DR : RUN_TEST_IDLE;
        SELECT_IR:        return tms_value ? TEST_LOGIC_RESET : CAPTURE_IR;
        CAPTURE_IR:       return tms_value ? EXIT1_IR : SHIFT_IR;
        SHIFT_IR:         return tms_value ? EXIT1_IR : SHIFT_IR;
        EXIT1_IR:         return tms_value ? UPDATE_IR : PAUSE_IR;
        PAUSE_IR:         return tms_value ? EXIT2_IR : PAUSE_IR;
        EXIT2_IR:         return tms_value ? UPDATE_IR : SHIFT_IR;
        UPDATE_IR:        return tms_value ? SELECT_DR : RUN_TEST_IDLE;
        default:          return TEST_LOGIC_RESET;
      endcase
    endfunction

    // One tck period. tms and tdi change while tck is low, and tdo is sampled
    // just before the rising edge.
    task clock(input bit tms_value, input bit tdi_value, output bit tdo_value);
      bit shifting;
      pins.tms = tms_value;
      pins.tdi = tdi_value;
      #(TCK_HALF);
      shifting = state == SHIFT_DR || state == SHIFT_IR;
      if (pins.tdo_en !== shifting) fail($sformatf("tdo_en %b in state %s", pins.tdo_en, state.name()));
      if (!shifting && pins.tdo !== 1'b0) fail($sformatf("tdo %b outside a shift state", pins.tdo));
      tdo_value = pins.tdo;
      state = next_state(state, tms_value);
      pins.tck = 1'b1;
      #(TCK_HALF);
      pins.tck = 1'b0;
    endtask

    task move(input bit tms_value);
      bit unused;
      clock(tms_value, 1'b0, unused);
    endtask

    task idle(input int cycles);
      repeat (cycles) move(1'b0);
    endtask

    // TRST with tck held low throughout
    task trst();
      #(TCK_HALF * 3);
      pins.trst_n = 1'b0;
      #(TCK_HALF);
      if (pins.tdo_en !== 1'b0 || pins.tdo !== 1'b0) fail("tdo not quiet during TRST");
      #(TCK_HALF * 5);
      pins.trst_n = 1'b1;
      state = TEST_LOGIC_RESET;
      #(TCK_HALF * 3);
      move(1'b0);
    endtask

    task reset_by_tms();
      repeat (5) move(1'b1);
      if (state != TEST_LOGIC_RESET) fail("five TMS highs did not reach Test-Logic-Reset");
      move(1'b0);
    endtask

    task shift_bits(input bit data_in[], output bit data_out[]);
      data_out = new[data_in.size()];
      foreach (data_in[i]) clock(i == data_in.size() - 1, data_in[i], data_out[i]);
    endtask

    task scan_ir(input bit [3:0] code, output bit [3:0] captured);
      bit data_in [] = new[IR_LEN];
      bit data_out[];
      if (state != RUN_TEST_IDLE) fail("IR scan not started from Run-Test/Idle");
      move(1'b1);
      move(1'b1);
      move(1'b0);
      move(1'b0);
      foreach (data_in[i]) data_in[i] = code[i];
      shift_bits(data_in, data_out);
      foreach (data_out[i]) captured[i] = data_out[i];
      move(1'b1);
      move(1'b0);
    endtask

    task load_ir(input bit [3:0] code);
      bit [3:0] captured;
      scan_ir(code, captured);
      if (captured != IR_CAPTURED) fail($sformatf("IR captured %b, expected %b", captured, IR_CAPTURED));
    endtask

    // With chain set the scan stops in Update-DR, and the next one goes on
    // from there to Select-DR-Scan with no Run-Test/Idle cycle between them.
    // With pause set the scan waits that many cycles in Pause-DR before Update-DR.
    task scan_dr(input bit data_in[], output bit data_out[], input bit chain = 1'b0, input int pause = 0);
      if (state != RUN_TEST_IDLE && state != UPDATE_DR) fail("DR scan not started from Run-Test/Idle or Update-DR");
      move(1'b1);
      move(1'b0);
      move(1'b0);
      shift_bits(data_in, data_out);
      if (pause > 0) begin
        repeat (pause) move(1'b0);
        move(1'b1);
      end
      move(1'b1);
      if (!chain) move(1'b0);
    endtask

    // REGACC
    task regacc_scan(input bit go, input bit write, input bit [15:0] addr, input bit [31:0] data,
                     output regacc_result_t result, input int pause = 0);
      bit data_in [] = new[REGACC_LEN];
      bit data_out[];
      foreach (data_in[i]) data_in[i] = 1'b0;
      data_in[0] = go;
      data_in[1] = write;
      for (int i = 0; i < 16; i++) data_in[4+i] = addr[i];
      for (int i = 0; i < 32; i++) data_in[20+i] = data[i];
      scan_dr(data_in, data_out, 1'b0, pause);
      result.busy  = data_out[0];
      result.done  = data_out[1];
      result.error = data_out[2];
      result.lost  = data_out[3];
      for (int i = 0; i < 16; i++) result.addr[i] = data_out[4+i];
      for (int i = 0; i < 32; i++) result.data[i] = data_out[20+i];
    endtask

    // Polls with go = 0 until the access is no longer busy.
    task regacc_wait(output regacc_result_t result);
      for (int n = 0; n < 200; n++) begin
        regacc_scan(1'b0, 1'b0, '0, '0, result);
        if (!result.busy) return;
        idle(4);
      end
      fail("REGACC access still busy after polling");
    endtask

    task regacc_access(input bit write, input bit [15:0] addr, input bit [31:0] data, output regacc_result_t result);
      regacc_result_t launch;
      regacc_scan(1'b1, write, addr, data, launch);
      if (launch.busy) fail("REGACC access launched while the previous one was busy");
      idle(2);
      regacc_wait(result);
      if (!result.done) fail("REGACC access ended without done");
      if (result.addr != addr) fail($sformatf("REGACC reports address %h, expected %h", result.addr, addr));
    endtask

    // NETWORK
    // Scan position 0 is SIB 0. An open SIB c is followed by its 49 segment bits.
    task net_scan(input bit [N_CLUSTERS-1:0] open_now, input bit [N_CLUSTERS-1:0] open_next,
                  input bit [N_CLUSTERS-1:0][MAX_MEMS-1:0] masks, output bit [N_CLUSTERS-1:0] sib_out,
                  output bit [N_CLUSTERS-1:0][SEG_LEN-1:0] segments, input bit chain = 1'b0);
      bit data_in[];
      bit data_out[];
      int length = N_CLUSTERS;
      int position = 0;
      for (int c = 0; c < N_CLUSTERS; c++) if (open_now[c]) length += SEG_LEN;
      data_in = new[length];
      foreach (data_in[i]) data_in[i] = 1'b0;
      for (int c = 0; c < N_CLUSTERS; c++) begin
        data_in[position++] = open_next[c];
        if (open_now[c]) begin
          for (int b = 0; b < MAX_MEMS; b++) data_in[position+b] = masks[c][b];
          position += SEG_LEN;
        end
      end
      scan_dr(data_in, data_out, chain);
      position = 0;
      segments = '0;
      for (int c = 0; c < N_CLUSTERS; c++) begin
        sib_out[c] = data_out[position++];
        if (open_now[c]) begin
          for (int b = 0; b < SEG_LEN; b++) segments[c][b] = data_out[position+b];
          position += SEG_LEN;
        end
      end
    endtask
  endclass

  tap_driver jtag;

  // Keeps tck running until the register port shows the TAP's request.
  task automatic idle_until_request();
    while (!regacc.req) jtag.idle(1);
  endtask

  task automatic expect_result(regacc_result_t result, bit error, bit lost, bit [31:0] data, string what);
    if (result.busy || !result.done || result.error != error || result.lost != lost || result.data != data) begin
      fail($sformatf(
           "%s: busy %b done %b error %b lost %b data %h, expected error %b lost %b data %h",
           what,
           result.busy,
           result.done,
           result.error,
           result.lost,
           result.data,
           error,
           lost,
           data
           ));
    end
  endtask

  task automatic check_segment(int c, bit [SEG_LEN-1:0] segment, bit expect_fresh);
    bit [MAX_MEMS-1:0] mask = segment[MAX_MEMS-1:0];
    bit [NET_STATUS_W-1:0] status = segment[MAX_MEMS+:NET_STATUS_W];
    bit stale = segment[SEG_LEN-1];
    if (expect_fresh && stale) fail($sformatf("segment %0d still stale", c));
    if (!stale && (mask != enable_value[c] || status != status_value[c])) begin
      fail($sformatf(
           "segment %0d captured mask %h status %h, expected %h %h", c, mask, status, enable_value[c], status_value[c]
           ));
    end
  endtask

  // TESTS
  task automatic test_idcode();
    bit data_in[] = new[64];
    bit data_out[];
    bit [31:0] code;
    foreach (data_in[i]) data_in[i] = i[0];
    // IDCODE is selected from Test-Logic-Reset with no IR scan
    jtag.scan_dr(data_in, data_out);
    for (int i = 0; i < 32; i++) code[i] = data_out[i];
    if (code != IDCODE) fail($sformatf("IDCODE %h, expected %h", code, IDCODE));
    for (int i = 32; i < 64; i++) begin
      if (data_out[i] != data_in[i-32]) fail("IDCODE register is not 32 bits long");
    end
    jtag.load_ir(IR_IDCODE);
    jtag.scan_dr(data_in, data_out);
    for (int i = 0; i < 32; i++) code[i] = data_out[i];
    if (code != IDCODE) fail($sformatf("IDCODE after an IR scan %h, expected %h", code, IDCODE));
  endtask

  task automatic test_bypass();
    bit [3:0] codes[3] = '{IR_BYPASS, 4'h0, 4'h5};
    foreach (codes[k]) begin
      bit data_in [] = new[40];
      bit data_out[];
      jtag.load_ir(codes[k]);
      foreach (data_in[i]) data_in[i] = 1'($urandom);
      jtag.scan_dr(data_in, data_out);
      if (data_out[0] != 1'b0) fail($sformatf("BYPASS of code %h did not capture 0", codes[k]));
      for (int i = 1; i < 40; i++) begin
        if (data_out[i] != data_in[i-1]) fail($sformatf("code %h does not act as a one-bit bypass", codes[k]));
      end
    end
  endtask

  task automatic test_regacc();
    regacc_result_t result;
    regacc_result_t ignored;
    int unsigned accesses;
    jtag.load_ir(IR_REGACC);

    // nothing reported before the first access
    jtag.regacc_scan(1'b0, 1'b0, '0, '0, result);
    if (result.busy || result.done || result.error || result.lost || result.data != 0)
      fail("REGACC not idle after reset");

    // write, then read back
    jtag.regacc_access(1'b1, RESP_RW_BASE + 16'h4, 32'hCAFE_0001, result);
    expect_result(result, 1'b0, 1'b0, 32'h0, "write");
    if (rw_regs[1] != 32'hCAFE_0001) fail("write did not reach the register");
    jtag.regacc_access(1'b0, RESP_RW_BASE + 16'h4, '0, result);
    expect_result(result, 1'b0, 1'b0, 32'hCAFE_0001, "read");
    jtag.regacc_access(1'b0, RESP_ID_ADDR, '0, result);
    expect_result(result, 1'b0, 1'b0, RESP_ID_VALUE, "ID read");

    // refused accesses
    jtag.regacc_access(1'b0, 16'h0F00, '0, result);
    expect_result(result, 1'b1, 1'b0, 32'h0, "unmapped read");
    jtag.regacc_access(1'b1, RESP_ID_ADDR, 32'h1234_5678, result);
    expect_result(result, 1'b1, 1'b0, 32'h0, "read-only write");

    // a go while busy starts nothing, also when the access ends in Pause-DR
    // before the Update-DR of the scan that saw it busy
    reg_delay = 400;
    accesses  = reg_accesses;
    jtag.regacc_scan(1'b1, 1'b1, RESP_RW_BASE, 32'h0000_00A1, result);
    jtag.regacc_scan(1'b1, 1'b1, RESP_RW_BASE + 16'h8, 32'h0000_00B2, ignored, 100);
    if (!ignored.busy) fail("second scan did not see the first access busy");
    jtag.regacc_wait(result);
    expect_result(result, 1'b0, 1'b0, 32'h0, "slow write");
    if (result.addr != RESP_RW_BASE) fail("report is not of the first access");
    jtag.idle(200);
    if (reg_accesses != accesses + 1) fail("an access launched while busy was performed");
    if (rw_regs[0] != 32'hA1 || rw_regs[2] != 32'h0) fail("wrong register written by the busy scans");
    reg_delay = 3;

    // back-to-back accesses with random data
    for (int n = 0; n < 8; n++) begin
      bit [31:0] value = $urandom;
      int index = $urandom_range(RESP_RW_REGS - 1);
      jtag.regacc_access(1'b1, RESP_RW_BASE + 16'(4 * index), value, result);
      expect_result(result, 1'b0, 1'b0, 32'h0, "random write");
      jtag.regacc_access(1'b0, RESP_RW_BASE + 16'(4 * index), '0, result);
      expect_result(result, 1'b0, 1'b0, value, "random read");
    end
  endtask

  task automatic test_network();
    bit [N_CLUSTERS-1:0] sib_out;
    bit [N_CLUSTERS-1:0][SEG_LEN-1:0] segments;
    bit [N_CLUSTERS-1:0][MAX_MEMS-1:0] masks;
    int unsigned writes_before[N_CLUSTERS];
    for (int c = 0; c < N_CLUSTERS; c++) status_value[c] = NET_STATUS_W'($urandom);
    jtag.load_ir(IR_NETWORK);

    // every SIB closed: the register is one bit per cluster
    jtag.net_scan('0, 3'b101, '0, sib_out, segments);
    if (sib_out != '0) fail("SIBs open after reset");
    jtag.idle(40);

    // clusters 0 and 2 open: segments capture status and mask
    masks = '0;
    masks[0] = enable_value[0];
    masks[2] = enable_value[2];
    foreach (net_writes[c]) writes_before[c] = net_writes[c];
    jtag.net_scan(3'b101, 3'b101, masks, sib_out, segments);
    if (!sib_out[0] || sib_out[1] || !sib_out[2]) fail("SIBs did not capture their open state");
    check_segment(0, segments[0], 1'b1);
    check_segment(2, segments[2], 1'b1);

    // write new masks into the open segments, leave SIB 2 open and close 0
    masks[0] = 32'h0000_00F0;
    masks[2] = 32'h0F0F_0F0F;
    jtag.net_scan(3'b101, 3'b100, masks, sib_out, segments);
    jtag.idle(40);
    if (enable_value[0] != 32'h0000_00F0 || enable_value[2] != (32'h0F0F_0F0F & PRESENT))
      fail("ENABLE masks not written");
    if (net_writes[1] != writes_before[1]) fail("cluster 1 written with its SIB closed");
    status_value[2] = NET_STATUS_W'($urandom);
    jtag.idle(40);
    jtag.net_scan(3'b100, 3'b010, masks, sib_out, segments);
    check_segment(2, segments[2], 1'b1);
    jtag.idle(40);

    // only cluster 1 open now, a scan right after the write may be stale
    masks = '0;
    masks[1] = 32'h1234_0000;
    jtag.net_scan(3'b010, 3'b010, masks, sib_out, segments);
    check_segment(1, segments[1], 1'b1);
    jtag.net_scan(3'b010, 3'b010, masks, sib_out, segments);
    check_segment(1, segments[1], 1'b0);
    jtag.idle(40);
    jtag.net_scan(3'b010, 3'b000, masks, sib_out, segments);
    check_segment(1, segments[1], 1'b1);
    if (segments[1][MAX_MEMS-1:0] != (32'h1234_0000 & PRESENT)) fail("cluster 1 mask not read back");
  endtask

  // Back-to-back polling scans with no Run-Test/Idle cycle between them.
  // Cluster 0 is written with the mask it holds and must read fresh from the
  // first scan after a copy, cluster 2 gets a new mask with absent bits set,
  // which is stale at the next capture and fresh once a copy shows it.
  task automatic test_network_poll();
    localparam int SCANS = 12;
    localparam int FRESH_BY = 3;  // scan that must see the new mask fresh
    bit [N_CLUSTERS-1:0] sib_out;
    bit [N_CLUSTERS-1:0][SEG_LEN-1:0] segments;
    bit [N_CLUSTERS-1:0][MAX_MEMS-1:0] masks;
    bit [MAX_MEMS-1:0] new_mask;
    int unsigned writes_before;
    int fresh_from = -1;
    jtag.load_ir(IR_NETWORK);
    jtag.net_scan('0, 3'b101, '0, sib_out, segments);
    jtag.idle(40);

    do new_mask = $urandom | ~PRESENT; while (((new_mask ^ enable_value[2]) & PRESENT) == '0);
    masks = '0;
    masks[0] = enable_value[0];
    masks[2] = new_mask;
    writes_before = net_writes[2];
    for (int n = 0; n < SCANS; n++) begin
      bit stale0;
      bit stale2;
      jtag.net_scan(3'b101, 3'b101, masks, sib_out, segments, 1'b1);
      stale0 = segments[0][SEG_LEN-1];
      stale2 = segments[2][SEG_LEN-1];
      check_segment(0, segments[0], 1'b1);
      check_segment(2, segments[2], n == 0 || n >= FRESH_BY);
      if (n == 1 && !stale2) fail("segment 2 fresh right after a write that changes its mask");
      if (!stale2 && n > 0 && fresh_from < 0) fresh_from = n;
      if (n > 1 && !stale2 && segments[2][MAX_MEMS-1:0] != (new_mask & PRESENT)) begin
        fail($sformatf("segment 2 fresh with mask %h before the new mask %h", segments[2][MAX_MEMS-1:0], new_mask));
      end
      if (stale0) note($sformatf("scan %0d: segment 0 stale", n));
    end
    jtag.move(1'b0);
    note($sformatf("segment 2 fresh again from scan %0d", fresh_from));
    if (enable_value[2] != (new_mask & PRESENT)) fail("polled mask not written");
    if (net_writes[2] == writes_before) fail("polling scans made no ENABLE write");
  endtask

  // TRST with tck stopped, in the middle of a slow access
  task automatic test_trst();
    regacc_result_t result;
    bit data_in[] = new[32];
    bit data_out[];
    bit [31:0] code;
    int unsigned writes;
    jtag.load_ir(IR_REGACC);
    reg_delay = 300;
    writes = reg_writes;
    jtag.regacc_scan(1'b1, 1'b1, RESP_RW_BASE + 16'hC, 32'h5555_AAAA, result);
    idle_until_request();

    note("write on the register port, TRST with tck stopped");
    jtag.trst();

    // the instruction went back to IDCODE without a tck edge
    foreach (data_in[i]) data_in[i] = 1'b0;
    jtag.scan_dr(data_in, data_out);
    for (int i = 0; i < 32; i++) code[i] = data_out[i];
    if (code != IDCODE) fail($sformatf("DR after TRST reads %h, not IDCODE", code));

    note("waiting for the handed-over write");
    // the handed-over write completes in the clk domain, its answer is dropped
    while (reg_writes != writes + 1) @(posedge clk);
    if (rw_regs[3] != 32'h5555_AAAA) fail("access handed over before TRST was not completed");
    jtag.idle(100);
    jtag.load_ir(IR_REGACC);
    jtag.regacc_scan(1'b0, 1'b0, '0, '0, result);
    if (result.busy || result.done || result.lost) fail("answer of the access before TRST was reported");
    reg_delay = 3;

    note("new access after TRST");
    // a new access right after TRST waits for the crossing and completes
    jtag.regacc_access(1'b0, RESP_RW_BASE + 16'hC, '0, result);
    expect_result(result, 1'b0, 1'b0, 32'h5555_AAAA, "read after TRST");

    note("Test-Logic-Reset by TMS during a write");
    // the same through Test-Logic-Reset by TMS
    reg_delay = 300;
    jtag.regacc_scan(1'b1, 1'b1, RESP_RW_BASE + 16'h10, 32'h0BAD_F00D, result);
    idle_until_request();
    jtag.reset_by_tms();
    jtag.load_ir(IR_REGACC);
    jtag.regacc_scan(1'b0, 1'b0, '0, '0, result);
    if (result.busy || result.done) fail("Test-Logic-Reset did not clear the access state");
    while (rw_regs[4] != 32'h0BAD_F00D) @(posedge clk);
    jtag.idle(100);
    jtag.regacc_scan(1'b0, 1'b0, '0, '0, result);
    if (result.done) fail("answer of the access before Test-Logic-Reset was reported");
    reg_delay = 3;
    jtag.regacc_access(1'b0, RESP_RW_BASE + 16'h10, '0, result);
    expect_result(result, 1'b0, 1'b0, 32'h0BAD_F00D, "read after Test-Logic-Reset");
  endtask

  task automatic pulse_clk_reset(input int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // clk reset while the register port holds a write
  task automatic test_clk_reset();
    regacc_result_t result;
    jtag.load_ir(IR_REGACC);

    note("one-cycle clk reset during a write");
    // a one-cycle reset, shorter than a tck period, with tck running
    reg_delay = 300;
    jtag.regacc_scan(1'b1, 1'b1, RESP_RW_BASE + 16'h14, 32'h1111_2222, result);
    idle_until_request();
    fork
      pulse_clk_reset(1);
      jtag.idle(2);
    join
    jtag.regacc_wait(result);
    expect_result(result, 1'b1, 1'b1, 32'h0, "write cut by a short clk reset");
    jtag.idle(200);
    if (rw_regs[5] != 32'h0) fail("write replayed after a short clk reset");

    note("clk reset with tck stopped during a write");
    // a reset while tck is stopped
    jtag.regacc_scan(1'b1, 1'b1, RESP_RW_BASE + 16'h18, 32'h3333_4444, result);
    idle_until_request();
    pulse_clk_reset(3);
    repeat (500) @(posedge clk);
    jtag.regacc_wait(result);
    expect_result(result, 1'b1, 1'b1, 32'h0, "write cut by a clk reset with tck stopped");
    jtag.idle(200);
    if (rw_regs[6] != 32'h0) fail("write replayed after a clk reset with tck stopped");
    reg_delay = 3;

    // a reset just before and just after the Update-DR of a write: the write
    // is performed once or reported lost, never replayed
    for (int variant = 0; variant < 2; variant++) begin
      bit [15:0] addr = RESP_RW_BASE + 16'h1C;
      bit [31:0] value = 32'h7777_8888 + variant;
      fork
        jtag.regacc_scan(1'b1, 1'b1, addr, value, result);
        begin
          while (jtag.state != (variant == 0 ? EXIT1_DR : RUN_TEST_IDLE)) @(posedge clk);
          pulse_clk_reset(2);
        end
      join
      jtag.regacc_wait(result);
      jtag.idle(200);
      if (result.lost) begin
        expect_result(result, 1'b1, 1'b1, 32'h0, "write lost to a clk reset");
        if (rw_regs[7] != 32'h0) fail("write reported lost but found in the register");
      end else begin
        expect_result(result, 1'b0, 1'b0, 32'h0, "write launched around a clk reset");
        if (rw_regs[7] != value) fail("write launched around a clk reset not performed");
      end
    end

    note("traffic after clk resets");
    // normal traffic afterwards
    jtag.regacc_access(1'b1, RESP_RW_BASE, 32'h0F0F_1234, result);
    expect_result(result, 1'b0, 1'b0, 32'h0, "write after clk reset");
    jtag.regacc_access(1'b0, RESP_RW_BASE, '0, result);
    expect_result(result, 1'b0, 1'b0, 32'h0F0F_1234, "read after clk reset");

    // the network recovers too
    jtag.load_ir(IR_NETWORK);
    jtag.idle(40);
    begin
      bit [N_CLUSTERS-1:0] sib_out;
      bit [N_CLUSTERS-1:0][SEG_LEN-1:0] segments;
      jtag.net_scan('0, 3'b001, '0, sib_out, segments);
      jtag.idle(40);
      jtag.net_scan(3'b001, 3'b001, {32'h0, 32'h0, enable_value[0]}, sib_out, segments);
      check_segment(0, segments[0], 1'b1);
    end
  endtask

  // TCK EDGES
  // Times of the rising tck edges, for placing a clk reset against them
  realtime tck_rises[$];

  always @(posedge pins.tck) tck_rises.push_back($realtime);

  // Time of the n-th rising tck edge strictly after a time, waiting for it if needed
  task automatic tck_rise_after(realtime after, int n, output realtime at);
    forever begin
      int seen = 0;
      foreach (tck_rises[i]) begin
        if (tck_rises[i] > after) begin
          seen++;
          if (seen == n) begin
            at = tck_rises[i];
            return;
          end
        end
      end
      @(posedge pins.tck);
      #0;
    end
  endtask

  // A read whose register port has answered is cut by a clk reset placed
  // 0 to 80 clk cycles after the acknowledge. A reset whose first edge comes
  // before the fourth rising tck edge after the acknowledge must give LOST, one
  // after the seventh the finished read. The bound checker judges every case
  // against the tck edge that took the answer.
  task automatic test_regacc_cut();
    regacc_result_t result;
    int lost_count = 0;
    int finished_count = 0;
    jtag.load_ir(IR_REGACC);
    for (int offset = 0; offset <= 80; offset += 4) begin
      bit [31:0] value = $urandom;
      realtime ack_at;
      realtime reset_at;
      realtime fourth;
      realtime seventh;
      string what;
      jtag.regacc_access(1'b1, RESP_RW_BASE + 16'h8, value, result);
      expect_result(result, 1'b0, 1'b0, 32'h0, "write before the cut");
      jtag.regacc_scan(1'b1, 1'b0, RESP_RW_BASE + 16'h8, '0, result);
      fork
        jtag.idle(40);
        begin
          do @(posedge clk); while (!reg_ack);
          ack_at = $realtime;
          repeat (offset) @(posedge clk);
          @(negedge clk);
          rst_n = 1'b0;
          @(posedge clk);
          reset_at = $realtime;
          @(negedge clk);
          @(negedge clk);
          rst_n = 1'b1;
        end
      join
      tck_rise_after(ack_at, 4, fourth);
      tck_rise_after(ack_at, 7, seventh);
      jtag.regacc_wait(result);
      what = $sformatf("read cut %0d clk cycles after its ack", offset + 1);
      if (reset_at < fourth) begin
        expect_result(result, 1'b1, 1'b1, 32'h0, what);
      end else if (reset_at > seventh) begin
        expect_result(result, 1'b0, 1'b0, value, what);
      end else if (result.lost) begin
        expect_result(result, 1'b1, 1'b1, 32'h0, what);
      end else begin
        expect_result(result, 1'b0, 1'b0, value, what);
      end
      if (result.lost) lost_count++;
      else finished_count++;
      jtag.idle(30);
    end
    note($sformatf("cut reads: %0d lost, %0d finished", lost_count, finished_count));
    if (lost_count == 0 || finished_count == 0) fail("the cuts did not reach both outcomes");
  endtask

  // MAIN
  initial begin
    string name;
    int seed;
    if (!$value$plusargs("test=%s", name)) name = "idcode";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    jtag  = new(pins);
    rst_n = 1'b0;
    // an edge on trst_n, because the flops start from random values
    #(CLK_HALF);
    pins.trst_n = 1'b1;
    #(CLK_HALF);
    pins.trst_n = 1'b0;
    repeat (8) @(posedge clk);
    rst_n = 1'b1;
    #(TCK_HALF);
    pins.trst_n = 1'b1;
    jtag.move(1'b0);

    case (name)
      "idcode":       test_idcode();
      "bypass":       test_bypass();
      "regacc":       test_regacc();
      "network":      test_network();
      "network_poll": test_network_poll();
      "regacc_cut":   test_regacc_cut();
      "trst":         test_trst();
      "clk_reset":    test_clk_reset();
      default:        fail($sformatf("unknown test %s", name));
    endcase

    jtag.idle(4);
    errors += jtag.errors;
    if (errors == 0) $display("TEST PASSED: %s", name);
    else $display("TEST FAILED: %s with %0d errors", name, errors);
    $finish;
  end

  initial begin
    #(2_000_000);
    $display("TEST FAILED: watchdog");
    $finish;
  end

endmodule
