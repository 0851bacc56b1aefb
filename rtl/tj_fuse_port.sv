// eFuse pins: word reads for the pass and the loader, and the timed program pulse.
module tj_fuse_port
  import tj_fuse_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
    input  logic               pass_busy_i,   // the pass owns the port, loader reads wait
    input  logic               armed_i,       // refusal checks passed, pulses allowed
    // reads of the pass
    input  logic               rd_req_i,      // one cycle, only with nothing in flight
    input  logic [        6:0] rd_addr_i,
    output logic               rd_ack_o,
    output logic [       31:0] rd_data_o,
    // loader reads
    input  logic               boot_req_i,
    input  logic [        6:0] boot_addr_i,
    output logic               boot_busy_o,
    output logic               boot_ack_o,
    output logic [       31:0] boot_data_o,
    // program pulse
    input  logic               pgm_req_i,     // one cycle, only with nothing in flight
    input  logic [       11:0] pgm_addr_i,
    input  logic [PULSE_W-1:0] pgm_width_i,   // at least 1
    output logic               pgm_done_o,    // one cycle, the cycle after the pulse ends
    // pins
    output logic               fuse_rd_o,
    output logic [        6:0] fuse_raddr_o,
    input  logic [       31:0] fuse_rdata_i,
    output logic               fuse_pgm_o,
    output logic [       11:0] fuse_paddr_o
);

  localparam int WAIT_W = $clog2(FUSE_READ_LATENCY + 1);

  logic               rd_q;
  logic [        6:0] raddr_q;
  logic               in_flight_q;
  logic               for_boot_q;
  logic [ WAIT_W-1:0] wait_q;
  logic               ack_q;
  logic               ack_boot_q;
  logic [       31:0] data_q;
  logic               pgm_q;
  logic [       11:0] paddr_q;
  logic [PULSE_W-1:0] left_q;
  logic               pgm_done_q;

  logic               port_free;
  logic               take_boot;
  logic               take_pass;

  // READ
  // A loader read is taken only while no pass runs, and a pass read only while
  // nothing is in flight, so one read is outstanding at a time.
  assign port_free = !in_flight_q && !rd_q && !pgm_q;
  assign take_boot = boot_req_i && port_free && !pass_busy_i;
  assign take_pass = rd_req_i && port_free && pass_busy_i;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_q        <= 1'b0;
      raddr_q     <= '0;
      in_flight_q <= 1'b0;
      for_boot_q  <= 1'b0;
      wait_q      <= '0;
      ack_q       <= 1'b0;
      ack_boot_q  <= 1'b0;
      data_q      <= '0;
    end else begin
      rd_q       <= take_boot || take_pass;
      ack_q      <= 1'b0;
      ack_boot_q <= 1'b0;

      if (take_boot || take_pass) begin
        raddr_q    <= take_boot ? boot_addr_i : rd_addr_i;
        for_boot_q <= take_boot;
      end

      if (rd_q) begin
        in_flight_q <= 1'b1;
        wait_q      <= WAIT_W'(FUSE_READ_LATENCY);
      end else if (in_flight_q) begin
        wait_q <= wait_q - 1'b1;
        if (wait_q == WAIT_W'(1)) begin
          in_flight_q <= 1'b0;
          data_q      <= fuse_rdata_i;
          ack_q       <= !for_boot_q;
          ack_boot_q  <= for_boot_q;
        end
      end
    end
  end

  assign rd_ack_o     = ack_q;
  assign rd_data_o    = data_q;
  assign boot_busy_o  = !rst_n || pass_busy_i || !port_free;
  assign boot_ack_o   = ack_boot_q;
  assign boot_data_o  = ack_boot_q ? data_q : '0;
  assign fuse_rd_o    = rd_q;
  assign fuse_raddr_o = raddr_q;

  // PROGRAM PULSE
  // The width is counted on clk alone, so nothing outside a clk reset can end a
  // pulse early.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pgm_q      <= 1'b0;
      paddr_q    <= '0;
      left_q     <= '0;
      pgm_done_q <= 1'b0;
    end else begin
      pgm_done_q <= 1'b0;
      if (pgm_req_i && port_free && pass_busy_i && armed_i) begin
        pgm_q   <= 1'b1;
        paddr_q <= pgm_addr_i;
        left_q  <= pgm_width_i;
      end else if (pgm_q) begin
        left_q <= left_q - 1'b1;
        if (left_q == PULSE_W'(1)) begin
          pgm_q      <= 1'b0;
          pgm_done_q <= 1'b1;
        end
      end
    end
  end

  assign pgm_done_o   = pgm_done_q;
  assign fuse_pgm_o   = pgm_q;
  assign fuse_paddr_o = paddr_q;

endmodule
