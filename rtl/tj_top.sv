// Top level of the self-test and repair subsystem, with flat ports.
module tj_top
  import tj_pkg::*;
#(
    parameter int N_CLUSTERS = 2,
    parameter int N_MEMS = 4,
    // cluster 0: types 0, 0, 2, 2; cluster 1: type 1
    parameter logic [MAX_CLUSTERS*MAX_MEMS*TYPE_W-1:0] TYPE_MAP = {
      {(MAX_CLUSTERS * MAX_MEMS * TYPE_W - 144) {1'b0}}, 16'h1111, 112'h0, 16'h2200
    },
    parameter type_entry_t [TYPES-1:0] TYPE_RESET = '{
        0: '{
            weight: 8'd10,
            row_key: 11'h000,
            col_high: 1'b0,
            spare_cols: 2'd1,
            spare_rows: 3'd2,
            latency: 2'd1,
            col_bits: 3'd2,
            width: 8'd32,
            addr_bits: 4'd8
        },
        1: '{
            weight: 8'd8,
            row_key: 11'h015,
            col_high: 1'b0,
            spare_cols: 2'd2,
            spare_rows: 3'd4,
            latency: 2'd2,
            col_bits: 3'd3,
            width: 8'd16,
            addr_bits: 4'd10
        },
        2: '{
            weight: 8'd12,
            row_key: 11'h005,
            col_high: 1'b1,
            spare_cols: 2'd0,
            spare_rows: 3'd1,
            latency: 2'd3,
            col_bits: 3'd2,
            width: 8'd72,
            addr_bits: 4'd9
        },
        default: '0
    },
    parameter bit HAS_TAP = 1'b1,
    parameter bit HAS_FUSE = 1'b1,
    parameter bit HAS_DIAG = 1'b1
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    // APB4
    input  logic                                     psel,
    input  logic                                     penable,
    input  logic                                     pwrite,
    input  logic [       APB_ADDR_W-1:0]             paddr,
    input  logic [       APB_DATA_W-1:0]             pwdata,
    input  logic [                  3:0]             pstrb,
    input  logic [                  2:0]             pprot,
    output logic [       APB_DATA_W-1:0]             prdata,
    output logic                                     pready,
    output logic                                     pslverr,
    // JTAG
    input  logic                                     tck,
    input  logic                                     trst_n,
    input  logic                                     tms,
    input  logic                                     tdi,
    output logic                                     tdo,
    output logic                                     tdo_en,
    // eFuse
    output logic                                     fuse_rd,
    output logic [                  6:0]             fuse_raddr,
    input  logic [                 31:0]             fuse_rdata,
    output logic                                     fuse_pgm,
    output logic [                 11:0]             fuse_paddr,
    // status
    output logic                                     repair_done,
    output logic                                     irq,
    // clusters
    output logic [       N_CLUSTERS-1:0][ CMD_W-1:0] cl_cmd,
    input  logic [N_CLUSTERS*N_MEMS-1:0][RESP_W-1:0] cl_resp,
    output logic [       N_CLUSTERS-1:0]             cl_chain_en,
    output logic [       N_CLUSTERS-1:0]             cl_chain_si,
    input  logic [       N_CLUSTERS-1:0]             cl_chain_so
);

  if (N_CLUSTERS < 1 || N_CLUSTERS > MAX_CLUSTERS) begin : g_bad_clusters
    $error("tj_top: N_CLUSTERS %0d out of range", N_CLUSTERS);
  end
  if (N_MEMS < 1 || N_MEMS > MAX_MEMS) begin : g_bad_mems
    $error("tj_top: N_MEMS %0d out of range", N_MEMS);
  end

  // UNIT INTERFACES
  tj_sched_if #(
      .N_CLUSTERS(N_CLUSTERS),
      .N_MEMS    (N_MEMS)
  ) sched_bus ();
  tj_prog_if prog_bus ();
  tj_launch_if launch_bus[N_CLUSTERS] ();
  tj_chain_if chain_bus[N_CLUSTERS] ();
  tj_regacc_if regacc_bus ();
  tj_regacc_if fuse_regs_bus ();
  tj_regacc_if diag_regs_bus ();

  type_entry_t [TYPES-1:0] type_table;
  logic release_flag;

  // Diagnosis words of every cluster
  logic [N_CLUSTERS-1:0] diag_valid;
  logic [N_CLUSTERS-1:0][MEM_IDX_W-1:0] diag_mem;
  section_e [N_CLUSTERS-1:0] diag_phase;
  logic [N_CLUSTERS-1:0][ADDR_W-1:0] diag_addr;
  logic [N_CLUSTERS-1:0][DATA_W-1:0] diag_vec;

  // REGISTERS
  tj_regs #(
      .N_CLUSTERS(N_CLUSTERS),
      .N_MEMS    (N_MEMS),
      .TYPE_MAP  (TYPE_MAP),
      .TYPE_RESET(TYPE_RESET),
      .HAS_TAP   (HAS_TAP),
      .HAS_FUSE  (HAS_FUSE),
      .HAS_DIAG  (HAS_DIAG)
  ) u_regs (
      .clk          (clk),
      .rst_n        (rst_n),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      .regacc       (regacc_bus),
      .fuse_regs    (fuse_regs_bus),
      .diag_regs    (diag_regs_bus),
      .sched        (sched_bus),
      .prog         (prog_bus),
      .chain        (chain_bus),
      .type_table_o (type_table),
      .repair_done_i(repair_done),
      .release_o    (release_flag),
      .irq_o        (irq)
  );

  // SCHEDULER
  tj_sched #(
      .N_CLUSTERS(N_CLUSTERS),
      .N_MEMS    (N_MEMS),
      .TYPE_MAP  (TYPE_MAP)
  ) u_sched (
      .clk   (clk),
      .rst_n (rst_n),
      .ctl   (sched_bus),
      .prog  (prog_bus),
      .launch(launch_bus)
  );

  // CLUSTERS
  for (genvar c = 0; c < N_CLUSTERS; c++) begin : g_cluster
    tj_cluster #(
        .CLUSTER (c),
        .N_MEMS  (N_MEMS),
        .TYPE_MAP(TYPE_MAP[c*MAX_MEMS*TYPE_W+:MAX_MEMS*TYPE_W]),
        .HAS_DIAG(HAS_DIAG)
    ) u_cluster (
        .clk         (clk),
        .rst_n       (rst_n),
        .launch      (launch_bus[c]),
        .prog        (prog_bus),
        .chain_access(chain_bus[c]),
        .type_table  (type_table),
        .cmd_o       (cl_cmd[c]),
        .resp_i      (cl_resp[c*N_MEMS+:N_MEMS]),
        .chain_en_o  (cl_chain_en[c]),
        .chain_si_o  (cl_chain_si[c]),
        .chain_so_i  (cl_chain_so[c]),
        .diag_valid_o(diag_valid[c]),
        .diag_mem_o  (diag_mem[c]),
        .diag_phase_o(diag_phase[c]),
        .diag_addr_o (diag_addr[c]),
        .diag_vec_o  (diag_vec[c])
    );
  end

  // TAP
  if (HAS_TAP) begin : g_tap
    tj_tap #(
        .N_CLUSTERS(N_CLUSTERS)
    ) u_tap (
        .clk   (clk),
        .rst_n (rst_n),
        .tck   (tck),
        .trst_n(trst_n),
        .tms   (tms),
        .tdi   (tdi),
        .tdo   (tdo),
        .tdo_en(tdo_en),
        .regacc(regacc_bus)
    );
  end else begin : g_no_tap
    assign tdo = 1'b0;
    assign tdo_en = 1'b0;
    assign regacc_bus.req = 1'b0;
    assign regacc_bus.write = 1'b0;
    assign regacc_bus.addr = '0;
    assign regacc_bus.wdata = '0;
    /* verilator lint_off UNUSEDSIGNAL */
    logic [3:0] unused_jtag;  // pins stay on the port list in every build
    /* verilator lint_on UNUSEDSIGNAL */
    assign unused_jtag = {tck, trst_n, tms, tdi};
  end

  // FUSE CONTROLLER AND LOADER
  if (HAS_FUSE) begin : g_fuse
    logic boot_repair_done;
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_release;  // repair-done comes from the loader in fuse builds
    /* verilator lint_on UNUSEDSIGNAL */
    assign unused_release = release_flag;
    tj_fuse #(
        .N_CLUSTERS(N_CLUSTERS),
        .N_MEMS    (N_MEMS)
    ) u_fuse (
        .clk          (clk),
        .rst_n        (rst_n),
        .fuse_rd      (fuse_rd),
        .fuse_raddr   (fuse_raddr),
        .fuse_rdata   (fuse_rdata),
        .fuse_pgm     (fuse_pgm),
        .fuse_paddr   (fuse_paddr),
        .regs         (fuse_regs_bus),
        .repair_done_o(boot_repair_done)
    );
    assign repair_done = boot_repair_done;
  end else begin : g_no_fuse
    assign fuse_rd = 1'b0;
    assign fuse_raddr = '0;
    assign fuse_pgm = 1'b0;
    assign fuse_paddr = '0;
    assign fuse_regs_bus.ack = 1'b0;
    assign fuse_regs_bus.rdata = '0;
    assign fuse_regs_bus.error = 1'b0;
    assign repair_done = release_flag;
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_fuse;  // read data and register requests of the left-out unit
    /* verilator lint_on UNUSEDSIGNAL */
    assign unused_fuse = ^{fuse_rdata, fuse_regs_bus.req, fuse_regs_bus.write, fuse_regs_bus.addr, fuse_regs_bus.wdata};
  end

  // DIAGNOSIS LOG
  if (HAS_DIAG) begin : g_diag
    tj_diag #(
        .N_CLUSTERS(N_CLUSTERS)
    ) u_diag (
        .clk    (clk),
        .rst_n  (rst_n),
        .valid_i(diag_valid),
        .mem_i  (diag_mem),
        .phase_i(diag_phase),
        .addr_i (diag_addr),
        .vec_i  (diag_vec),
        .regs   (diag_regs_bus)
    );
  end else begin : g_no_diag
    assign diag_regs_bus.ack   = 1'b0;
    assign diag_regs_bus.rdata = '0;
    assign diag_regs_bus.error = 1'b0;
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_diag;  // cluster diagnosis outputs idle in this build
    /* verilator lint_on UNUSEDSIGNAL */
    assign unused_diag = ^{diag_valid, diag_mem, diag_phase, diag_addr, diag_vec, diag_regs_bus.req,
                           diag_regs_bus.write, diag_regs_bus.addr, diag_regs_bus.wdata};
  end

endmodule
