// Gate-level reset check of tj_top and its clusters started from unknown values.
`timescale 1ns / 1ps

module tb_reset_x #(
    parameter int N_CLUSTERS = 1,
    parameter int N_MEMS = 1,
    parameter int CMD_W = 1,
    parameter int RESP_W = 1,
    parameter int LINK_PIN_W = 1
);

  localparam real CLK_PERIOD = 2.5;
  localparam real TCK_PERIOD = 20.0;
  localparam int RESET_CYCLES = 8;
  localparam int RELEASE_CYCLES = 1000;
  localparam int CLUSTER_BASE = 16;  // port numbers of cluster c start at CLUSTER_BASE + 8 * c
  localparam int PORTS = CLUSTER_BASE + 8 * N_CLUSTERS;

  // CLOCKS
  logic clk = 1'b0;
  logic tck = 1'b0;
  logic tck_run = 1'b0;
  int   cycle = 0;

  always #(CLK_PERIOD / 2) clk = ~clk;
  always #(TCK_PERIOD / 2) if (tck_run) tck = ~tck;
  always @(posedge clk) cycle <= cycle + 1;

  // HUB
  logic                             rst_n = 1'b0;
  logic                             trst_n = 1'b1;
  logic [                     31:0] prdata;
  logic                             pready;
  logic                             pslverr;
  logic                             tdo;
  logic                             tdo_en;
  logic                             fuse_rd;
  logic [                      6:0] fuse_raddr;
  logic                             fuse_pgm;
  logic [                     11:0] fuse_paddr;
  logic                             repair_done;
  logic                             irq;
  logic [         N_CLUSTERS*2-1:0] link_dn_valid;
  logic [N_CLUSTERS*LINK_PIN_W-1:0] link_dn_data;
  logic [         N_CLUSTERS*2-1:0] link_up_valid;
  logic [N_CLUSTERS*LINK_PIN_W-1:0] link_up_data;

  // Inputs sit at their idle values and the fuse array reads blank.
  tj_top dut (
      .clk(clk),
      .rst_n(rst_n),
      .psel(1'b0),
      .penable(1'b0),
      .pwrite(1'b0),
      .paddr(16'h0),
      .pwdata(32'h0),
      .pstrb(4'h0),
      .pprot(3'h0),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .tck(tck),
      .trst_n(trst_n),
      .tms(1'b1),
      .tdi(1'b0),
      .tdo(tdo),
      .tdo_en(tdo_en),
      .fuse_rd(fuse_rd),
      .fuse_raddr(fuse_raddr),
      .fuse_rdata(32'h0),
      .fuse_pgm(fuse_pgm),
      .fuse_paddr(fuse_paddr),
      .repair_done(repair_done),
      .irq(irq),
      .link_dn_valid(link_dn_valid),
      .link_dn_data(link_dn_data),
      .link_up_valid(link_up_valid),
      .link_up_data(link_up_data)
  );

  // CLUSTERS
  // Links have no stages, and no collar answers.
  logic [N_CLUSTERS*CMD_W-1:0] cmd;
  logic [   N_CLUSTERS-1:0] chain_en;
  logic [   N_CLUSTERS-1:0] chain_si;
  logic [   N_CLUSTERS-1:0] cluster_repair_done;

  for (genvar c = 0; c < N_CLUSTERS; c++) begin : g_cluster
    tj_cluster cluster (
        .clk(clk),
        .rst_n(rst_n),
        .dn_valid_i(link_dn_valid[c*2+:2]),
        .dn_data_i(link_dn_data[c*LINK_PIN_W+:LINK_PIN_W]),
        .up_valid_o(link_up_valid[c*2+:2]),
        .up_data_o(link_up_data[c*LINK_PIN_W+:LINK_PIN_W]),
        .cmd_o(cmd[c*CMD_W+:CMD_W]),
        .resp_i({(N_MEMS * RESP_W) {1'b0}}),
        .chain_en_o(chain_en[c]),
        .chain_si_o(chain_si[c]),
        .chain_so_i(1'b0),
        .repair_done_o(cluster_repair_done[c])
    );
  end

  // OUTPUT CHECK
  // Each bit is reported once, at the first cycle it goes wrong.
  logic [255:0] x_seen        [PORTS];
  logic [255:0] set_seen      [PORTS];
  int           failures = 0;
  int           allowed_x = 0;

  task automatic sample (input int port, input string name, input int width, input logic [255:0] value,
                         input bit in_reset, input bit no_reset_value);
    for (int i = 0; i < width; i++) begin
      if (value[i] !== 1'b0 && value[i] !== 1'b1) begin
        if (!x_seen[port][i]) begin
          x_seen[port][i] = 1'b1;
          if (no_reset_value) begin
            allowed_x++;
          end else begin
            failures++;
            $display("X   %s[%0d] at cycle %0d, %s", name, i, cycle, in_reset ? "in reset" : "after reset");
          end
        end
      end else if (in_reset && !no_reset_value && value[i] === 1'b1 && !set_seen[port][i]) begin
        set_seen[port][i] = 1'b1;
        failures++;
        $display("1   %s[%0d] at cycle %0d in reset, where the reset value is 0", name, i, cycle);
      end
    end
  endtask

  task automatic sample_all(input bit in_reset);
    sample (0, "tj_top.prdata", 32, prdata, in_reset, 0);
    sample (1, "tj_top.pready", 1, pready, in_reset, 0);
    sample (2, "tj_top.pslverr", 1, pslverr, in_reset, 0);
    sample (3, "tj_top.tdo", 1, tdo, in_reset, 0);
    sample (4, "tj_top.tdo_en", 1, tdo_en, in_reset, 0);
    sample (5, "tj_top.fuse_rd", 1, fuse_rd, in_reset, 0);
    sample (6, "tj_top.fuse_raddr", 7, fuse_raddr, in_reset, 0);
    sample (7, "tj_top.fuse_pgm", 1, fuse_pgm, in_reset, 0);
    sample (8, "tj_top.fuse_paddr", 12, fuse_paddr, in_reset, 0);
    sample (9, "tj_top.repair_done", 1, repair_done, in_reset, 0);
    sample (10, "tj_top.irq", 1, irq, in_reset, 0);
    sample (11, "tj_top.link_dn_valid", N_CLUSTERS * 2, link_dn_valid, in_reset, 0);
    sample (12, "tj_top.link_dn_data", N_CLUSTERS * LINK_PIN_W, link_dn_data, in_reset, 1);
    for (int c = 0; c < N_CLUSTERS; c++) begin
      string name = $sformatf("tj_cluster %0d", c);
      int    port = CLUSTER_BASE + 8 * c;
      sample (port, {name, ".up_valid_o"}, 2, link_up_valid[c*2+:2], in_reset, 0);
      sample (port + 1, {name, ".up_data_o"}, LINK_PIN_W, link_up_data[c*LINK_PIN_W+:LINK_PIN_W], in_reset, 0);
      sample (port + 2, {name, ".cmd_o"}, CMD_W, cmd[c*CMD_W+:CMD_W], in_reset, 0);
      sample (port + 3, {name, ".chain_en_o"}, 1, chain_en[c], in_reset, 0);
      sample (port + 4, {name, ".chain_si_o"}, 1, chain_si[c], in_reset, 0);
      sample (port + 5, {name, ".repair_done_o"}, 1, cluster_repair_done[c], in_reset, 0);
    end
  endtask

  // RESET SEQUENCE
  initial begin
    for (int p = 0; p < PORTS; p++) begin
      x_seen[p]   = '0;
      set_seen[p] = '0;
    end

    // TAP reset with tck stopped
    #1 trst_n = 1'b0;
    #1;
    sample (3, "tj_top.tdo", 1, tdo, 1, 0);
    sample (4, "tj_top.tdo_en", 1, tdo_en, 1, 0);
    tck_run = 1'b1;

    // every cycle of the clk reset from its first edge
    @(posedge clk);
    repeat (RESET_CYCLES) begin
      @(negedge clk);
      sample_all(1);
    end

    rst_n  = 1'b1;
    trst_n = 1'b1;
    repeat (RELEASE_CYCLES) begin
      @(negedge clk);
      sample_all(0);
    end

    $display("%0d cycles in reset, %0d after, %0d failing bits, %0d data bits without a reset value left X",
             RESET_CYCLES, RELEASE_CYCLES, failures, allowed_x);
    if (failures == 0) $display("NETLIST X CHECK PASSED");
    else $display("NETLIST X CHECK FAILED");
    $finish;
  end

endmodule
