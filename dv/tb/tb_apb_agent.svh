// REGISTER MAP
localparam bit [15:0] REG_ID = 16'h0000;
localparam bit [15:0] REG_BUILD = 16'h0004;
localparam bit [15:0] REG_CTRL = 16'h0008;
localparam bit [15:0] REG_STATUS = 16'h000C;
localparam bit [15:0] REG_ERROR = 16'h0010;
localparam bit [15:0] REG_IRQ_EN = 16'h0014;
localparam bit [15:0] REG_IRQ_STATUS = 16'h0018;
localparam bit [15:0] REG_BUDGET = 16'h001C;
localparam bit [15:0] REG_POWER = 16'h0020;
localparam bit [15:0] REG_CYCLES = 16'h0024;
localparam bit [15:0] REG_SEC_SPARE = 16'h0028;
localparam bit [15:0] REG_SEC_ARRAY = 16'h002C;
localparam bit [15:0] REG_SEC_VERIFY = 16'h0030;
localparam bit [15:0] REG_POLICY = 16'h0034;
localparam bit [15:0] REG_LINK_READY = 16'h0038;
localparam bit [15:0] REG_LINK_FAULT = 16'h003C;
localparam bit [15:0] REG_LINK_STATUS = 16'h0280;
localparam bit [15:0] REG_BG_TILE = 16'h0040;
localparam bit [15:0] REG_BG_FLAGS = 16'h0060;
localparam bit [15:0] REG_ELEM = 16'h0080;
localparam bit [15:0] REG_TYPE_GEOM = 16'h0100;
localparam bit [15:0] REG_TYPE_AUX = 16'h0104;
localparam bit [15:0] REG_ENABLE = 16'h0200;
localparam bit [15:0] REG_CHAIN_CTRL = 16'h0300;
localparam bit [15:0] REG_CHAIN_DATA = 16'h0304;
localparam bit [15:0] REG_RESULT = 16'h1000;

localparam bit [31:0] CTRL_START = 32'h1;
localparam bit [31:0] CTRL_ABORT = 32'h2;
localparam bit [31:0] CTRL_RELEASE = 32'h4;
localparam bit [31:0] CTRL_SPARE = 32'h100;
localparam bit [31:0] CTRL_ARRAY = 32'h200;
localparam bit [31:0] CTRL_REPAIR = 32'h400;
localparam bit [31:0] CTRL_VERIFY = 32'h800;
localparam bit [31:0] CTRL_ALL = CTRL_SPARE | CTRL_ARRAY | CTRL_REPAIR | CTRL_VERIFY;

localparam int STATUS_BUSY = 0;
localparam int STATUS_DONE = 1;
localparam int STATUS_ERROR = 2;
localparam int STATUS_REPAIR_DONE = 3;
localparam int STATUS_BOOT_BUSY = 4;
localparam int STATUS_FUSE_BUSY = 5;

function automatic bit [15:0] result_addr(int cluster, int mem);
  return REG_RESULT + 16'(4 * (32 * cluster + mem));
endfunction

// APB MASTER
// Transfers are driven with nonblocking assignments after a rising edge and sampled through the
// clocking block, so the slave sees each change at the next edge.
class tb_apb_agent;
  virtual tb_apb_if vif;
  int max_gap = 2;  // idle cycles between transfers, drawn per transfer
  int max_wait = 5000;  // cycles before a missing PREADY counts as a hang
  int unexpected;
  string first_problem;
  longint unsigned transfers;
  int max_seen_wait;
  int last_wait;  // wait states of the last transfer
  semaphore bus = new(1);  // tests may poll from a second thread
  bit [31:0] gap_state = 32'h1;

  function new(virtual tb_apb_if vif);
    this.vif = vif;
  endfunction

  task access(bit write, bit [15:0] addr, bit [31:0] wdata, output bit [31:0] rdata, output bit slverr,
              input bit [3:0] strb = 4'hF);
    bus.get();
    @(vif.cb);
    repeat (next_gap()) @(vif.cb);
    transfer(write, addr, wdata, strb, rdata, slverr);
    bus.put();
  endtask

  // Write placed so that it completes in cycle at when the register takes two wait states. An at
  // already out of reach gives the earliest completion. No gap is drawn.
  task write_at(bit [15:0] addr, bit [31:0] data, longint unsigned at, output bit slverr);
    bit [31:0] rdata;
    bus.get();
    @(vif.cb);
    while (tb_sram_pkg::cycle + 4 < at) @(vif.cb);
    transfer(1, addr, data, 4'hF, rdata, slverr);
    bus.put();
  endtask

  // One transfer from its setup phase, which starts at the calling edge; the caller holds the bus.
  task transfer(bit write, bit [15:0] addr, bit [31:0] wdata, bit [3:0] strb, output bit [31:0] rdata,
                output bit slverr);
    int waits;
    vif.psel <= 1'b1;
    vif.penable <= 1'b0;
    vif.pwrite <= write;
    vif.paddr <= addr;
    vif.pwdata <= write ? wdata : gap_state;
    vif.pstrb <= write ? strb : 4'h0;
    vif.pprot <= 3'b000;
    @(vif.cb);
    vif.penable <= 1'b1;
    waits = 0;
    do begin
      @(vif.cb);
      waits++;
      if (waits > max_wait) begin
        problem($sformatf("no PREADY for %0d cycles at 0x%04h", max_wait, addr));
        break;
      end
    end while (vif.cb.pready !== 1'b1);
    last_wait = waits - 1;
    if (last_wait > max_seen_wait) max_seen_wait = last_wait;
    rdata = vif.cb.prdata;
    slverr = vif.cb.pslverr;
    vif.psel <= 1'b0;
    vif.penable <= 1'b0;
    transfers++;
  endtask

  // Gaps come from the agent's own generator, so the test thread's random sequence, and with it
  // every fault map drawn from a chip seed, does not depend on how long the design takes.
  function int next_gap();
    gap_state = gap_state * 32'd1103515245 + 32'd12345;
    return int'(gap_state[23:16]) % (max_gap + 1);
  endfunction

  function void problem(string text);
    if (unexpected == 0) first_problem = text;
    unexpected++;
    $display("[%0d] APB: %s", tb_sram_pkg::cycle, text);
  endfunction

  // Write expecting PSLVERR exactly as given.
  task write(bit [15:0] addr, bit [31:0] data, bit expect_error = 0, bit [3:0] strb = 4'hF);
    bit [31:0] rdata;
    bit slverr;
    access(1, addr, data, rdata, slverr, strb);
    if (slverr !== expect_error)
      problem($sformatf("write 0x%04h = 0x%08h: PSLVERR %0d, expected %0d", addr, data, slverr, expect_error));
  endtask

  task read(bit [15:0] addr, output bit [31:0] data, input bit expect_error = 0);
    bit slverr;
    access(0, addr, 32'h0, data, slverr);
    if (slverr !== expect_error)
      problem($sformatf("read 0x%04h: PSLVERR %0d, expected %0d", addr, slverr, expect_error));
  endtask

  // Write and return the PSLVERR seen, without judging it.
  task write_status(bit [15:0] addr, bit [31:0] data, output bit slverr);
    bit [31:0] rdata;
    access(1, addr, data, rdata, slverr);
  endtask
endclass
