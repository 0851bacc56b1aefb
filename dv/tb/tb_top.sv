module tb_top;
  import tj_pkg::*;
  import tb_cfg_pkg::*;

  // CLOCK AND CYCLE COUNT
  logic clk = 1'b0;
  always #5 clk = ~clk;
  always @(negedge clk) tb_sram_pkg::cycle++;

  tb_apb_if apb (clk);
  tb_sys_if sys (clk);

  // TOP-LEVEL WIRES
  logic [N_CLUSTERS-1:0][CMD_W-1:0]         cl_cmd;
  logic [N_CLUSTERS*N_MEMS-1:0][RESP_W-1:0] cl_resp;
  logic [N_CLUSTERS-1:0]                    cl_chain_en;
  logic [N_CLUSTERS-1:0]                    cl_chain_si;
  logic [N_CLUSTERS-1:0]                    cl_chain_so;
  logic                                     tdo;
  logic                                     tdo_en;
  logic                                     fuse_rd;
  logic [6:0]                               fuse_raddr;
  logic                                     fuse_pgm;
  logic [11:0]                              fuse_paddr;

  tj_top #(
      .N_CLUSTERS(N_CLUSTERS),
      .N_MEMS(N_MEMS),
      .TYPE_MAP(TYPE_MAP),
      .TYPE_RESET(TYPE_RESET),
      .HAS_TAP(0),
      .HAS_FUSE(0),
      .HAS_DIAG(0)
  ) dut (
      .clk(clk),
      .rst_n(sys.rst_n),
      .psel(apb.psel),
      .penable(apb.penable),
      .pwrite(apb.pwrite),
      .paddr(apb.paddr),
      .pwdata(apb.pwdata),
      .pstrb(apb.pstrb),
      .pprot(apb.pprot),
      .prdata(apb.prdata),
      .pready(apb.pready),
      .pslverr(apb.pslverr),
      .tck(1'b0),
      .trst_n(1'b0),
      .tms(1'b1),
      .tdi(1'b0),
      .tdo(tdo),
      .tdo_en(tdo_en),
      .fuse_rd(fuse_rd),
      .fuse_raddr(fuse_raddr),
      .fuse_rdata(32'h0),
      .fuse_pgm(fuse_pgm),
      .fuse_paddr(fuse_paddr),
      .repair_done(sys.repair_done),
      .irq(sys.irq),
      .cl_cmd(cl_cmd),
      .cl_resp(cl_resp),
      .cl_chain_en(cl_chain_en),
      .cl_chain_si(cl_chain_si),
      .cl_chain_so(cl_chain_so)
  );

  // NO APB TRANSFER IN RESET
  no_ready_in_reset: assert property (@(posedge clk) !sys.rst_n && $past(!sys.rst_n) |-> apb.pready !== 1'b1);

  // LEFT-OUT UNITS
  idle_outputs: assert property (@(posedge clk) sys.rst_n |-> !tdo && !tdo_en && !fuse_rd && !fuse_pgm);

  // CLUSTERS
  for (genvar c = 0; c < N_CLUSTERS; c++) begin : g_cluster
    logic [N_MEMS:0] chain;
    cmd_t            cmd_q;  // command of the previous cycle, in force on the memory ports now

    assign chain[0] = cl_chain_si[c];
    assign cl_chain_so[c] = chain[N_MEMS];
    always @(posedge clk) cmd_q <= cl_cmd[c];
    always @(posedge clk) tb_env_pkg::cmd_now[c] = cl_cmd[c];

    for (genvar m = 0; m < N_MEMS; m++) begin : g_mem
      localparam int NUMBER = c * MAX_MEMS + m;
      localparam type_entry_t ENTRY = TYPE_RESET[type_of(c, m)];
      localparam int ADDR_BITS = int'(ENTRY.addr_bits);
      localparam int WIDTH = int'(ENTRY.width);

      logic                                 mem_ce;
      logic                                 mem_we;
      logic [ADDR_BITS-1:0]                 mem_addr;
      logic [WIDTH-1:0]                     mem_wdata;
      logic [WIDTH-1:0]                     mem_rdata;
      logic [MAX_SPARE_ROWS-1:0]            rr_en;
      logic [MAX_SPARE_ROWS-1:0][ROW_W-1:0] rr_addr;
      logic [MAX_SPARE_COLS-1:0]            rc_en;
      logic [MAX_SPARE_COLS-1:0][BIT_W-1:0] rc_bit;
      logic [WIDTH-1:0]                     func_rdata;
      logic                                 in_group;

      tb_func_if func (clk);

      assign func.rdata = DATA_W'(func_rdata);
      always_comb begin
        in_group = 1'b0;
        for (int k = 0; k < LANES; k++)
          if (cmd_q.lane_valid[k] && cmd_q.lane_mem[k] == MEM_IDX_W'(m)) in_group = 1'b1;
      end

      tj_collar #(
          .ADDR_BITS(ADDR_BITS),
          .WIDTH(WIDTH),
          .COL_BITS(int'(ENTRY.col_bits)),
          .LATENCY(int'(ENTRY.latency)),
          .SPARE_ROWS(int'(ENTRY.spare_rows)),
          .SPARE_COLS(int'(ENTRY.spare_cols)),
          .MEM_INDEX(m)
      ) collar (
          .clk(clk),
          .rst_n(sys.rst_n),
          .cmd_i(cl_cmd[c]),
          .resp_o(cl_resp[c*N_MEMS+m]),
          .chain_en_i(cl_chain_en[c]),
          .chain_si_i(chain[m]),
          .chain_so_o(chain[m+1]),
          .repair_done_i(sys.repair_done),
          .func_ce_i(func.ce),
          .func_we_i(func.we),
          .func_addr_i(func.addr[ADDR_BITS-1:0]),
          .func_wdata_i(func.wdata[WIDTH-1:0]),
          .func_rdata_o(func_rdata),
          .func_busy_o(func.busy),
          .mem_ce_o(mem_ce),
          .mem_we_o(mem_we),
          .mem_addr_o(mem_addr),
          .mem_wdata_o(mem_wdata),
          .mem_rdata_i(mem_rdata),
          .mem_rr_en_o(rr_en),
          .mem_rr_addr_o(rr_addr),
          .mem_rc_en_o(rc_en),
          .mem_rc_bit_o(rc_bit)
      );

      tj_mem_model #(
          .NUMBER(NUMBER),
          .ADDR_BITS(ADDR_BITS),
          .WIDTH(WIDTH),
          .COL_BITS(int'(ENTRY.col_bits)),
          .COL_HIGH(ENTRY.col_high),
          .ROW_KEY(int'(ENTRY.row_key)),
          .LATENCY(int'(ENTRY.latency)),
          .SPARE_ROWS(int'(ENTRY.spare_rows)),
          .SPARE_COLS(int'(ENTRY.spare_cols))
      ) mem (
          .clk(clk),
          .ce(mem_ce),
          .we(mem_we),
          .addr(mem_addr),
          .wdata(mem_wdata),
          .rdata(mem_rdata),
          .rr_en(rr_en),
          .rr_addr(rr_addr),
          .rc_en(rc_en),
          .rc_bit(rc_bit),
          .in_group(in_group),
          .rmode(cmd_q.rmode)
      );

      initial tb_env_pkg::func_vifs[NUMBER] = func;

      // MEMORY PORT IDLE IN RESET
      idle_in_reset: assert property (@(posedge clk) !sys.rst_n && $past(!sys.rst_n) |-> mem_ce === 1'b0);
    end
  end

  // TEST
  initial begin
    tb_tests_pkg::tb_runner runner;
    runner = new(apb, sys);
    runner.run();
  end

endmodule
