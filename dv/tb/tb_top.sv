module tb_top;
  import tj_pkg::*;
  import tb_cfg_pkg::*;

  localparam int LINK_VALID_W = 2;
  localparam int LINK_BUS_W = LINK_W + 1;  // beat and chain bit
  localparam int CHAIN_EXTRA_MAX = 66;  // one segment of the largest geometry

  // CLOCK AND CYCLE COUNT
  logic clk = 1'b0;
  always #5 clk = ~clk;
  always @(negedge clk) tb_sram_pkg::cycle++;

  tb_apb_if apb (clk);
  tb_sys_if sys (clk);
  tb_reset_if resets (clk);
  tb_link_if links (clk);
  tb_jtag_if jtag ();

  // BLOCK RESETS
  logic                  hub_rst_n;
  logic [N_CLUSTERS-1:0] cluster_rst_n;
  logic [N_CLUSTERS-1:0] down_pipe_rst_n;
  logic [N_CLUSTERS-1:0] up_pipe_rst_n;

  assign hub_rst_n = sys.rst_n & resets.hub_rst_n;

  // HUB
  logic [N_CLUSTERS-1:0][LINK_VALID_W-1:0] link_dn_valid;
  logic [N_CLUSTERS-1:0][  LINK_BUS_W-1:0] link_dn_data;
  logic [N_CLUSTERS-1:0][LINK_VALID_W-1:0] link_up_valid;
  logic [N_CLUSTERS-1:0][  LINK_BUS_W-1:0] link_up_data;
  cmd_t [N_CLUSTERS-1:0]                   cluster_cmd;
  logic                                    fuse_rd;
  logic [6:0]                              fuse_raddr;
  logic [31:0]                             fuse_rdata;
  logic                                    fuse_pgm;
  logic [11:0]                             fuse_paddr;

  // A netlist was synthesized with these parameters and takes none.
