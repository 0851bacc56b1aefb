// Central scheduler: group forming, launch within the power budget, run status.
module tj_sched
  import tj_pkg::*;
#(
    parameter int N_CLUSTERS = 2,
    parameter int N_MEMS = 4,
    parameter logic [MAX_CLUSTERS*MAX_MEMS*TYPE_W-1:0] TYPE_MAP = '0
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               boot_busy_i,
    input  logic                               fuse_busy_i,
    input  logic                               boot_done_i,
    input  logic                               release_i,
    input  logic              [N_CLUSTERS-1:0] link_error_i,
    output logic                               chain_taken_o,
    output logic                               link_error_o,
    output logic                               repair_done_o,
           tj_sched_if.sched                   ctl,
           tj_prog_if.march                    prog,
           tj_launch_if.sched                  launch       [N_CLUSTERS]
);

  // SIZES OF THE TIME AND WORK ESTIMATES
  localparam int G_W = 24;  // group time of one type, cycles
  localparam int E_W = 32;  // weight times group time
  localparam int R_W = 30;  // full-group time left in one cluster
  localparam int WC_W = 38;  // work left in one cluster
  localparam int WT_W = 44;  // work left in the whole run
  localparam int CMP_W = WT_W;  // comparator operands
  localparam int GROUP_W = WEIGHT_W + 2;  // weight of up to four memories
  localparam int CL_IDX_W = N_CLUSTERS > 1 ? $clog2(N_CLUSTERS) : 1;
  localparam int SHARE_CMPS = 3;  // group sizes 2 to 4
  localparam int NEED_CMPS = 4;  // group sizes 1 to 4
  localparam int FORM_CMPS = SHARE_CMPS + NEED_CMPS;

  // POLICY FIELDS
  localparam int POLICY_FIRST_COME = 0;  // lowest cluster first, largest group that fits
  localparam int POLICY_NO_SHARE = 1;  // no cap at the cluster's share of the budget
  localparam int POLICY_NO_NEED = 2;  // no raise to the size the cluster needs to finish in time
  localparam int POLICY_INDEX_ORDER = 3;  // serve clusters in index order

  typedef enum logic [4:0] {
    ST_IDLE,
    ST_PREP_TIME,
    ST_PREP_SUM,
    ST_PREP_TOTAL,
    ST_SCAN,
    ST_SCAN_WAIT,
    ST_FORM_SAME,
    ST_FORM_COUNT,
    ST_FORM_QUOT,
    ST_FORM_OTHER,
    ST_FORM_NEED,
    ST_FORM_ISSUE,
    ST_FORM_CMP,
    ST_FORM_SIZE,
    ST_LAUNCH,
    ST_ABORT
  } state_e;

  // LAUNCH INTERFACE ARRAY
  logic        [N_CLUSTERS-1:0]                cl_idle;
  logic        [N_CLUSTERS-1:0]                cl_done;
  verdict_e    [N_CLUSTERS-1:0][    LANES-1:0] cl_verdict;
  logic        [N_CLUSTERS-1:0]                cl_result_ack;
  logic        [N_CLUSTERS-1:0]                cl_result_refused;
  mem_result_t [N_CLUSTERS-1:0]                cl_result;
  logic        [N_CLUSTERS-1:0]                result_pulse;
  logic        [N_CLUSTERS-1:0]                launch_pulse;
  logic        [N_CLUSTERS-1:0]                mark_pulse;
  logic        [N_CLUSTERS-1:0][MEM_IDX_W-1:0] mark_mem;
  verdict_e                                    mark_verdict;
  logic        [     LANES-1:0]                lane_valid_q;
  logic        [     LANES-1:0][MEM_IDX_W-1:0] lane_mem_q;
  type_entry_t                                 group_entry;
  logic                                        clear_q;
  logic        [ MEM_IDX_W-1:0]                result_mem_q;

  // RUN STATE
  state_e                                      state_q;
  logic                                        busy_q;
  logic                                        done_q;
  logic                                        abort_q;
  logic                                        repair_done_q;
  logic                                        run_start;
  phase_sel_t                                  phases_q;
  logic        [   POWER_W-1:0]                budget_q;
  logic        [APB_DATA_W-1:0]                policy_q;
  logic        [           5:0]                index_q;  // memory or cluster in the prep steps

  // POWER
  logic        [N_CLUSTERS-1:0]                running_q;
  logic        [N_CLUSTERS-1:0][  GROUP_W-1:0] group_weight_q;
  logic        [   POWER_W-1:0]                active_q;
  logic        [   POWER_W-1:0]                peak_q;
  logic                                        release_pending;
  logic                                        any_fail_q;

  // ESTIMATES
  logic                                        time_done;
  logic        [     TYPES-1:0][      G_W-1:0] gtime_q;
  logic        [     TYPES-1:0][      E_W-1:0] gwork_q;
  logic        [N_CLUSTERS-1:0][   N_MEMS-1:0] pending_q;
  logic        [N_CLUSTERS-1:0][      R_W-1:0] full_time_q;
  logic        [N_CLUSTERS-1:0][     WC_W-1:0] work_q;
  logic        [      WT_W-1:0]                work_all_q;
  logic        [APB_DATA_W-1:0]                cycles_q;

  // SCAN RESULT
  logic                                        scan_start;
  logic                                        scan_done;
  logic                                        best_found;
  logic                                        best_skip;
  logic        [  CL_IDX_W-1:0]                best_cluster;
  logic        [ MEM_IDX_W-1:0]                best_first;
  logic        [    TYPE_W-1:0]                best_type;

  // GROUP FORMING
  logic                                        form_ready;
  logic        [           2:0]                size_pick;
  logic        [           2:0]                group_size_q;
  logic        [   GROUP_W-1:0]                launch_weight_q;
  logic        [    N_MEMS-1:0]                taken;
  logic                                        drop_full;
  logic        [       G_W-1:0]                form_gtime_q;
  logic        [       E_W-1:0]                form_gwork_q;
  logic        [       E_W+1:0]                form_gwork3_q;

  // LAUNCH AND SKIP
  logic        [   POWER_W-1:0]                launch_add;
  logic                                        do_launch;
  logic                                        do_skip;
  logic                                        launch_idle_q;
  logic                                        run_end;
  logic        [N_CLUSTERS-1:0]                abort_mark;

  // RESULT READ
  logic                                        result_ack;
  logic                                        result_refused;
  mem_result_t                                 result_data;

  assign run_start = ctl.start && !busy_q;

  // GROUP TIME PER TYPE
  tj_sched_time #(
      .G_W(G_W),
      .E_W(E_W)
  ) u_time (
      .clk          (clk),
      .rst_n        (rst_n),
      .start_i      (ctl.start && state_q == ST_IDLE),
      .section_sel_i({ctl.phases.verify, ctl.phases.array, ctl.phases.spare}),
      .prog         (prog),
      .type_table_i (ctl.type_table),
      .done_o       (time_done),
      .gtime_o      (gtime_q),
      .gwork_o      (gwork_q)
  );

  // CLUSTER SIGNALS
  for (genvar c = 0; c < N_CLUSTERS; c++) begin : g_launch
    assign launch[c].launch = launch_pulse[c];
    assign launch[c].lane_valid = lane_valid_q;
    assign launch[c].lane_mem = lane_mem_q;
    assign launch[c].entry = group_entry;
    assign launch[c].phases = phases_q;
    assign launch[c].abort = abort_q && running_q[c];
    assign launch[c].clear = clear_q;
    assign launch[c].mark = mark_pulse[c];
    assign launch[c].mark_mem = mark_mem[c];
    assign launch[c].mark_verdict = mark_verdict;
    assign launch[c].result_req = result_pulse[c];
    assign launch[c].result_mem = result_mem_q;
    assign cl_idle[c] = launch[c].idle;
    assign cl_done[c] = launch[c].done;
    assign cl_verdict[c] = launch[c].verdict;
    assign cl_result_ack[c] = launch[c].result_ack;
    assign cl_result_refused[c] = launch[c].result_refused;
    assign cl_result[c] = launch[c].result;
  end

  assign group_entry = ctl.type_table[best_type];

  // CLUSTER SCAN
  assign scan_start  = state_q == ST_SCAN;

  tj_sched_scan #(
      .N_CLUSTERS(N_CLUSTERS),
      .N_MEMS    (N_MEMS),
      .TYPE_MAP  (TYPE_MAP),
      .CL_IDX_W  (CL_IDX_W),
      .G_W       (G_W),
      .R_W       (R_W),
      .WT_W      (WT_W),
      .CMP_W     (CMP_W)
  ) u_scan (
      .clk              (clk),
      .rst_n            (rst_n),
      .start_i          (scan_start),
      .running_i        (running_q),
      .idle_i           (cl_idle),
      .pending_i        (pending_q),
      .single_i         (phases_q.diag),
      .release_pending_i(release_pending),
      .full_time_i      (full_time_q),
      .gtime_i          (gtime_q),
      .type_table_i     (ctl.type_table),
      .budget_i         (budget_q),
      .active_i         (active_q),
      .work_all_i       (work_all_q),
      .crit_order_i     (!policy_q[POLICY_INDEX_ORDER] && !policy_q[POLICY_FIRST_COME]),
      .done_o           (scan_done),
      .found_o          (best_found),
      .skip_o           (best_skip),
      .cluster_o        (best_cluster),
      .first_o          (best_first),
      .type_o           (best_type)
  );

  // GROUP FORMING
  tj_sched_form #(
      .N_CLUSTERS(N_CLUSTERS),
      .N_MEMS    (N_MEMS),
      .TYPE_MAP  (TYPE_MAP),
      .CL_IDX_W  (CL_IDX_W),
      .G_W       (G_W),
      .E_W       (E_W),
      .R_W       (R_W),
      .WC_W      (WC_W),
      .WT_W      (WT_W),
      .CMP_W     (CMP_W),
      .GROUP_W   (GROUP_W),
      .SHARE_CMPS(SHARE_CMPS),
      .NEED_CMPS (NEED_CMPS)
  ) u_form (
      .clk            (clk),
      .rst_n          (rst_n),
      .same_i         (state_q == ST_FORM_SAME),
      .count_i        (state_q == ST_FORM_COUNT),
      .quot_i         (state_q == ST_FORM_QUOT),
      .other_i        (state_q == ST_FORM_OTHER),
      .need_i         (state_q == ST_FORM_NEED),
      .issue_i        (state_q == ST_FORM_ISSUE),
      .size_i         (state_q == ST_FORM_SIZE),
      .best_cluster_i (best_cluster),
      .best_first_i   (best_first),
      .best_type_i    (best_type),
      .best_skip_i    (best_skip),
      .weight_i       (group_entry.weight),
      .pending_i      (pending_q),
      .gtime_i        (gtime_q),
      .gwork_i        (gwork_q),
      .full_time_i    (full_time_q),
      .work_i         (work_q),
      .work_all_i     (work_all_q),
      .budget_i       (budget_q),
      .active_i       (active_q),
      .no_share_i     (policy_q[POLICY_NO_SHARE] || policy_q[POLICY_FIRST_COME]),
      .no_need_i      (policy_q[POLICY_NO_NEED] || policy_q[POLICY_FIRST_COME]),
      .single_i       (phases_q.diag),
      .ready_o        (form_ready),
      .size_o         (size_pick),
      .group_size_o   (group_size_q),
      .lane_valid_o   (lane_valid_q),
      .lane_mem_o     (lane_mem_q),
      .launch_weight_o(launch_weight_q),
      .taken_o        (taken),
      .drop_full_o    (drop_full),
      .form_gtime_o   (form_gtime_q),
      .form_gwork_o   (form_gwork_q),
      .form_gwork3_o  (form_gwork3_q)
  );

  // LAUNCH AND SKIP
  // The chosen cluster must have been idle in the cycle before the launch,
  // that is with no group outstanding and its program copy current, or with
  // its link down (the port then completes the group at once). A cluster
  // whose copy is still on the link takes no launch, and the next scan
  // waits for it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      launch_idle_q <= 1'b0;
    end else begin
      launch_idle_q <= 1'b0;
      for (int c = 0; c < N_CLUSTERS; c++) begin
        if (best_cluster == CL_IDX_W'(c)) begin
          launch_idle_q <= cl_idle[c];
        end
      end
    end
  end

  assign do_launch = state_q == ST_LAUNCH && !best_skip && !abort_q && launch_idle_q;
  assign do_skip = state_q == ST_LAUNCH && best_skip && !abort_q;
  assign launch_add = do_launch ? POWER_W'(launch_weight_q) : '0;
  assign run_end = pending_q == '0 && running_q == '0 && !release_pending;

  always_comb begin
    abort_mark = '0;
    for (int c = 0; c < N_CLUSTERS; c++) begin
      abort_mark[c] = state_q == ST_ABORT && !running_q[c] && pending_q[c] != '0;
    end
  end

  always_comb begin
    launch_pulse = '0;
    mark_pulse   = abort_mark;
    mark_verdict = do_skip ? VERDICT_SKIPPED : VERDICT_ABORTED;
    for (int c = 0; c < N_CLUSTERS; c++) begin
      mark_mem[c] = vec_ops#(N_MEMS)::first_set(pending_q[c]);
      if (best_cluster == CL_IDX_W'(c)) begin
        launch_pulse[c] = do_launch;
        if (do_skip) begin
          mark_pulse[c] = 1'b1;
          mark_mem[c]   = best_first;
        end
      end
    end
  end

  // SEQUENCE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q  <= ST_IDLE;
      busy_q   <= 1'b0;
      done_q   <= 1'b0;
      abort_q  <= 1'b0;
      clear_q  <= 1'b0;
      phases_q <= '0;
      budget_q <= '0;
      policy_q <= '0;
      index_q  <= '0;
    end else begin
      done_q  <= 1'b0;
      clear_q <= 1'b0;

      if (ctl.abort_cmd && busy_q) begin
        abort_q <= 1'b1;
      end

      unique case (state_q)
        ST_IDLE: begin
          if (ctl.start) begin
            state_q  <= ST_PREP_TIME;
            busy_q   <= 1'b1;
            abort_q  <= 1'b0;
            clear_q  <= 1'b1;
            phases_q <= ctl.phases;
            budget_q <= ctl.budget;
            policy_q <= ctl.policy;
            index_q  <= '0;
          end
        end

        ST_PREP_TIME: begin
          index_q <= '0;
          if (time_done) begin
            state_q <= ST_PREP_SUM;
          end
        end

        // One extra cycle at the end of each prep step drains its adder stage.
        ST_PREP_SUM: begin
          index_q <= index_q + 1'b1;
          if (index_q == 6'(N_MEMS)) begin
            state_q <= ST_PREP_TOTAL;
            index_q <= '0;
          end
        end

        // The work left reaches its register two cycles after the last
        // cluster's total is read, and the first scan takes it at its start.
        ST_PREP_TOTAL: begin
          index_q <= index_q + 1'b1;
          if (index_q == 6'(N_CLUSTERS + 1)) begin
            state_q <= ST_SCAN;
          end
        end

        // Scan, then form a group for the best cluster
        ST_SCAN: begin
          state_q <= ST_SCAN_WAIT;
        end

        ST_SCAN_WAIT: begin
          if (scan_done) begin
            state_q <= best_found ? ST_FORM_SAME : ST_SCAN;
          end
        end

        ST_FORM_SAME: begin
          state_q <= ST_FORM_COUNT;
        end

        ST_FORM_COUNT: begin
          state_q <= ST_FORM_QUOT;
        end

        ST_FORM_QUOT: begin
          state_q <= ST_FORM_OTHER;
        end

        ST_FORM_OTHER: begin
          state_q <= ST_FORM_NEED;
        end

        ST_FORM_NEED: begin
          state_q <= ST_FORM_ISSUE;
        end

        ST_FORM_ISSUE: begin
          state_q <= ST_FORM_CMP;
        end

        ST_FORM_CMP: begin
          if (form_ready) begin
            state_q <= ST_FORM_SIZE;
          end
        end

        ST_FORM_SIZE: begin
          state_q <= size_pick == '0 ? ST_SCAN : ST_LAUNCH;
        end

        ST_LAUNCH: begin
          state_q <= ST_SCAN;
        end

        ST_ABORT: begin
          if (run_end) begin
            state_q <= ST_IDLE;
            busy_q  <= 1'b0;
            done_q  <= 1'b1;
          end
        end

        default: state_q <= ST_IDLE;
      endcase

      // Abort, and the end of a run. The end comes last so that an abort in
      // the cycle a run ends naturally gives that run its one end.
      if (abort_q && busy_q && state_q != ST_IDLE && state_q != ST_ABORT) begin
        state_q <= ST_ABORT;
      end
      if (busy_q && state_q inside {ST_SCAN, ST_SCAN_WAIT} && run_end) begin
        state_q <= ST_IDLE;
        busy_q  <= 1'b0;
        done_q  <= 1'b1;
      end
    end
  end

  // POWER ACCOUNTING
  tj_sched_power #(
      .N_CLUSTERS(N_CLUSTERS),
      .GROUP_W   (GROUP_W)
  ) u_power (
      .clk              (clk),
      .rst_n            (rst_n),
      .clear_i          (run_start),
      .launch_i         (launch_pulse),
      .launch_weight_i  (launch_weight_q),
      .lane_valid_i     (lane_valid_q),
      .launch_add_i     (launch_add),
      .done_i           (cl_done),
      .verdict_i        (cl_verdict),
      .running_o        (running_q),
      .group_weight_o   (group_weight_q),
      .active_o         (active_q),
      .peak_o           (peak_q),
      .release_pending_o(release_pending),
      .any_fail_o       (any_fail_q)
  );

  // PENDING MEMORIES AND ESTIMATES
  tj_sched_pending #(
      .N_CLUSTERS(N_CLUSTERS),
      .N_MEMS    (N_MEMS),
      .TYPE_MAP  (TYPE_MAP),
      .CL_IDX_W  (CL_IDX_W),
      .G_W       (G_W),
      .E_W       (E_W),
      .R_W       (R_W),
      .WC_W      (WC_W),
      .WT_W      (WT_W)
  ) u_pending (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear_i      (run_start),
      .enable_i     (ctl.enable),
      .busy_i       (busy_q),
      .prep_sum_i   (state_q == ST_PREP_SUM),
      .prep_total_i (state_q == ST_PREP_TOTAL),
      .index_i      (index_q),
      .gtime_i      (gtime_q),
      .gwork_i      (gwork_q),
      .launch_i     (do_launch),
      .skip_i       (do_skip),
      .drop_full_i  (drop_full),
      .cluster_i    (best_cluster),
      .taken_i      (taken),
      .group_size_i (group_size_q),
      .form_gtime_i (form_gtime_q),
      .form_gwork_i (form_gwork_q),
      .form_gwork3_i(form_gwork3_q),
      .active_i     (active_q),
      .abort_mark_i (abort_mark),
      .pending_o    (pending_q),
      .full_time_o  (full_time_q),
      .work_o       (work_q),
      .work_all_o   (work_all_q),
      .cycles_o     (cycles_q)
  );

  // RESULT READ
  tj_sched_result #(
      .N_CLUSTERS(N_CLUSTERS)
  ) u_result (
      .clk      (clk),
      .rst_n    (rst_n),
      .req_i    (ctl.result_req),
      .cluster_i(ctl.result_cluster),
      .mem_i    (ctl.result_mem),
      .ack_o    (result_ack),
      .refused_o(result_refused),
      .data_o   (result_data),
      .req_o    (result_pulse),
      .mem_o    (result_mem_q),
      .ack_i    (cl_result_ack),
      .refused_i(cl_result_refused),
      .result_i (cl_result)
  );

  // STATUS
  assign ctl.busy = busy_q;
  assign ctl.done = done_q;
  assign ctl.any_fail = any_fail_q;
  assign ctl.power = active_q;
  assign ctl.peak = peak_q;
  assign ctl.cycles = cycles_q;
  assign ctl.boot_busy = boot_busy_i;
  assign ctl.fuse_busy = fuse_busy_i;
  assign ctl.result_ack = result_ack;
  assign ctl.result_refused = result_refused;
  assign ctl.result_data = result_data;

  // HUB STATUS
  // A loader or fuse pass owns every cluster's chain while it is busy.
  assign chain_taken_o = boot_busy_i || fuse_busy_i;
  assign link_error_o = link_error_i != '0;

  // The loader's done and CTRL.RELEASE both raise repair done, and only reset clears it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      repair_done_q <= 1'b0;
    end else if (release_i || boot_done_i) begin
      repair_done_q <= 1'b1;
    end
  end

  assign repair_done_o = repair_done_q;
endmodule
