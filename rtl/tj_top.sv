// Top level of the self-test and repair subsystem, with flat ports.
module tj_top
  import tj_pkg::*;
  import tj_hub_pkg::*;
#(
    parameter int N_CLUSTERS = 2,
    parameter int N_MEMS = 4,
    parameter logic [MAX_CLUSTERS*MAX_MEMS*TYPE_W-1:0] TYPE_MAP = DEFAULT_TYPE_MAP,
    parameter type_entry_t [TYPES-1:0] TYPE_RESET = DEFAULT_TYPE_RESET,
    parameter bit HAS_TAP = 1'b1,
    parameter bit HAS_FUSE = 1'b1,
    parameter bit HAS_DIAG = 1'b1
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    // APB4
    input  logic                                    psel,
    input  logic                                    penable,
    input  logic                                    pwrite,
    input  logic [APB_ADDR_W-1:0]                   paddr,
    input  logic [APB_DATA_W-1:0]                   pwdata,
    input  logic [           3:0]                   pstrb,
    input  logic [           2:0]                   pprot,
    output logic [APB_DATA_W-1:0]                   prdata,
    output logic                                    pready,
    output logic                                    pslverr,
    // JTAG
    input  logic                                    tck,
    input  logic                                    trst_n,
    input  logic                                    tms,
    input  logic                                    tdi,
    output logic                                    tdo,
    output logic                                    tdo_en,
    // eFuse
    output logic                                    fuse_rd,
    output logic [           6:0]                   fuse_raddr,
    input  logic [          31:0]                   fuse_rdata,
    output logic                                    fuse_pgm,
    output logic [          11:0]                   fuse_paddr,
    // status
    output logic                                    repair_done,
    output logic                                    irq,
    // cluster links
    output logic [N_CLUSTERS-1:0][LINK_VALID_W-1:0] link_dn_valid,
    output logic [N_CLUSTERS-1:0][  LINK_PIN_W-1:0] link_dn_data,
    input  logic [N_CLUSTERS-1:0][LINK_VALID_W-1:0] link_up_valid,
    input  logic [N_CLUSTERS-1:0][  LINK_PIN_W-1:0] link_up_data
);

  if (N_CLUSTERS < 1 || N_CLUSTERS > MAX_CLUSTERS) begin : g_bad_clusters
    $error("tj_top: N_CLUSTERS %0d out of range", N_CLUSTERS);
  end
  if (N_MEMS < 1 || N_MEMS > MAX_MEMS) begin : g_bad_mems
    $error("tj_top: N_MEMS %0d out of range", N_MEMS);
  end

  localparam int ERR_FUSE = 0;
  localparam int ERR_BOOT = 1;
  localparam int ERR_LINKS = 2;
  localparam int ERR_SOURCES = 3;

  // UNIT INTERFACES
  tj_sched_if #(
      .N_CLUSTERS(N_CLUSTERS),
      .N_MEMS    (N_MEMS)
  ) sched_bus ();
  tj_prog_if prog_bus ();
  tj_launch_if launch_bus[N_CLUSTERS] ();
  tj_chain_if chain_bus[N_CLUSTERS] ();
  tj_chain_port_if engine_port[N_CLUSTERS] ();
  tj_chain_port_if boot_port[N_CLUSTERS] ();
  tj_chain_port_if fuse_port[N_CLUSTERS] ();
  tj_chain_port_if link_port[N_CLUSTERS] ();
  tj_regacc_if regacc_bus ();
  tj_regacc_if fuse_regs_bus ();
  tj_regacc_if diag_regs_bus ();
  tj_net_if #(.N_CLUSTERS(N_CLUSTERS)) net_bus ();

  type_entry_t [TYPES-1:0] type_table;
  logic release_flag;
  logic release_send;
  logic boot_busy;
  logic boot_done;
  logic fuse_busy;
  logic [63:0] boot_status;
  logic [ERR_SOURCES-1:0] err_valid;
  error_e [ERR_SOURCES-1:0] err_code;
  net_status_t [N_CLUSTERS-1:0] link_status;
  logic [N_CLUSTERS-1:0] link_error;
  logic chain_taken;
  logic [N_CLUSTERS-1:0] chain_open;
  logic [N_CLUSTERS-1:0] chain_accept;

  // Diagnosis words of every cluster
  logic [N_CLUSTERS-1:0] diag_valid;
  logic [N_CLUSTERS-1:0][MEM_IDX_W-1:0] diag_mem;
  section_e [N_CLUSTERS-1:0] diag_phase;
  logic [N_CLUSTERS-1:0][ADDR_W-1:0] diag_addr;
  logic [N_CLUSTERS-1:0][DATA_W-1:0] diag_vec;

  // REGISTERS
  tj_regs #(
      .N_CLUSTERS (N_CLUSTERS),
      .N_MEMS     (N_MEMS),
      .TYPE_MAP   (TYPE_MAP),
      .TYPE_RESET (TYPE_RESET),
      .HAS_TAP    (HAS_TAP),
      .HAS_FUSE   (HAS_FUSE),
      .HAS_DIAG   (HAS_DIAG),
      .ERR_SOURCES(ERR_SOURCES)
  ) u_regs (
      .clk           (clk),
      .rst_n         (rst_n),
      .psel          (psel),
      .penable       (penable),
      .pwrite        (pwrite),
      .paddr         (paddr),
      .pwdata        (pwdata),
      .pstrb         (pstrb),
      .pprot         (pprot),
      .prdata        (prdata),
      .pready        (pready),
      .pslverr       (pslverr),
      .regacc        (regacc_bus),
      .net           (net_bus),
      .fuse_regs     (fuse_regs_bus),
      .diag_regs     (diag_regs_bus),
      .sched         (sched_bus),
      .prog          (prog_bus),
      .chain         (chain_bus),
      .type_table_o  (type_table),
      .link_status_i (link_status),
      .err_valid_i   (err_valid),
      .err_code_i    (err_code),
      .repair_done_i (repair_done),
      .release_o     (release_flag),
      .release_send_o(release_send),
      .irq_o         (irq)
  );

  // SCHEDULER
  tj_sched #(
      .N_CLUSTERS(N_CLUSTERS),
      .N_MEMS    (N_MEMS),
      .TYPE_MAP  (TYPE_MAP)
  ) u_sched (
      .clk          (clk),
      .rst_n        (rst_n),
      .boot_busy_i  (boot_busy),
      .fuse_busy_i  (fuse_busy),
      .boot_done_i  (boot_done),
      .release_i    (release_flag),
      .link_error_i (link_error),
      .chain_taken_o(chain_taken),
      .link_error_o (err_valid[ERR_LINKS]),
      .repair_done_o(repair_done),
      .ctl          (sched_bus),
      .prog         (prog_bus),
      .launch       (launch_bus)
  );

  // CLUSTER LINKS
  for (genvar c = 0; c < N_CLUSTERS; c++) begin : g_link
    assign chain_open[c] = chain_bus[c].open;

    tj_hub_chain #(
        .N_MEMS  (N_MEMS),
        .TYPE_MAP(TYPE_MAP[c*MAX_MEMS*TYPE_W+:MAX_MEMS*TYPE_W])
    ) u_chain (
        .clk         (clk),
        .rst_n       (rst_n),
        .access      (chain_bus[c]),
        .port        (engine_port[c]),
        .type_table_i(type_table),
        .taken_i     (chain_taken)
    );

    tj_hub_chain_mux u_chain_mux (
        .clk          (clk),
        .rst_n        (rst_n),
        .boot_sel_i   (boot_busy),
        .fuse_sel_i   (fuse_busy),
        .boot         (boot_port[c]),
        .fuse         (fuse_port[c]),
        .engine       (engine_port[c]),
        .link         (link_port[c]),
        .link_accept_i(chain_accept[c])
    );

    tj_hub_link u_link (
        .clk           (clk),
        .rst_n         (rst_n),
        .dn_valid_o    (link_dn_valid[c]),
        .dn_data_o     (link_dn_data[c]),
        .up_valid_i    (link_up_valid[c]),
        .up_data_i     (link_up_data[c]),
        .launch        (launch_bus[c]),
        .prog          (prog_bus),
        .chain         (link_port[c]),
        .chain_accept_o(chain_accept[c]),
        .release_i     (release_send),
        .diag_valid_o  (diag_valid[c]),
        .diag_mem_o    (diag_mem[c]),
        .diag_phase_o  (diag_phase[c]),
        .diag_addr_o   (diag_addr[c]),
        .diag_vec_o    (diag_vec[c]),
        .status_o      (link_status[c]),
        .error_o       (link_error[c])
    );
  end

  assign err_code[ERR_LINKS] = ERR_LINK;

  // TAP
  if (HAS_TAP) begin : g_tap
    tj_tap #(
        .N_CLUSTERS(N_CLUSTERS),
        .N_MEMS    (N_MEMS)
    ) u_tap (
        .clk   (clk),
        .rst_n (rst_n),
        .tck   (tck),
        .trst_n(trst_n),
        .tms   (tms),
        .tdi   (tdi),
        .tdo   (tdo),
        .tdo_en(tdo_en),
        .regacc(regacc_bus),
        .net   (net_bus)
    );
  end else begin : g_no_tap
    assign tdo = 1'b0;
    assign tdo_en = 1'b0;
    assign regacc_bus.req = 1'b0;
    assign regacc_bus.write = 1'b0;
    assign regacc_bus.addr = '0;
    assign regacc_bus.wdata = '0;
    assign net_bus.wr_req = 1'b0;
    assign net_bus.wr_cluster = '0;
    assign net_bus.wr_mask = '0;
    /* verilator lint_off UNUSEDSIGNAL */
    logic [3:0] unused_jtag;  // pins stay on the port list in every build
    logic unused_net;  // status and masks go to the network only
    /* verilator lint_on UNUSEDSIGNAL */
    assign unused_jtag = {tck, trst_n, tms, tdi};
    assign unused_net  = ^{net_bus.status, net_bus.enable, net_bus.wr_ack, net_bus.wr_error};
  end

  // FUSE CONTROLLER AND LOADER
  if (HAS_FUSE) begin : g_fuse
    tj_fuse_rd_if fuse_rd_bus ();

    tj_fuse #(
        .N_CLUSTERS(N_CLUSTERS),
        .N_MEMS    (N_MEMS),
        .TYPE_MAP  (TYPE_MAP)
    ) u_fuse (
        .clk          (clk),
        .rst_n        (rst_n),
        .fuse_rd_o    (fuse_rd),
        .fuse_raddr_o (fuse_raddr),
        .fuse_rdata_i (fuse_rdata),
        .fuse_pgm_o   (fuse_pgm),
        .fuse_paddr_o (fuse_paddr),
        .regs         (fuse_regs_bus),
        .boot_rd      (fuse_rd_bus),
        .chain        (fuse_port),
        .type_table_i (type_table),
        .run_busy_i   (sched_bus.busy),
        .boot_busy_i  (boot_busy),
        .chain_open_i (chain_open),
        .boot_status_i(boot_status),
        .busy_o       (fuse_busy),
        .err_valid_o  (err_valid[ERR_FUSE]),
        .err_code_o   (err_code[ERR_FUSE])
    );

    tj_boot #(
        .N_CLUSTERS(N_CLUSTERS),
        .N_MEMS    (N_MEMS),
        .TYPE_MAP  (TYPE_MAP)
    ) u_boot (
        .clk         (clk),
        .rst_n       (rst_n),
        .fuse_rd     (fuse_rd_bus),
        .chain       (boot_port),
        .type_table_i(type_table),
        .busy_o      (boot_busy),
        .done_o      (boot_done),
        .status_o    (boot_status),
        .err_valid_o (err_valid[ERR_BOOT]),
        .err_code_o  (err_code[ERR_BOOT])
    );
  end else begin : g_no_fuse
    assign fuse_rd = 1'b0;
    assign fuse_raddr = '0;
    assign fuse_pgm = 1'b0;
    assign fuse_paddr = '0;
    assign fuse_regs_bus.ack = 1'b0;
    assign fuse_regs_bus.rdata = '0;
    assign fuse_regs_bus.error = 1'b0;
    assign boot_busy = 1'b0;
    assign boot_done = 1'b0;
    assign boot_status = '0;
    assign fuse_busy = 1'b0;
    assign err_valid[ERR_FUSE] = 1'b0;
    assign err_code[ERR_FUSE] = ERR_NONE;
    assign err_valid[ERR_BOOT] = 1'b0;
    assign err_code[ERR_BOOT] = ERR_NONE;
    for (genvar c = 0; c < N_CLUSTERS; c++) begin : g_idle_port
      assign boot_port[c].cmd_req = 1'b0;
      assign boot_port[c].cmd = LCH_CLOSE;
      assign boot_port[c].cmd_length = '0;
      assign boot_port[c].release_req = 1'b0;
      assign boot_port[c].shift = 1'b0;
      assign boot_port[c].shift_data = 1'b0;
      assign fuse_port[c].cmd_req = 1'b0;
      assign fuse_port[c].cmd = LCH_CLOSE;
      assign fuse_port[c].cmd_length = '0;
      assign fuse_port[c].release_req = 1'b0;
      assign fuse_port[c].shift = 1'b0;
      assign fuse_port[c].shift_data = 1'b0;
    end
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_fuse;  // read data and register requests of the left-out unit
    /* verilator lint_on UNUSEDSIGNAL */
    assign unused_fuse = ^{fuse_rdata, fuse_regs_bus.req, fuse_regs_bus.write, fuse_regs_bus.addr, fuse_regs_bus.wdata,
                           boot_status, chain_open};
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
    logic unused_diag;  // cluster diagnosis words are dropped in this build
    /* verilator lint_on UNUSEDSIGNAL */
    assign unused_diag = ^{diag_valid, diag_mem, diag_phase, diag_addr, diag_vec, diag_regs_bus.req,
                           diag_regs_bus.write, diag_regs_bus.addr, diag_regs_bus.wdata};
  end

endmodule