`ifdef TB_NETLIST
  tj_top dut (
`else
  tj_top #(
      .N_CLUSTERS(N_CLUSTERS),
      .N_MEMS(N_MEMS),
      .TYPE_MAP(TYPE_MAP),
      .TYPE_RESET(TYPE_RESET),
      .HAS_TAP(HAS_OPTIONS),
      .HAS_FUSE(HAS_OPTIONS),
      .HAS_DIAG(HAS_OPTIONS)
  ) dut (
`endif
      .clk(clk),
      .rst_n(hub_rst_n),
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
      .tck(jtag.tck),
      .trst_n(jtag.trst_n),
      .tms(jtag.tms),
      .tdi(jtag.tdi),
      .tdo(jtag.tdo),
      .tdo_en(jtag.tdo_en),
      .fuse_rd(fuse_rd),
      .fuse_raddr(fuse_raddr),
      .fuse_rdata(fuse_rdata),
      .fuse_pgm(fuse_pgm),
      .fuse_paddr(fuse_paddr),
      .repair_done(sys.repair_done),
      .irq(sys.irq),
      .link_dn_valid(link_dn_valid),
      .link_dn_data(link_dn_data),
      .link_up_valid(link_up_valid),
      .link_up_data(link_up_data)
  );

  // EFUSE
`ifdef TB_BUILD_FULL
  tb_fuse_model fuse (
      .clk(clk),
      .rd(fuse_rd),
      .raddr(fuse_raddr),
      .rdata(fuse_rdata),
      .pgm(fuse_pgm),
      .paddr(fuse_paddr)
  );
`else
  assign fuse_rdata = '0;

  // LEFT-OUT UNITS
  idle_outputs : assert property (@(posedge clk) hub_rst_n |-> !jtag.tdo && !jtag.tdo_en && !fuse_rd && !fuse_pgm);
`endif

  // NO APB TRANSFER IN RESET
  no_ready_in_reset : assert property (@(posedge clk) !hub_rst_n && $past(!hub_rst_n) |-> apb.pready !== 1'b1);

  // REAL POWER
  tb_power_check power_check (
      .clk(clk),
      .rst_n(hub_rst_n),
      .psel(apb.psel),
      .penable(apb.penable),
      .pwrite(apb.pwrite),
      .paddr(apb.paddr),
      .pwdata(apb.pwdata),
      .pstrb(apb.pstrb),
      .pready(apb.pready),
      .pslverr(apb.pslverr),
      .cluster_rst_n(cluster_rst_n),
      .cmd(cluster_cmd)
  );

  // HUB LINK STATE
  always @(posedge clk) begin
    if (!hub_rst_n) tb_link_pkg::hub_reset(N_CLUSTERS);
    else
      for (int c = 0; c < N_CLUSTERS; c++) begin
        if (link_dn_valid[c][0]) tb_link_pkg::hub_sent(c, tb_sram_pkg::cycle, link_dn_data[c][LINK_W-1:0]);
        if (link_up_valid[c][0]) begin
          tb_link_pkg::hub_received(c, tb_sram_pkg::cycle, link_up_data[c][LINK_W-1:0]);
          tb_link_pkg::log_beat(1, c, tb_sram_pkg::cycle, link_up_data[c][LINK_W-1:0]);
        end
      end
  end

  // CLUSTERS
  for (genvar c = 0; c < N_CLUSTERS; c++) begin : g_cluster
    logic [LINK_STAGES_MAX:0][LINK_VALID_W-1:0] down_valid_at;  // output of the pipe of each stage count
    logic [LINK_STAGES_MAX:0][  LINK_BUS_W-1:0] down_data_at;
    logic [LINK_STAGES_MAX:0][LINK_VALID_W-1:0] up_valid_at;
    logic [LINK_STAGES_MAX:0][  LINK_BUS_W-1:0] up_data_at;
    logic [LINK_VALID_W-1:0]                    down_valid;
    logic [  LINK_BUS_W-1:0]                    down_data;
    logic [LINK_VALID_W-1:0]                    cluster_up_valid;
    logic [  LINK_BUS_W-1:0]                    cluster_up_data;
    logic [LINK_VALID_W-1:0]                    hub_up_valid;
    logic [  LINK_BUS_W-1:0]                    hub_up_data;
    logic [N_MEMS-1:0][RESP_W-1:0]              resp;
    logic                                       chain_en;
    logic [N_MEMS:0]                            chain;
    logic [N_MEMS-1:0]                          collar_so;
    logic [CHAIN_EXTRA_MAX-1:0]                 extra_q;  // newest bit in [0]
    logic                                       repair_done;
    cmd_t                                       cmd_q;  // command of the previous cycle, in force on the memory ports now

    assign cluster_rst_n[c] = sys.rst_n & resets.cluster_rst_n[c];
    assign down_pipe_rst_n[c] = sys.rst_n & resets.down_pipe_rst_n[c];
    assign up_pipe_rst_n[c] = sys.rst_n & resets.up_pipe_rst_n[c];

    // LINK PIPES
    // One pipe per stage count and direction, so one build serves every count.
    for (genvar s = 0; s <= LINK_STAGES_MAX; s++) begin : g_stages
      tj_link_pipe #(
          .STAGES (s),
          .VALID_W(LINK_VALID_W),
          .DATA_W (LINK_BUS_W)
      ) down_pipe (
          .clk(clk),
          .rst_n(down_pipe_rst_n[c]),
          .valid_i(link_dn_valid[c]),
          .data_i(link_dn_data[c]),
          .valid_o(down_valid_at[s]),
          .data_o(down_data_at[s])
      );

      tj_link_pipe #(
          .STAGES (s),
          .VALID_W(LINK_VALID_W),
          .DATA_W (LINK_BUS_W)
      ) up_pipe (
          .clk(clk),
          .rst_n(up_pipe_rst_n[c]),
          .valid_i(cluster_up_valid),
          .data_i(cluster_up_data),
          .valid_o(up_valid_at[s]),
          .data_o(up_data_at[s])
      );
    end

    // DELIVERY HOOKS
    always_comb begin
      down_valid = down_valid_at[links.stages_down[c]];
      down_data = down_data_at[links.stages_down[c]];
      if (links.down_drop[c]) down_valid[0] = 1'b0;
      if (links.down_shift_drop[c]) down_valid[1] = 1'b0;
      if (links.down_inject[c]) begin
        down_valid[0] = 1'b1;
        down_data[LINK_W-1:0] = links.down_beat[c];
      end
    end

    always_comb begin
      hub_up_valid = up_valid_at[links.stages_up[c]];
      hub_up_data = up_data_at[links.stages_up[c]];
      if (links.up_drop[c]) hub_up_valid[0] = 1'b0;
      if (links.up_bit_drop[c]) hub_up_valid[1] = 1'b0;
      if (links.up_inject[c]) begin
        hub_up_valid[0] = 1'b1;
        hub_up_data[LINK_W-1:0] = links.up_beat[c];
      end
    end

    assign link_up_valid[c] = hub_up_valid;
    assign link_up_data[c] = hub_up_data;

    always @(posedge clk) if (cluster_rst_n[c] && down_valid[0]) tb_link_pkg::log_beat(0, c, tb_sram_pkg::cycle, down_data[LINK_W-1:0]);
    always @(posedge clk) if (cluster_rst_n[c] && down_valid[1]) tb_link_pkg::log_shift(c, tb_sram_pkg::cycle);

    // CLUSTER CONTROLLER
    // The full-size bench links one prebuilt cluster model into every position, because inline
    // clusters make Verilator copy the cluster's code 32 times.
