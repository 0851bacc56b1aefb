module tb_fuse_model (
    input  logic        clk,
    input  logic        rd,
    input  logic [ 6:0] raddr,
    output logic [31:0] rdata,
    input  logic        pgm,
    input  logic [11:0] paddr
);
  import tb_fuse_pkg::*;

  int              edges;
  bit              armed;  // the DUT has seen a reset edge, so its outputs are defined
  int              countdown;  // edges until the read data is driven
  logic [6:0]      read_addr;
  logic [31:0]     noise = 32'h1;
  int              length;
  logic [11:0]     pulse_addr;
  bit              stable;
  longint unsigned pulse_start;

  initial rdata = '0;

  // The strobes hold random values until the first reset edge, so the checks start after it.
  always @(posedge clk) begin
    if (edges < 2) edges++;
    armed <= edges >= 1;
  end

  // READ PORT
  // A strobe sampled at edge S is answered at edge S+3, so the data is on rdata in the fourth
  // cycle after the strobe and gone one cycle later.
  always @(posedge clk) begin
    noise = noise * 32'd1664525 + 32'd1013904223;
    if (countdown == 1) rdata <= word(int'(read_addr));
    else rdata <= garble ? noise : 32'h0;
    if (!armed) begin
      countdown <= 0;
    end else if (rd === 1'b1) begin
      if (countdown > 0) protocol_error($sformatf("read of word %0d while a read is outstanding", raddr));
      if (pgm === 1'b1 || pulse_active) protocol_error($sformatf("read of word %0d during a program pulse", raddr));
      read_addr <= raddr;
      reads.push_back('{cycle: tb_sram_pkg::cycle, addr: int'(raddr)});
    end else if (rd !== 1'b0) begin
      protocol_error("rd unknown");
    end
    if (armed && rd === 1'b1) countdown <= READ_LATENCY - 1;
    else if (armed && countdown > 0) countdown <= countdown - 1;
  end

  // PROGRAM PORT
  // The bit is blown when the pulse ends, unless it is marked as refusing.
  always @(posedge clk) begin
    if (!armed) begin
      pulse_active = 1'b0;
    end else if (pgm === 1'b1) begin
      if (!pulse_active) begin
        if (countdown > 0) protocol_error($sformatf("program pulse on bit %0d while a read is outstanding", paddr));
        pulse_active = 1'b1;
        pulse_start = tb_sram_pkg::cycle;
        pulse_addr = paddr;
        stable = 1'b1;
        length = 1;
      end else begin
        length++;
        if (paddr !== pulse_addr) stable = 1'b0;
      end
    end else if (pulse_active) begin
      pulse_t pulse;
      pulse.start = pulse_start;
      pulse.length = length;
      pulse.addr = int'(pulse_addr);
      pulse.stable = stable;
      pulse.refused = refuse[pulse_addr];
      pulse.was_set = contents[pulse_addr];
      pulses.push_back(pulse);
      if (!stable) protocol_error($sformatf("fuse_paddr moved during the pulse on bit %0d", pulse_addr));
      if (check_width && length != pulse_width)
        protocol_error($sformatf("pulse on bit %0d lasted %0d cycles, programmed width %0d", pulse_addr, length,
                                 pulse_width));
      if (stable && !refuse[pulse_addr]) contents[pulse_addr] = 1'b1;
      pulse_active = 1'b0;
    end
    if (armed && pgm !== 1'b1 && pgm !== 1'b0) protocol_error("pgm unknown");
  end

  // PROTOCOL
  one_read_outstanding: assert property (@(posedge clk) disable iff (!armed) rd |=> !rd ##1 !rd ##1 !rd);
  address_stable: assert property (@(posedge clk) disable iff (!armed) pgm && $past(pgm) |-> $stable(paddr));
  no_read_in_pulse: assert property (@(posedge clk) disable iff (!armed) pgm |-> !rd);

endmodule
