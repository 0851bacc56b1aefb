// APB4 register block and its second requester: control, status, links, chain access and results.
module tj_regs
  import tj_pkg::*;
#(
    parameter int N_CLUSTERS = 2,
    parameter int N_MEMS = 4,
    parameter logic [MAX_CLUSTERS*MAX_MEMS*TYPE_W-1:0] TYPE_MAP = '0,
    parameter type_entry_t [TYPES-1:0] TYPE_RESET = '0,
    parameter bit HAS_TAP = 1'b0,
    parameter bit HAS_FUSE = 1'b0,
    parameter bit HAS_DIAG = 1'b0,
    parameter int ERR_SOURCES = 3  // error codes recorded for other units
) (
    input logic clk,
    input logic rst_n,
    // APB4
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [APB_ADDR_W-1:0] paddr,
    input logic [APB_DATA_W-1:0] pwdata,
    input logic [3:0] pstrb,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [2:0] pprot,  // accepted, no protection checks
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [APB_DATA_W-1:0] prdata,
    output logic pready,
    output logic pslverr,
    // second requester and the TAP's segment network
    tj_regacc_if.regs regacc,
    tj_net_if.regs net,
    // optional units
    tj_regacc_if.requester fuse_regs,
    tj_regacc_if.requester diag_regs,
    // scheduler, program, chains
    tj_sched_if.regs sched,
    tj_prog_if.regs prog,
    tj_chain_if.regs chain[N_CLUSTERS],
    output type_entry_t [TYPES-1:0] type_table_o,
    // links and other units
    input net_status_t [N_CLUSTERS-1:0] link_status_i,
    input logic [ERR_SOURCES-1:0] err_valid_i,
    input error_e [ERR_SOURCES-1:0] err_code_i,
    // status
    input logic repair_done_i,
    output logic release_o,  // CTRL.RELEASE written, held until reset
    output logic release_send_o,  // one cycle, DN_RELEASE to every ready cluster
    output logic irq_o
);

  // ADDRESS MAP
  localparam logic [APB_ADDR_W-1:0] A_ID = 16'h0000;
  localparam logic [APB_ADDR_W-1:0] A_BUILD = 16'h0004;
  localparam logic [APB_ADDR_W-1:0] A_CTRL = 16'h0008;
  localparam logic [APB_ADDR_W-1:0] A_STATUS = 16'h000C;
  localparam logic [APB_ADDR_W-1:0] A_ERROR = 16'h0010;
  localparam logic [APB_ADDR_W-1:0] A_IRQ_EN = 16'h0014;
  localparam logic [APB_ADDR_W-1:0] A_IRQ_STATUS = 16'h0018;
  localparam logic [APB_ADDR_W-1:0] A_BUDGET = 16'h001C;
  localparam logic [APB_ADDR_W-1:0] A_POWER = 16'h0020;
  localparam logic [APB_ADDR_W-1:0] A_CYCLES = 16'h0024;
  localparam logic [APB_ADDR_W-1:0] A_POLICY = 16'h0034;
  localparam logic [APB_ADDR_W-1:0] A_LINK_READY = 16'h0038;
  localparam logic [APB_ADDR_W-1:0] A_LINK_FAULT = 16'h003C;
  localparam logic [APB_ADDR_W-1:0] A_CHAIN_CTRL = 16'h0300;
  localparam logic [APB_ADDR_W-1:0] A_CHAIN_DATA = 16'h0304;
  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h544A_0100;

  localparam int IRQ_BITS = 3;
  localparam int POLICY_BITS = 4;
  localparam int CHAIN_CMD_LAST = int'(CHAIN_CLOSE);  // highest legal chain command

  typedef enum logic [2:0] {
    ACC_IDLE,
    ACC_EXEC,
    ACC_RESULT,
    ACC_CHAIN,
    ACC_EXT,
    ACC_RESP
  } acc_state_e;

  typedef enum logic [1:0] {
    SRC_APB,
    SRC_TAP,
    SRC_NET   // ENABLE write from the segment network
  } source_e;

  typedef enum logic [1:0] {
    EXT_NONE,
    EXT_FUSE,
    EXT_DIAG
  } ext_sel_e;

  // ACCESS REQUEST
  acc_state_e                                      state_q;
  source_e                                         source_q;
  logic                                            req_write_q;
  logic        [  APB_ADDR_W-1:0]                  req_addr_q;
  logic        [  APB_DATA_W-1:0]                  req_wdata_q;
  logic        [             3:0]                  req_strb_q;
  logic        [  APB_DATA_W-1:0]                  resp_rdata_q;
  logic                                            resp_error_q;
  logic                                            chain_issued_q;
  ext_sel_e                                        ext_sel_q;

  // REGISTER STORAGE
  phase_sel_t                                      phases_q;
  logic        [    IRQ_BITS-1:0]                  irq_en_q;
  logic        [    IRQ_BITS-1:0]                  irq_status_q;
  logic                                            irq_q;
  error_e                                          error_q;
  logic        [     POWER_W-1:0]                  budget_q;
  logic        [ POLICY_BITS-1:0]                  policy_q;
  logic        [  N_CLUSTERS-1:0][     N_MEMS-1:0] enable_q;
  logic        [   CLUSTER_W-1:0]                  chain_sel_q;
  logic                                            release_q;
  logic                                            repair_done_q;
  logic                                            done_q;
  logic                                            start_q;
  logic                                            abort_q;
  logic                                            result_req_q;
  logic                                            release_send_q;
  logic                                            late_link_q;  // a link was lost under a chain or result access

  // CHAIN SIGNALS PER CLUSTER
  // Absent clusters read as idle, so the selected index never leaves the arrays.
  logic        [MAX_CLUSTERS-1:0]                  chain_busy;
  logic        [MAX_CLUSTERS-1:0]                  chain_ack;
  logic        [MAX_CLUSTERS-1:0]                  chain_open;
  logic        [MAX_CLUSTERS-1:0]                  chain_error;
  logic        [MAX_CLUSTERS-1:0]                  chain_link_error;
  logic        [MAX_CLUSTERS-1:0]                  link_ready;
  logic        [MAX_CLUSTERS-1:0][ APB_DATA_W-1:0] chain_rdata;
  logic        [MAX_CLUSTERS-1:0][CHAIN_LEN_W-1:0] chain_length;
  logic                                            chain_check_q;
  logic                                            chain_req;
  chain_cmd_e                                      chain_cmd_q;
  logic        [  APB_DATA_W-1:0]                  chain_wdata_q;

  // DECODE RESULTS
  logic                                            hit;
  logic                                            read_only;
  logic                                            lockable;
  logic                                            is_result;
  logic                                            is_chain;
  logic                                            is_ext;
  ext_sel_e                                        ext_target;
  logic        [  APB_DATA_W-1:0]                  read_data;
  logic                                            busy_any;
  logic                                            exec_error;
  error_e                                          exec_code;
  logic                                            start_cmd;
  logic                                            start_ok;
  logic                                            config_ok;
  logic                                            prog_hit;
  logic        [  APB_DATA_W-1:0]                  prog_rdata;
  type_entry_t [       TYPES-1:0]                  type_table;
  phase_sel_t                                      phases_next;
  logic        [   CLUSTER_W-1:0]                  chain_target;
  logic                                            chain_target_ok;
  logic        [   CLUSTER_W-1:0]                  result_cluster;
  logic        [   MEM_IDX_W-1:0]                  result_mem;
  logic                                            error_event;
  error_e                                          error_code;
  logic                                            is_link_status;
  logic                                            link_refused;
  logic                                            release_cmd;

  // CHAIN INTERFACE ARRAY
  for (genvar c = 0; c < N_CLUSTERS; c++) begin : g_chain
    assign chain[c].req = chain_req && chain_sel_q == CLUSTER_W'(c);
    assign chain[c].cmd = chain_cmd_q;
    assign chain[c].wdata = chain_wdata_q;
    assign chain_busy[c] = chain[c].busy;
    assign chain_ack[c] = chain[c].ack;
    assign chain_open[c] = chain[c].open;
    assign chain_error[c] = chain[c].error;
    assign chain_link_error[c] = chain[c].link_error;
    assign link_ready[c] = link_status_i[c].ready;
    assign chain_rdata[c] = chain[c].rdata;
    assign chain_length[c] = chain[c].length;
  end

  for (genvar c = N_CLUSTERS; c < MAX_CLUSTERS; c++) begin : g_no_chain
    assign chain_busy[c] = 1'b0;
    assign chain_ack[c] = 1'b0;
    assign chain_open[c] = 1'b0;
    assign chain_error[c] = 1'b0;
    assign chain_link_error[c] = 1'b0;
    assign link_ready[c] = 1'b0;
    assign chain_rdata[c] = '0;
    assign chain_length[c] = '0;
  end

  // ADDRESS DECODE AND READ DATA
  assign busy_any = sched.busy || sched.boot_busy || sched.fuse_busy;
  assign result_cluster = req_addr_q[11:7];
  assign result_mem = req_addr_q[6:2];
  assign chain_target = req_addr_q == A_CHAIN_CTRL ? req_wdata_q[12:8] : chain_sel_q;
  assign chain_target_ok = 32'(chain_target) < N_CLUSTERS;
  assign is_link_status = req_addr_q[7];
  assign release_cmd = req_write_q && req_addr_q == A_CTRL && req_strb_q[0] && req_wdata_q[2];

  // Chain writes and result reads need the cluster's link. Absent clusters are
  // refused earlier, and chain reads are served from the hub.
  always_comb begin
    link_refused = 1'b0;
    if (is_chain && req_write_q && !link_ready[chain_target]) begin
      link_refused = 1'b1;
    end
    if (is_result && !link_ready[result_cluster]) begin
      link_refused = 1'b1;
    end
  end

  always_comb begin
    hit = 1'b1;
    read_only = 1'b0;
    lockable = 1'b0;
    is_result = 1'b0;
    is_chain = 1'b0;
    is_ext = 1'b0;
    ext_target = EXT_NONE;
    read_data = '0;

    if (req_addr_q[1:0] != 2'b00) begin
      hit = 1'b0;
    end else if (req_addr_q[15:12] == 4'h1) begin
      is_result = 1'b1;
      read_only = 1'b1;
      hit = 32'(result_cluster) < N_CLUSTERS && 32'(result_mem) < N_MEMS;
    end else if (req_addr_q[15:12] != 4'h0) begin
      hit = 1'b0;
    end else if (req_addr_q[11:8] == 4'h4 || req_addr_q[11:8] == 4'h5) begin
      is_ext = 1'b1;
      ext_target = req_addr_q[11:8] == 4'h4 ? EXT_FUSE : EXT_DIAG;
    end else if (req_addr_q[11:8] == 4'h2 && is_link_status) begin
      read_only = 1'b1;
      hit = 32'(req_addr_q[6:2]) < N_CLUSTERS;
      for (int c = 0; c < N_CLUSTERS; c++) begin
        if (req_addr_q[6:2] == 5'(c)) begin
          read_data[NET_STATUS_W-1:0] = link_status_i[c];
        end
      end
    end else if (req_addr_q[11:8] == 4'h2) begin
      hit = 32'(req_addr_q[7:2]) < N_CLUSTERS;
      for (int c = 0; c < N_CLUSTERS; c++) begin
        if (req_addr_q[7:2] == 6'(c)) begin
          read_data[N_MEMS-1:0] = enable_q[c];
        end
      end
    end else if (prog_hit) begin
      lockable  = 1'b1;
      read_data = prog_rdata;
    end else begin
      unique case (req_addr_q)
        A_ID: begin
          read_only = 1'b1;
          read_data = ID_VALUE;
        end
        A_BUILD: begin
          read_only = 1'b1;
          read_data[0] = HAS_TAP;
          read_data[1] = HAS_FUSE;
          read_data[2] = HAS_DIAG;
          read_data[12:8] = 5'(N_CLUSTERS - 1);
          read_data[20:16] = 5'(N_MEMS - 1);
        end
        A_CTRL: begin
          read_data[12:8] = phases_q;
        end
        A_STATUS: begin
          read_only = 1'b1;
          read_data[0] = sched.busy;
          read_data[1] = done_q;
          read_data[2] = error_q != ERR_NONE;
          read_data[3] = repair_done_q;
          read_data[4] = sched.boot_busy;
          read_data[5] = sched.fuse_busy;
          read_data[8] = sched.any_fail;
        end
        A_ERROR: begin
          read_data[3:0] = error_q;
        end
        A_IRQ_EN: begin
          read_data[IRQ_BITS-1:0] = irq_en_q;
        end
        A_IRQ_STATUS: begin
          read_data[IRQ_BITS-1:0] = irq_status_q;
        end
        A_BUDGET: begin
          lockable = 1'b1;
          read_data[POWER_W-1:0] = budget_q;
        end
        A_POWER: begin
          read_only = 1'b1;
          read_data = {sched.peak, sched.power};
        end
        A_CYCLES: begin
          read_only = 1'b1;
          read_data = sched.cycles;
        end
        A_POLICY: begin
          lockable = 1'b1;
          read_data[POLICY_BITS-1:0] = policy_q;
        end
        A_LINK_READY: begin
          read_only = 1'b1;
          read_data = link_ready;
        end
        A_LINK_FAULT: begin
          read_only = 1'b1;
          for (int c = 0; c < N_CLUSTERS; c++) begin
            read_data[c] = link_status_i[c].fault;
          end
        end
        A_CHAIN_CTRL: begin
          is_chain = 1'b1;
          read_data[0] = chain_busy[chain_sel_q];
          read_data[1] = chain_open[chain_sel_q];
          read_data[2] = chain_error[chain_sel_q];
          read_data[12:8] = chain_sel_q;
          read_data[16+:CHAIN_LEN_W] = chain_length[chain_sel_q];
        end
        A_CHAIN_DATA: begin
          is_chain  = 1'b1;
          read_data = chain_rdata[chain_sel_q];
        end
        default: hit = 1'b0;
      endcase
    end
  end

  // START CHECK
  assign start_cmd = req_write_q && req_addr_q == A_CTRL && req_strb_q[0] && req_wdata_q[0];

  always_comb begin
    phases_next = req_strb_q[1] ? req_wdata_q[12:8] : phases_q;
    if (!HAS_DIAG) begin
      phases_next.diag = 1'b0;
    end
  end

  // PROGRAM AND TYPE TABLE
  tj_regs_prog #(
      .N_CLUSTERS(N_CLUSTERS),
      .N_MEMS    (N_MEMS),
      .TYPE_MAP  (TYPE_MAP),
      .TYPE_RESET(TYPE_RESET)
  ) u_prog (
      .clk          (clk),
      .rst_n        (rst_n),
      .write_i      (state_q == ACC_EXEC && req_write_q && !exec_error && prog_hit),
      .addr_i       (req_addr_q),
      .wdata_i      (req_wdata_q),
      .strb_i       (req_strb_q),
      .hit_o        (prog_hit),
      .rdata_o      (prog_rdata),
      .enable_i     (enable_q),
      .section_sel_i({phases_next.verify, phases_next.array, phases_next.spare}),
      .config_ok_o  (config_ok),
      .prog         (prog),
      .type_table_o (type_table)
  );

  // ERROR CASES
  always_comb begin
    exec_error = 1'b0;
    exec_code  = ERR_NONE;
    if (!hit) begin
      exec_error = 1'b1;
    end else if (!req_write_q && link_refused) begin
      exec_error = 1'b1;
      exec_code  = ERR_LINK;
    end else if (is_ext) begin
      if (req_write_q && (ext_target == EXT_FUSE ? !HAS_FUSE : !HAS_DIAG)) begin
        exec_error = 1'b1;
        exec_code  = ERR_NOT_BUILT;
      end
    end else if (req_write_q) begin
      if (read_only) begin
        exec_error = 1'b1;
      end else if (lockable && busy_any) begin
        exec_error = 1'b1;
      end else if (is_chain && (busy_any || !chain_target_ok)) begin
        exec_error = 1'b1;
      end else if (req_addr_q == A_CHAIN_CTRL && 32'(req_wdata_q[2:0]) > CHAIN_CMD_LAST) begin
        exec_error = 1'b1;
      end else if (link_refused) begin
        exec_error = 1'b1;
        exec_code  = ERR_LINK;
      end else if (start_cmd && (busy_any || chain_open[N_CLUSTERS-1:0] != '0)) begin
        exec_error = 1'b1;
        exec_code  = ERR_BUSY;
      end else if (release_cmd && HAS_FUSE && sched.boot_busy) begin
        exec_error = 1'b1;
        exec_code  = ERR_BUSY;
      end else if (start_cmd && link_ready[N_CLUSTERS-1:0] != '1) begin
        exec_error = 1'b1;
        exec_code  = ERR_LINK;
      end else if (start_cmd && !config_ok) begin
        exec_error = 1'b1;
        exec_code  = ERR_CONFIG;
      end
    end
  end

  assign start_ok = start_cmd && !exec_error;

  // ACCESS ENGINE
  // APB wins over the second requester, and both over an ENABLE write from the
  // network, when they wait in the idle state. An APB master cannot hold its
  // access phase across two transfers, so the others are served at the latest
  // after one APB transfer.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q        <= ACC_IDLE;
      source_q       <= SRC_APB;
      req_write_q    <= 1'b0;
      req_addr_q     <= '0;
      req_wdata_q    <= '0;
      req_strb_q     <= '0;
      resp_rdata_q   <= '0;
      resp_error_q   <= 1'b0;
      chain_issued_q <= 1'b0;
      ext_sel_q      <= EXT_NONE;
    end else begin
      unique case (state_q)
        ACC_IDLE: begin
          if (psel && penable) begin
            state_q     <= ACC_EXEC;
            source_q    <= SRC_APB;
            req_write_q <= pwrite;
            req_addr_q  <= paddr;
            req_wdata_q <= pwdata;
            req_strb_q  <= pwrite ? pstrb : 4'b0;
          end else if (regacc.req) begin
            state_q     <= ACC_EXEC;
            source_q    <= SRC_TAP;
            req_write_q <= regacc.write;
            req_addr_q  <= regacc.addr;
            req_wdata_q <= regacc.wdata;
            req_strb_q  <= regacc.write ? 4'hF : 4'b0;
          end else if (net.wr_req) begin
            state_q     <= ACC_EXEC;
            source_q    <= SRC_NET;
            req_write_q <= 1'b1;
            req_addr_q  <= 16'h0200 + {9'b0, net.wr_cluster, 2'b00};
            req_wdata_q <= net.wr_mask;
            req_strb_q  <= 4'hF;
          end
        end

        ACC_EXEC: begin
          resp_error_q <= exec_error;
          resp_rdata_q <= '0;
          if (exec_error) begin
            state_q <= ACC_RESP;
          end else if (is_ext && (ext_target == EXT_FUSE ? HAS_FUSE : HAS_DIAG)) begin
            state_q   <= ACC_EXT;
            ext_sel_q <= ext_target;
          end else if (is_result) begin
            state_q <= ACC_RESULT;
          end else if (is_chain && req_write_q) begin
            state_q        <= ACC_CHAIN;
            chain_issued_q <= 1'b0;
          end else begin
            state_q <= ACC_RESP;
            if (!req_write_q) begin
              resp_rdata_q <= read_data;
            end
          end
        end

        ACC_RESULT: begin
          if (sched.result_ack) begin
            state_q      <= ACC_RESP;
            resp_rdata_q <= sched.result_refused ? '0 : APB_DATA_W'(sched.result_data);
            resp_error_q <= sched.result_refused;
          end
        end

        ACC_CHAIN: begin
          if (chain_req) begin
            chain_issued_q <= 1'b1;
          end
          if ((chain_issued_q || chain_req) && chain_ack[chain_sel_q]) begin
            state_q      <= ACC_RESP;
            resp_error_q <= chain_link_error[chain_sel_q];
          end
        end

        ACC_EXT: begin
          if (ext_sel_q == EXT_FUSE && fuse_regs.ack) begin
            state_q      <= ACC_RESP;
            resp_rdata_q <= fuse_regs.rdata;
            resp_error_q <= fuse_regs.error;
          end
          if (ext_sel_q == EXT_DIAG && diag_regs.ack) begin
            state_q      <= ACC_RESP;
            resp_rdata_q <= diag_regs.rdata;
            resp_error_q <= diag_regs.error;
          end
        end

        ACC_RESP: begin
          state_q <= ACC_IDLE;
        end

        default: state_q <= ACC_IDLE;
      endcase
    end
  end

  assign chain_req = state_q == ACC_CHAIN && !chain_issued_q && !chain_busy[chain_sel_q];

  // Requests to the optional units are held until their ack.
  assign fuse_regs.req = state_q == ACC_EXT && ext_sel_q == EXT_FUSE;
  assign fuse_regs.write = req_write_q;
  assign fuse_regs.addr = req_addr_q;
  assign fuse_regs.wdata = merge_bytes('0, req_wdata_q, req_strb_q);
  assign diag_regs.req = state_q == ACC_EXT && ext_sel_q == EXT_DIAG;
  assign diag_regs.write = req_write_q;
  assign diag_regs.addr = req_addr_q;
  assign diag_regs.wdata = merge_bytes('0, req_wdata_q, req_strb_q);

  // RESPONSES
  assign pready = rst_n && state_q == ACC_RESP && source_q == SRC_APB;
  assign pslverr = pready && resp_error_q;
  assign prdata = pready ? resp_rdata_q : '0;
  assign regacc.ack = rst_n && state_q == ACC_RESP && source_q == SRC_TAP;
  assign regacc.error = regacc.ack && resp_error_q;
  assign regacc.rdata = regacc.ack ? resp_rdata_q : '0;
  assign net.wr_ack = rst_n && state_q == ACC_RESP && source_q == SRC_NET;
  assign net.wr_error = net.wr_ack && resp_error_q;

  // REGISTER WRITES
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phases_q       <= '0;
      irq_en_q       <= '0;
      budget_q       <= '0;
      policy_q       <= '0;
      chain_sel_q    <= '0;
      chain_cmd_q    <= CHAIN_OPEN_ALL;
      chain_wdata_q  <= '0;
      release_q      <= 1'b0;
      release_send_q <= 1'b0;
      start_q        <= 1'b0;
      abort_q        <= 1'b0;
      for (int c = 0; c < N_CLUSTERS; c++) begin
        enable_q[c] <= '1;
      end
    end else begin
      start_q <= 1'b0;
      abort_q <= 1'b0;
      release_send_q <= 1'b0;
      if (state_q == ACC_EXEC && req_write_q && !exec_error) begin
        if (req_addr_q == A_CTRL) begin
          phases_q <= phases_next;
          start_q  <= start_ok;
          if (req_strb_q[0] && req_wdata_q[1]) begin
            abort_q <= sched.busy;
          end
          if (release_cmd) begin
            release_q      <= 1'b1;
            release_send_q <= 1'b1;
          end
        end

        if (req_addr_q == A_IRQ_EN) begin
          irq_en_q <= IRQ_BITS'(merge_bytes(32'(irq_en_q), req_wdata_q, req_strb_q));
        end

        if (req_addr_q == A_BUDGET) begin
          budget_q <= POWER_W'(merge_bytes(32'(budget_q), req_wdata_q, req_strb_q));
        end

        if (req_addr_q == A_POLICY) begin
          policy_q <= POLICY_BITS'(merge_bytes(32'(policy_q), req_wdata_q, req_strb_q));
        end

        if (req_addr_q[15:8] == 8'h02 && !is_link_status) begin
          for (int c = 0; c < N_CLUSTERS; c++) begin
            if (req_addr_q[7:2] == 6'(c)) begin
              enable_q[c] <= N_MEMS'(merge_bytes(32'(enable_q[c]), req_wdata_q, req_strb_q));
            end
          end
        end

        if (req_addr_q == A_CHAIN_CTRL) begin
          chain_sel_q   <= req_wdata_q[12:8];
          chain_cmd_q   <= chain_cmd_e'(req_wdata_q[2:0]);
          chain_wdata_q <= '0;
        end

        if (req_addr_q == A_CHAIN_DATA) begin
          chain_cmd_q   <= CHAIN_SHIFT;
          chain_wdata_q <= req_wdata_q;
        end
      end
    end
  end

  // STATUS, ERROR AND INTERRUPT
  // The result of an update or of a capturing open's length check is read in the
  // cycle after the command has finished.
  always_comb begin
    error_event = 1'b0;
    error_code  = ERR_NONE;
    if (state_q == ACC_EXEC && exec_code != ERR_NONE) begin
      error_event = 1'b1;
      error_code  = exec_code;
    end else if (chain_check_q && chain_error[chain_sel_q]) begin
      error_event = 1'b1;
      error_code  = ERR_CHAIN;
    end else if (late_link_q) begin
      error_event = 1'b1;
      error_code  = ERR_LINK;
    end else begin
      for (int k = ERR_SOURCES - 1; k >= 0; k--) begin
        if (err_valid_i[k]) begin
          error_event = 1'b1;
          error_code  = err_code_i[k];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      error_q       <= ERR_NONE;
      irq_status_q  <= '0;
      irq_q         <= 1'b0;
      done_q        <= 1'b0;
      repair_done_q <= 1'b0;
      result_req_q  <= 1'b0;
      chain_check_q <= 1'b0;
      late_link_q   <= 1'b0;
    end else begin
      repair_done_q <= repair_done_i;
      result_req_q  <= state_q == ACC_EXEC && is_result && hit && !req_write_q;

      if (start_q) begin
        done_q <= 1'b0;
      end else if (sched.done) begin
        done_q <= 1'b1;
      end

      chain_check_q <= state_q == ACC_CHAIN && chain_ack[chain_sel_q] &&
          chain_cmd_q inside {CHAIN_OPEN_ALL, CHAIN_OPEN_NEW, CHAIN_OPEN, CHAIN_UPDATE} && !chain_link_error[chain_sel_q];
      late_link_q <= state_q == ACC_CHAIN && chain_ack[chain_sel_q] && chain_link_error[chain_sel_q] ||
          state_q == ACC_RESULT && sched.result_ack && sched.result_refused;

      if (error_event && error_q == ERR_NONE) begin
        error_q <= error_code;
      end else if (state_q == ACC_EXEC && req_write_q && req_addr_q == A_ERROR && req_strb_q[0]) begin
        error_q <= ERR_NONE;
      end

      if (state_q == ACC_EXEC && req_write_q && req_addr_q == A_IRQ_STATUS && req_strb_q[0]) begin
        irq_status_q <= irq_status_q & ~req_wdata_q[IRQ_BITS-1:0];
      end
      if (sched.done) begin
        irq_status_q[0] <= 1'b1;
      end
      if (error_event) begin
        irq_status_q[1] <= 1'b1;
      end
      if (repair_done_i && !repair_done_q) begin
        irq_status_q[2] <= 1'b1;
      end

      irq_q <= (irq_status_q & irq_en_q) != '0;
    end
  end

  // OUTPUTS
  assign sched.start = start_q;
  assign sched.abort_cmd = abort_q;
  assign sched.phases = phases_q;
  assign sched.budget = budget_q;
  assign sched.policy = APB_DATA_W'(policy_q);
  assign sched.enable = enable_q;
  assign sched.type_table = type_table;
  assign sched.result_req = result_req_q;
  assign sched.result_cluster = result_cluster;
  assign sched.result_mem = result_mem;

  assign type_table_o = type_table;
  assign release_o = release_q;
  assign release_send_o = release_send_q;
  assign irq_o = irq_q;

  // SEGMENT NETWORK
  assign net.status = link_status_i;
  always_comb begin
    net.enable = '0;
    for (int c = 0; c < N_CLUSTERS; c++) begin
      net.enable[c][N_MEMS-1:0] = enable_q[c];
    end
  end

endmodule