`ifdef TB_CLUSTER_LIB
    if (N_MEMS != `TB_CLUSTER_LIB_MEMS) begin : g_bad_lib
      $error("cluster library holds %0d memories, the bench needs %0d", `TB_CLUSTER_LIB_MEMS, N_MEMS);
    end

    tj_cluster_lib cluster (
`elsif TB_NETLIST
    tj_cluster cluster (
`else
    tj_cluster #(
        .N_MEMS(N_MEMS)
    ) cluster (
`endif
        .clk(clk),
        .rst_n(cluster_rst_n[c]),
        .dn_valid_i(down_valid),
        .dn_data_i(down_data),
        .up_valid_o(cluster_up_valid),
        .up_data_o(cluster_up_data),
        .cmd_o(cluster_cmd[c]),
        .resp_i(resp),
        .chain_en_o(chain_en),
        .chain_si_o(chain[0]),
        .chain_so_i(chain[N_MEMS]),
        .repair_done_o(repair_done)
    );

    // CHAIN FAULTS
    // One fault at a time, at the output or the shift enable of collar chain_at. The extra flops
    // stand for shadow flops that the type table does not count, so they reset and clear as a
    // collar's do.
    always @(posedge clk)
      if (!cluster_rst_n[c] || links.chain_extra[c] == 0 || cmd_q.mg_op == MG_CLEAR_SHADOW) extra_q <= '0;
      else if (chain_en) extra_q <= {extra_q[CHAIN_EXTRA_MAX-2:0], collar_so[links.chain_at[c]]};

    for (genvar m = 0; m < N_MEMS; m++) begin : g_chain
      always_comb begin
        chain[m+1] = collar_so[m];
        if (links.chain_at[c] == m) begin
          if (links.chain_stuck_on[c]) chain[m+1] = links.chain_stuck[c];
          else if (links.chain_bypass[c]) chain[m+1] = m == 0 ? chain[0] : collar_so[m-1];
          else if (links.chain_extra[c] != 0) chain[m+1] = extra_q[links.chain_extra[c]-1];
        end
      end
    end

    // CHAIN SHIFT SPACING
    hub_shift_spacing : assert property (@(posedge clk) disable iff (!hub_rst_n) link_dn_valid[c][1] |=> !link_dn_valid[c][1]);
    cluster_shift_spacing : assert property (@(posedge clk) disable iff (!cluster_rst_n[c]) chain_en |=> !chain_en);

    always @(posedge clk) cmd_q <= cluster_cmd[c];
    always @(posedge clk) tb_env_pkg::cmd_now[c] = cluster_cmd[c];

    // COLLARS AND MEMORIES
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
      logic                                 collar_chain_en;

      tb_func_if func (clk);

      assign func.rdata = DATA_W'(func_rdata);
      assign func.in_group = in_group;
      assign collar_chain_en = links.chain_enable_on[c] && links.chain_at[c] == m ? links.chain_stuck[c] : chain_en;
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
          .ROW_SEG_BITS(int'(ENTRY.row_seg_bits))
      ) collar (
          .clk(clk),
          .rst_n(cluster_rst_n[c]),
          .mem_index_i(MEM_IDX_W'(m)),
          .cmd_i(cluster_cmd[c]),
          .resp_o(resp[m]),
          .chain_en_i(collar_chain_en),
          .chain_si_i(chain[m]),
          .chain_so_o(collar_so[m]),
          .repair_done_i(repair_done),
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
          .ADDR_BITS(ADDR_BITS),
          .WIDTH(WIDTH),
          .COL_BITS(int'(ENTRY.col_bits)),
          .COL_HIGH(ENTRY.col_high),
          .ROW_KEY(int'(ENTRY.row_key)),
          .LATENCY(int'(ENTRY.latency)),
          .SPARE_ROWS(int'(ENTRY.spare_rows)),
          .SPARE_COLS(int'(ENTRY.spare_cols)),
          .ROW_SEG_BITS(int'(ENTRY.row_seg_bits))
      ) mem (
          .clk(clk),
          .number(NUMBER),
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

      // COLLAR RESPONSE MONITOR
      // A failing word on resp_o must come 2 + LATENCY cycles after a compared read of this
      // collar, with the cluster out of reset from the read on, so the history clears in reset.
      logic       compared_read;
      logic [4:0] read_history;  // compared read k + 1 cycles ago at [k]
      resp_t      response;

      assign response = resp_t'(resp[m]);

      always_comb begin
        compared_read = 1'b0;
        for (int k = 0; k < LANES; k++)
          if (cluster_cmd[c].lane_valid[k] && cluster_cmd[c].lane_mem[k] == MEM_IDX_W'(m))
            compared_read = cluster_cmd[c].op_valid && !cluster_cmd[c].op_write && cluster_cmd[c].op_compare;
      end

      always @(posedge clk) begin
        if (!cluster_rst_n[c]) read_history <= '0;
        else read_history <= {read_history[3:0], compared_read};
        if (cluster_rst_n[c] && response.fail && tb_sram_pkg::srams.exists(NUMBER))
          tb_sram_pkg::srams[NUMBER].note_fail(read_history[1+int'(ENTRY.latency)]);
      end

      // MEMORY PORT IDLE IN RESET
      idle_in_reset : assert property (@(posedge clk) !cluster_rst_n[c] && $past(!cluster_rst_n[c]) |-> mem_ce === 1'b0);
    end
  end

  // TEST
  initial begin
    tb_tests_pkg::tb_runner runner;
    #0;
    foreach (links.stages_down[c])
      if (!(links.stages_down[c] inside {[0 : LINK_STAGES_MAX]} && links.stages_up[c] inside {[0 : LINK_STAGES_MAX]}))
        $fatal(1, "link stage count out of range 0 to %0d", LINK_STAGES_MAX);
    tb_env_pkg::reset_vif = resets;
    tb_env_pkg::link_vif = links;
    tb_env_pkg::jtag_vif = jtag;
    runner = new(apb, sys);
    runner.run();
  end

endmodule
