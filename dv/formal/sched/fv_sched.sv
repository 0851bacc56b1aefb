// Formal harness of the scheduler and registers with the cluster links left free.
module fv_sched
  import tj_pkg::*;
#(
    parameter int N_CLUSTERS = 2,
    parameter int N_MEMS = 3,
    // cluster 0: types 0, 0, 1; cluster 1: types 1, 1, 0
    parameter logic [MAX_CLUSTERS*MAX_MEMS*TYPE_W-1:0] TYPE_MAP = {
      {(MAX_CLUSTERS * MAX_MEMS * TYPE_W - 140) {1'b0}}, 12'h011, 116'h0, 12'h100
    }
) (
    input logic                                     clk,
    input logic                                     rst_n,
    // APB and the other register requesters
    input logic                                     psel,
    input logic                                     penable,
    input logic                                     pwrite,
    input logic        [ APB_ADDR_W-1:0]            paddr,
    input logic        [ APB_DATA_W-1:0]            pwdata,
    input logic        [            3:0]            pstrb,
    input logic                                     acc_req,
    input logic                                     acc_write,
    input logic        [ APB_ADDR_W-1:0]            acc_addr,
    input logic        [ APB_DATA_W-1:0]            acc_wdata,
    input logic                                     net_req,
    input logic        [  CLUSTER_W-1:0]            net_cluster,
    input logic        [   MAX_MEMS-1:0]            net_mask,
    input logic                                     fuse_ack,
    input logic                                     diag_ack,
    input logic        [ APB_DATA_W-1:0]            ext_rdata,
    input logic                                     ext_error,
    // chain engines, link status and the other hub units
    input logic        [ N_CLUSTERS-1:0]            chain_busy,
    input logic        [ N_CLUSTERS-1:0]            chain_ack,
    input logic        [ N_CLUSTERS-1:0]            chain_link_error,
    input logic        [ N_CLUSTERS-1:0]            chain_open,
    input logic        [ N_CLUSTERS-1:0]            chain_error,
    input logic        [ APB_DATA_W-1:0]            chain_rdata,
    input logic        [CHAIN_LEN_W-1:0]            chain_length,
    input net_status_t [ N_CLUSTERS-1:0]            link_status,
    input logic        [            2:0]            err_valid,
    input error_e      [            2:0]            err_code,
    input logic                                     repair_done,
    input logic                                     boot_busy,
    input logic                                     fuse_busy,
    // link ports
    input logic        [ N_CLUSTERS-1:0]            link_idle,
    input logic        [ N_CLUSTERS-1:0]            link_done,
    input verdict_e    [ N_CLUSTERS-1:0][LANES-1:0] link_verdict,
    input logic        [ N_CLUSTERS-1:0]            link_result_ack,
    input logic        [ N_CLUSTERS-1:0]            link_result_refused,
    input mem_result_t                              link_result
);

  localparam int GROUP_W = WEIGHT_W + 2;
  localparam int SUM_W = POWER_W + 2;

  function automatic logic [TYPE_W-1:0] type_of(int cluster, int mem);
    return TYPE_MAP[(cluster*MAX_MEMS+mem)*TYPE_W+:TYPE_W];
  endfunction

  // HUB UNITS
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
  tj_net_if #(.N_CLUSTERS(N_CLUSTERS)) net_bus ();

  type_entry_t [TYPES-1:0] type_table;
  logic release_flag;
  logic release_send;
  logic irq;
  logic [APB_DATA_W-1:0] prdata;
  logic pready;
  logic pslverr;

  tj_regs #(
      .N_CLUSTERS (N_CLUSTERS),
      .N_MEMS     (N_MEMS),
      .TYPE_MAP   (TYPE_MAP),
      .HAS_TAP    (1'b1),
      .HAS_FUSE   (1'b1),
      .HAS_DIAG   (1'b1),
      .ERR_SOURCES(3)
  ) u_regs (
      .clk           (clk),
      .rst_n         (rst_n),
      .psel          (psel),
      .penable       (penable),
      .pwrite        (pwrite),
      .paddr         (paddr),
      .pwdata        (pwdata),
      .pstrb         (pstrb),
      .pprot         (3'b000),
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

  tj_sched #(
      .N_CLUSTERS(N_CLUSTERS),
      .N_MEMS    (N_MEMS),
      .TYPE_MAP  (TYPE_MAP)
  ) u_sched (
      .clk          (clk),
      .rst_n        (rst_n),
      .boot_busy_i  (boot_busy),
      .fuse_busy_i  (fuse_busy),
      .boot_done_i  (1'b0),
      .release_i    (release_flag),
      .link_error_i ('0),
      .chain_taken_o(),
      .link_error_o (),
      .repair_done_o(),
      .ctl          (sched_bus),
      .prog         (prog_bus),
      .launch       (launch_bus)
  );

  // FREE REQUESTERS AND ANSWERS
  assign regacc_bus.req = acc_req;
  assign regacc_bus.write = acc_write;
  assign regacc_bus.addr = acc_addr;
  assign regacc_bus.wdata = acc_wdata;
  assign net_bus.wr_req = net_req;
  assign net_bus.wr_cluster = net_cluster;
  assign net_bus.wr_mask = net_mask;
  assign fuse_regs_bus.ack = fuse_ack;
  assign fuse_regs_bus.rdata = ext_rdata;
  assign fuse_regs_bus.error = ext_error;
  assign diag_regs_bus.ack = diag_ack;
  assign diag_regs_bus.rdata = ext_rdata;
  assign diag_regs_bus.error = ext_error;

  logic [N_CLUSTERS-1:0] launch;
  logic [N_CLUSTERS-1:0][LANES-1:0] lane_valid;
  logic [N_CLUSTERS-1:0][LANES-1:0][MEM_IDX_W-1:0] lane_mem;
  type_entry_t [N_CLUSTERS-1:0] entry;

  for (genvar c = 0; c < N_CLUSTERS; c++) begin : g_cluster
    assign chain_bus[c].busy = chain_busy[c];
    assign chain_bus[c].ack = chain_ack[c];
    assign chain_bus[c].link_error = chain_link_error[c];
    assign chain_bus[c].rdata = chain_rdata;
    assign chain_bus[c].open = chain_open[c];
    assign chain_bus[c].error = chain_error[c];
    assign chain_bus[c].length = chain_length;

    assign launch_bus[c].idle = link_idle[c];
    assign launch_bus[c].done = link_done[c];
    assign launch_bus[c].verdict = link_verdict[c];
    assign launch_bus[c].result_ack = link_result_ack[c];
    assign launch_bus[c].result_refused = link_result_refused[c];
    assign launch_bus[c].result = link_result;

    assign launch[c] = launch_bus[c].launch;
    assign lane_valid[c] = launch_bus[c].lane_valid;
    assign lane_mem[c] = launch_bus[c].lane_mem;
    assign entry[c] = launch_bus[c].entry;
  end

  // GROUPS HELD BY THE LINK PORTS
  // Each port holds a launched group until its completion, and the weight of a
  // completed group stays counted for two more cycles while it is released.
  logic [N_CLUSTERS-1:0] outstanding_q;
  logic [N_CLUSTERS-1:0][1:0] releasing_q;
  logic [N_CLUSTERS-1:0][GROUP_W-1:0] held_weight_q;
  logic [N_CLUSTERS-1:0][1:0][GROUP_W-1:0] released_weight_q;
  logic [N_CLUSTERS-1:0][N_MEMS-1:0] enabled_q;
  logic [N_CLUSTERS-1:0][N_MEMS-1:0] launched_q;
  logic [N_CLUSTERS-1:0][GROUP_W-1:0] launch_weight;
  logic [N_CLUSTERS-1:0][N_MEMS-1:0] launch_members;
  logic [N_CLUSTERS-1:0] members_distinct;
  logic [N_CLUSTERS-1:0] members_typed;
  logic [SUM_W-1:0] held_sum;

  always_comb begin
    for (int c = 0; c < N_CLUSTERS; c++) begin
      launch_weight[c] = '0;
      launch_members[c] = '0;
      members_distinct[c] = 1'b1;
      members_typed[c] = 1'b1;
      for (int k = 0; k < LANES; k++) begin
        if (lane_valid[c][k]) begin
          launch_weight[c] = launch_weight[c] + GROUP_W'(entry[c].weight);
          if (launch_members[c][lane_mem[c][k]]) begin
            members_distinct[c] = 1'b0;
          end
          launch_members[c][lane_mem[c][k]] = 1'b1;
          if (32'(lane_mem[c][k]) >= N_MEMS || type_table[type_of(c, int'(lane_mem[c][k]))] != entry[c]) begin
            members_typed[c] = 1'b0;
          end
        end
      end
    end
  end

  always_comb begin
    held_sum = '0;
    for (int c = 0; c < N_CLUSTERS; c++) begin
      if (outstanding_q[c]) begin
        held_sum = held_sum + SUM_W'(held_weight_q[c]);
      end
      for (int s = 0; s < 2; s++) begin
        if (releasing_q[c][s]) begin
          held_sum = held_sum + SUM_W'(released_weight_q[c][s]);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding_q <= '0;
      releasing_q <= '0;
      held_weight_q <= '0;
      released_weight_q <= '0;
      enabled_q <= '0;
      launched_q <= '0;
    end else begin
      for (int c = 0; c < N_CLUSTERS; c++) begin
        releasing_q[c] <= {releasing_q[c][0], 1'b0};
        released_weight_q[c][1] <= released_weight_q[c][0];
        if (link_done[c] && outstanding_q[c]) begin
          outstanding_q[c] <= 1'b0;
          releasing_q[c][0] <= 1'b1;
          released_weight_q[c][0] <= held_weight_q[c];
        end
        if (launch[c]) begin
          outstanding_q[c] <= 1'b1;
          held_weight_q[c] <= launch_weight[c];
          launched_q[c] <= launched_q[c] | launch_members[c];
        end
      end
      if (sched_bus.start) begin
        enabled_q  <= sched_bus.enable;
        launched_q <= '0;
      end
    end
  end

  // PAST VALUES
  logic init_q = 1'b1;
  logic past_rst_n_q;
  logic past_locked_q;
  logic past_busy_q;
  logic [N_CLUSTERS-1:0] past_idle_q;
  logic past_time_start_q;
  logic [POWER_W-1:0] past_budget_q;
  type_entry_t [TYPES-1:0] past_table_q;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
    past_rst_n_q <= rst_n;
    past_locked_q <= sched_bus.busy || boot_busy || fuse_busy;
    past_busy_q <= sched_bus.busy;
    past_idle_q <= link_idle;
    past_time_start_q <= u_sched.u_time.start_i;
    past_budget_q <= sched_bus.budget;
    past_table_q <= type_table;
  end

`ifdef FORMAL
  // ENVIRONMENT
  // A port completes only a group it holds, never in its launch cycle.
  always_comb begin
    if (init_q) begin
      assume (!rst_n);
    end
    for (int c = 0; c < N_CLUSTERS; c++) begin
      assume (!link_done[c] || outstanding_q[c]);
    end
  end

  // PROPERTIES
  always_comb begin
    if (rst_n && !init_q) begin
      a_power_budget : assert (sched_bus.power <= sched_bus.budget);
      a_power_held : assert (SUM_W'(sched_bus.power) == held_sum);
      a_idle_empty : assert (sched_bus.busy || (outstanding_q == '0 && launch == '0));
      a_done_answered : assert (!sched_bus.done || outstanding_q == '0);
      a_done_once : assert (!sched_bus.done || (!sched_bus.busy && past_busy_q));
      a_estimate_own : assert (!u_sched.u_time.done_q || !past_time_start_q);
    end
    if (rst_n && past_rst_n_q && past_locked_q && !init_q) begin
      a_budget_locked : assert (sched_bus.budget == past_budget_q);
      a_table_locked : assert (type_table == past_table_q);
    end
  end

  // INDUCTION AIDS
  // These tie the scheduler's own records to the ports' view so that the
  // induction step starts from a consistent state. The state codes follow
  // the order of the scheduler's state enumeration.
  localparam logic [4:0] ST_IDLE = 5'd0;
  localparam logic [4:0] ST_FORM_SAME = 5'd6;
  localparam logic [4:0] ST_FORM_COUNT = 5'd7;
  localparam logic [4:0] ST_FORM_ISSUE = 5'd11;
  localparam logic [4:0] ST_FORM_SIZE = 5'd13;
  localparam logic [4:0] ST_LAUNCH = 5'd14;
  localparam logic [4:0] ST_ABORT = 5'd15;

  logic [1:0][POWER_W-1:0] releasing_sum;  // by release stage
  logic [1:0] releasing_any;
  logic [WEIGHT_W-1:0] best_weight;
  logic weights_ok;
  logic [4:0] sched_state;
  logic [N_MEMS-1:0] best_pending;
  logic [N_MEMS-1:0] best_typed;
  logic forming;
  logic members_ready;
  logic members_ok;
  logic lanes_ok;
  logic scan_idle;
  logic scan_quiet;
  logic [POWER_W-1:0] headroom;
  logic tags_fit;
  logic best_fits;

  // Candidate tags in the scan pipeline: skip, fit, cluster, first memory,
  // type and full-group time, from the top bit down.
  localparam int TAG_TIME_W = 30;
  localparam int TAG_W = 2 + 1 + MEM_IDX_W + TYPE_W + TAG_TIME_W;

  function automatic logic tag_holds(logic [TAG_W-1:0] tag, type_entry_t [TYPES-1:0] table_now,
                                     logic [POWER_W-1:0] room, logic [N_CLUSTERS-1:0][N_MEMS-1:0] pending,
                                     logic [N_CLUSTERS-1:0] running);
    logic [TYPE_W-1:0] tag_type;
    logic [MEM_IDX_W-1:0] first;
    int cluster;
    logic ok;
    tag_type = tag[TAG_TIME_W+:TYPE_W];
    first = tag[TAG_TIME_W+TYPE_W+:MEM_IDX_W];
    cluster = int'(tag[TAG_W-3]);
    ok = !tag[TAG_W-2] || POWER_W'(table_now[tag_type].weight) <= room;
    ok &= 32'(first) < N_MEMS && pending[cluster][first] && type_of(cluster, int'(first)) == tag_type;
    ok &= !running[cluster];
    return ok;
  endfunction

  assign sched_state = u_sched.state_q;
  assign forming = sched_state > ST_FORM_SAME && sched_state <= ST_LAUNCH;
  assign members_ready = sched_state >= ST_FORM_ISSUE && sched_state <= ST_FORM_SIZE;
  assign headroom = sched_bus.budget - sched_bus.power;
  assign tags_fit = (!u_sched.u_scan.s3_valid_q || tag_holds(
      u_sched.u_scan.s3_checked, type_table, headroom, u_sched.pending_q, u_sched.running_q
  )) && (!u_sched.u_scan.s4_valid_q || tag_holds(
      u_sched.u_scan.s4_tag_q, type_table, headroom, u_sched.pending_q, u_sched.running_q
  )) && (!u_sched.u_scan.u_crit_cmp.valid1_q || tag_holds(
      u_sched.u_scan.u_crit_cmp.tag1_q, type_table, headroom, u_sched.pending_q, u_sched.running_q
  )) && (!u_sched.u_scan.u_crit_cmp.valid2_q || tag_holds(
      u_sched.u_scan.u_crit_cmp.tag2_q, type_table, headroom, u_sched.pending_q, u_sched.running_q
  )) && (!u_sched.u_scan.u_crit_cmp.valid_o || tag_holds(
      u_sched.u_scan.u_crit_cmp.tag_o, type_table, headroom, u_sched.pending_q, u_sched.running_q
  ));
  assign best_fits = !u_sched.best_found || u_sched.best_skip || u_sched.u_scan.best_q[TAG_W-2] && tag_holds(
      u_sched.u_scan.best_q, type_table, headroom, u_sched.pending_q, u_sched.running_q
  );
  // The scan may still drain after the end of a run, while the next run's
  // time estimate has only begun, which takes longer than any drain.
  logic time_idle;
  logic pipe_busy;
  logic [6:0] pipe_left;
  logic time_ahead;

  assign time_idle = u_sched.u_time.state_q == 2'd0 && !u_sched.u_time.done_q;
  assign pipe_busy = u_sched.u_scan.issue_q || u_sched.u_scan.draining_q;
  assign pipe_left = u_sched.u_scan.issue_q ? 7'(N_CLUSTERS + 8) - 7'(u_sched.u_scan.index_q) :
      7'd8 - 7'(u_sched.u_scan.wait_q);
  assign time_ahead = u_sched.u_time.state_q == 2'd1 && !u_sched.u_time.done_q &&
      7'(u_sched.u_time.index_q) + pipe_left <= 7'd31;
  assign scan_quiet = !(sched_state inside {ST_IDLE, 5'd5, ST_ABORT, 5'd1} && (time_idle || time_ahead));
  assign scan_idle = !u_sched.u_scan.issue_q && !u_sched.u_scan.draining_q && !u_sched.u_scan.s1_valid_q &&
      !u_sched.u_scan.s2_valid_q && !u_sched.u_scan.s3_valid_q && !u_sched.u_scan.s4_valid_q &&
      !u_sched.u_scan.u_crit_cmp.valid1_q && !u_sched.u_scan.u_crit_cmp.valid2_q &&
      !u_sched.u_scan.u_crit_cmp.valid_o;

  always_comb begin
    releasing_sum = '0;
    releasing_any = '0;
    for (int c = 0; c < N_CLUSTERS; c++) begin
      for (int s = 0; s < 2; s++) begin
        if (releasing_q[c][s]) begin
          releasing_sum[s] = releasing_sum[s] + POWER_W'(released_weight_q[c][s]);
          releasing_any[s] = 1'b1;
        end
      end
    end
  end

  // Weight multiples registered while a group forms
  assign best_weight = type_table[u_sched.best_type].weight;
  always_comb begin
    weights_ok = u_sched.u_form.form_weight_q == best_weight;
    if (sched_state > ST_FORM_COUNT) begin
      for (int k = 0; k < LANES; k++) begin
        weights_ok &= 32'(u_sched.u_form.weight_times_q[k]) == 32'(best_weight) * (k + 1);
      end
    end
    if (sched_state == ST_LAUNCH) begin
      weights_ok &= 32'(u_sched.launch_weight_q) == 32'(best_weight) * 32'(u_sched.group_size_q);
    end
  end

  always_comb begin
    best_pending = '0;
    best_typed   = '0;
    for (int c = 0; c < N_CLUSTERS; c++) begin
      if (32'(u_sched.best_cluster) == c) begin
        best_pending = u_sched.pending_q[c];
        for (int m = 0; m < N_MEMS; m++) begin
          best_typed[m] = type_of(c, m) == u_sched.best_type;
        end
      end
    end
  end

  always_comb begin
    members_ok = 1'b1;
    lanes_ok   = 1'b1;
    for (int k = 0; k < LANES; k++) begin
      if (32'(k) < 32'(u_sched.u_form.count_q)) begin
        members_ok &= 32'(u_sched.u_form.member_q[k]) < N_MEMS && u_sched.u_form.same_q[u_sched.u_form.member_q[k]];
        for (int j = 0; j < k; j++) begin
          members_ok &= u_sched.u_form.member_q[j] != u_sched.u_form.member_q[k];
        end
      end
      if (u_sched.lane_valid_q[k]) begin
        lanes_ok &= 32'(u_sched.lane_mem_q[k]) < N_MEMS && u_sched.u_form.same_q[u_sched.lane_mem_q[k]];
        for (int j = 0; j < k; j++) begin
          lanes_ok &= !u_sched.lane_valid_q[j] || u_sched.lane_mem_q[j] != u_sched.lane_mem_q[k];
        end
      end
    end
  end

  always_comb begin
    if (rst_n && !init_q) begin
      h_running : assert (u_sched.running_q == outstanding_q);
      h_release_part : assert (u_sched.u_power.release_sum == releasing_sum[0]);
      h_release : assert (u_sched.u_power.release_q == releasing_sum[1]);
      h_release_pending : assert (u_sched.u_power.release_stage_q == releasing_any);
      h_weights : assert (!forming || weights_ok);
      h_budget : assert (!u_sched.busy_q || u_sched.budget_q == sched_bus.budget);
      h_state_busy : assert (u_sched.busy_q == (sched_state != ST_IDLE) && sched_state <= ST_ABORT);
      h_scan_idle : assert (!pipe_busy || !scan_quiet);
      h_scan_drained : assert (pipe_busy || scan_idle);
      h_best_found : assert (sched_state < ST_FORM_SAME || sched_state > ST_LAUNCH || u_sched.best_found);
      h_time_idle : assert (sched_state < 5'd2 || sched_state > ST_LAUNCH || time_idle);
      h_scan_count : assert (u_sched.u_scan.wait_q <= 4'd7 && 32'(u_sched.u_scan.index_q) <= N_CLUSTERS);
      h_tags_fit : assert (sched_state != 5'd5 || tags_fit);
      h_best_fits : assert (sched_state < 5'd5 || sched_state > ST_LAUNCH || best_fits);
      h_fit_size :
      assert (sched_state <= 5'd8 || sched_state > ST_LAUNCH ||
                           32'(type_table[u_sched.best_type].weight) * 32'(u_sched.u_form.fit_size_q) <= 32'(headroom));
      h_first_taken :
      assert (sched_state <= ST_FORM_SAME || sched_state > ST_LAUNCH || u_sched.best_skip ||
                              (u_sched.u_form.same_q[u_sched.best_first] && 32'(u_sched.best_first) < N_MEMS &&
                               (sched_state <= ST_FORM_COUNT || u_sched.u_form.count_q != '0)));
      h_group_size :
      assert (sched_state != ST_LAUNCH || u_sched.best_skip ||
                             u_sched.group_size_q <= u_sched.u_form.fit_size_q || u_sched.group_size_q == 3'd1);
      h_same : assert (!forming || (u_sched.u_form.same_q & ~(best_pending & best_typed)) == '0);
      h_count : assert (sched_state <= ST_FORM_COUNT || !forming || 32'(u_sched.u_form.count_q) <= 32'(N_MEMS));
      h_members : assert (!members_ready || members_ok);
      h_lanes : assert (sched_state != ST_LAUNCH || u_sched.best_skip || lanes_ok);
    end
  end

  for (genvar c = 0; c < N_CLUSTERS; c++) begin : g_launch_check
    always_comb begin
      if (rst_n && !init_q && launch[c]) begin
        a_launch_single : assert (!outstanding_q[c]);
        a_launch_idle : assert (past_idle_q[c]);
        a_launch_fits : assert (SUM_W'(sched_bus.power) + SUM_W'(launch_weight[c]) <= SUM_W'(sched_bus.budget));
        a_launch_members : assert (lane_valid[c] != '0 && members_distinct[c] && members_typed[c]);
        a_launch_enabled : assert ((launch_members[c] & ~enabled_q[c]) == '0);
        a_launch_once : assert ((launch_members[c] & launched_q[c]) == '0);
      end
      if (rst_n && !init_q) begin
        h_weight : assert (!outstanding_q[c] || u_sched.group_weight_q[c] == held_weight_q[c]);
        h_pending : assert ((u_sched.pending_q[c] & ~(enabled_q[c] & ~launched_q[c])) == '0);
      end
    end
  end
`endif

endmodule
