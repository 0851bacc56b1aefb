// Unit testbench of tj_diag against a queue model of the log and its registers.
module tb_diag;
  import tj_pkg::*;

  localparam int N_CLUSTERS = 3;
  localparam int ENTRIES = 512;

  // SPECIFICATION VALUES
  localparam bit [15:0] DIAG_CTRL = 16'h0500;
  localparam bit [15:0] DIAG_COUNT = 16'h0504;
  localparam bit [15:0] DIAG_OVERFLOW = 16'h0508;
  localparam bit [15:0] DIAG_INDEX = 16'h050C;
  localparam bit [15:0] DIAG_DATA = 16'h0510;
  localparam bit [15:0] DIAG_COLLIDE = 16'h0528;

  typedef struct {
    bit [9:0]   mem;    // {cluster, index}
    bit [1:0]   phase;
    bit [12:0]  addr;
    bit [143:0] vec;
  } word_t;

  logic clk;
  logic rst_n;
  logic [N_CLUSTERS-1:0] valid;
  logic [N_CLUSTERS-1:0][MEM_IDX_W-1:0] mem;
  section_e [N_CLUSTERS-1:0] phase;
  logic [N_CLUSTERS-1:0][ADDR_W-1:0] addr;
  logic [N_CLUSTERS-1:0][DATA_W-1:0] vec;

  tj_regacc_if regs ();

  tj_diag #(
      .N_CLUSTERS(N_CLUSTERS)
  ) u_diag (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid_i(valid),
      .mem_i  (mem),
      .phase_i(phase),
      .addr_i (addr),
      .vec_i  (vec),
      .regs   (regs)
  );

  int errors = 0;

  function automatic void fail(string text);
    $display("ERROR %0t: %s", $time, text);
    errors++;
  endfunction

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // MODEL
  word_t stored[$];
  longint unsigned overflow = 0;
  longint unsigned collide = 0;

  // WORD SOURCE
  // Drives one cycle of words from a falling edge: bit c of senders sends
  // from cluster c.
  task automatic send(bit [N_CLUSTERS-1:0] senders);
    bit first = 1'b1;
    for (int c = 0; c < N_CLUSTERS; c++) begin
      valid[c] = senders[c];
      mem[c]   = MEM_IDX_W'($urandom);
      phase[c] = section_e'($urandom_range(2));
      addr[c]  = ADDR_W'($urandom);
      for (int k = 0; k < DATA_W / 32 + 1; k++) vec[c][k*32+:32] = $urandom;
      if (senders[c]) begin
        if (!first) begin
          collide++;
        end else if (stored.size() < ENTRIES) begin
          word_t w;
          w.mem   = {5'(c), mem[c]};
          w.phase = phase[c];
          w.addr  = addr[c];
          w.vec   = vec[c];
          stored.push_back(w);
        end else begin
          overflow++;
        end
        first = 1'b0;
      end
    end
    @(negedge clk);
    valid = '0;
  endtask

  // REGISTER REQUESTER
  task automatic access (bit write, bit [15:0] address, bit [31:0] wdata, output bit [31:0] rdata, output bit error);
    regs.req   <= 1'b1;
    regs.write <= write;
    regs.addr  <= address;
    regs.wdata <= wdata;
    do @(posedge clk); while (!regs.ack);
    rdata = regs.rdata;
    error = regs.error;
    regs.req <= 1'b0;
    @(posedge clk);
  endtask

  task automatic read_expect(bit [15:0] address, bit [31:0] value, string what);
    bit [31:0] rdata;
    bit error;
    access (1'b0, address, '0, rdata, error);
    if (error || rdata != value) fail($sformatf("%s: read %h error %b, expected %h", what, rdata, error, value));
  endtask

  task automatic check_entry(int index);
    bit [31:0] rdata;
    bit error;
    bit [159:0] padded;
    word_t w = stored[index];
    access (1'b1, DIAG_INDEX, 32'(index), rdata, error);
    if (error) fail("DIAG_INDEX write refused");
    read_expect(DIAG_DATA, {3'b0, w.addr, 4'b0, w.phase, w.mem}, $sformatf("entry %0d word 0", index));
    padded = {16'h0, w.vec};
    for (int k = 1; k < 6; k++) begin
      read_expect(DIAG_DATA + 16'(4 * k), padded[32*(k-1)+:32], $sformatf("entry %0d word %0d", index, k));
    end
  endtask

  task automatic check_counts(string what);
    read_expect(DIAG_COUNT, 32'(stored.size()), {what, " count"});
    read_expect(DIAG_OVERFLOW, 32'(overflow), {what, " overflow"});
    read_expect(DIAG_COLLIDE, 32'(collide), {what, " collisions"});
  endtask

  task automatic clear();
    bit [31:0] rdata;
    bit error;
    access (1'b1, DIAG_CTRL, 32'h1, rdata, error);
    if (error) fail("DIAG_CTRL write refused");
    stored.delete();
    overflow = 0;
    collide  = 0;
  endtask

  // TESTS
  // Fills past 512 words at one per cycle with gaps, then reads every entry.
  task automatic test_fill();
    for (int n = 0; n < 600; n++) begin
      send(1 << $urandom_range(N_CLUSTERS - 1));
      if ($urandom_range(3) == 0) repeat ($urandom_range(3)) @(negedge clk);
    end
    repeat (4) @(posedge clk);
    check_counts("full log");
    for (int i = 0; i < ENTRIES; i += 1 + 7 * int'(i > 8 && i < 500)) check_entry(i);
  endtask

  // Reads stored entries while words arrive on every cycle.
  task automatic test_read_busy();
    fork
      for (int n = 0; n < 400; n++) send(3'b001);
      begin
        repeat (40) @(posedge clk);
        for (int i = 0; i < 30; i++) check_entry(i);
      end
    join
    repeat (4) @(posedge clk);
    check_counts("busy reads");
  endtask

  // Words of several clusters in one cycle, then a clear and a refill.
  task automatic test_collide();
    bit [31:0] rdata;
    bit error;
    for (int n = 0; n < 200; n++) send(N_CLUSTERS'($urandom));
    repeat (4) @(posedge clk);
    check_counts("collisions");
    for (int i = 0; i < stored.size(); i += 5) check_entry(i);

    clear();
    check_counts("after clear");
    @(negedge clk);
    for (int n = 0; n < 20; n++) send(3'b100);
    repeat (4) @(posedge clk);
    check_counts("refill");
    for (int i = 0; i < 20; i++) check_entry(i);
    access (1'b1, DIAG_INDEX, 32'd100, rdata, error);
    read_expect(DIAG_DATA, 32'h0, "entry past the count");

    // refused accesses
    access (1'b1, DIAG_COUNT, 32'h1, rdata, error);
    if (!error) fail("write to DIAG_COUNT not refused");
    access (1'b0, 16'h05F0, '0, rdata, error);
    if (!error) fail("read of an unmapped diagnosis address not refused");
    read_expect(DIAG_CTRL, 32'h0, "DIAG_CTRL");
  endtask

  // MAIN
  initial begin
    string name;
    int seed;
    if (!$value$plusargs("test=%s", name)) name = "fill";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    valid      = '0;
    regs.req   = 1'b0;
    regs.write = 1'b0;
    regs.addr  = '0;
    regs.wdata = '0;
    rst_n      = 1'b0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    case (name)
      "fill":      test_fill();
      "read_busy": test_read_busy();
      "collide":   test_collide();
      default:     fail($sformatf("unknown test %s", name));
    endcase
    if (errors == 0) $display("TEST PASSED: %s", name);
    else $display("TEST FAILED: %s with %0d errors", name, errors);
    $finish;
  end

  initial begin
    #1_000_000;
    $display("TEST FAILED: watchdog");
    $finish;
  end

endmodule
