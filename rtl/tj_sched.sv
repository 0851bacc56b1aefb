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
  localparam int COUNT_W = $clog2(MAX_MEMS + 1);
  localparam int CL_IDX_W = N_CLUSTERS > 1 ? $clog2(N_CLUSTERS) : 1;
  localparam int SHARE_CMPS = 3;  // group sizes 2 to 4
  localparam int NEED_CMPS = 4;  // group sizes 1 to 4
  localparam int FORM_CMPS = SHARE_CMPS + NEED_CMPS;
  localparam int RELEASE_PART = 8;  // clusters per partial release sum
  localparam int RELEASE_PARTS = (N_CLUSTERS + RELEASE_PART - 1) / RELEASE_PART;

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

  localparam logic [MAX_CLUSTERS-1:0][MAX_MEMS-1:0][TYPE_W-1:0] TYPE_GRID = TYPE_MAP;

  // Lowest set bit isolated and then encoded, with no priority chain
  function automatic logic [MEM_IDX_W-1:0] first_set(logic [N_MEMS-1:0] vec);
    logic [N_MEMS-1:0] lowest;
    logic [MEM_IDX_W-1:0] index;
    lowest = vec & (~vec + 1'b1);
    index  = '0;
    for (int m = 0; m < N_MEMS; m++) begin
      index = index | (lowest[m] ? MEM_IDX_W'(m) : '0);
    end
    return index;
  endfunction

  function automatic logic [COUNT_W-1:0] count_ones(logic [N_MEMS-1:0] vec);
    logic [COUNT_W-1:0] count;
    count = '0;
    for (int m = 0; m < N_MEMS; m++) begin
      count = count + COUNT_W'(vec[m]);
    end
    return count;
  endfunction

  // Groups of three for up to 32 memories, found by comparison to avoid a divide
  function automatic logic [COUNT_W-1:0] groups_of_three(logic [COUNT_W-1:0] count);
    logic [COUNT_W-1:0] groups;
    groups = '0;
    for (int g = 0; g < (MAX_MEMS + 2) / 3; g++) begin
      if (32'(count) > 3 * g) begin
        groups = COUNT_W'(g + 1);
      end
    end
    return groups;
  endfunction

  // LAUNCH INTERFACE ARRAY
  logic        [   N_CLUSTERS-1:0]                     cl_idle;
  logic        [   N_CLUSTERS-1:0]                     cl_done;
  verdict_e    [   N_CLUSTERS-1:0][    LANES-1:0]      cl_verdict;
  logic        [   N_CLUSTERS-1:0]                     cl_result_ack;
  logic        [   N_CLUSTERS-1:0]                     cl_result_refused;
  mem_result_t [   N_CLUSTERS-1:0]                     cl_result;
  logic        [   N_CLUSTERS-1:0]                     result_pulse;
  logic        [   N_CLUSTERS-1:0]                     launch_pulse;
  logic        [   N_CLUSTERS-1:0]                     mark_pulse;
  logic        [   N_CLUSTERS-1:0][MEM_IDX_W-1:0]      mark_mem;
  verdict_e                                            mark_verdict;
  logic        [        LANES-1:0]                     lane_valid_q;
  logic        [        LANES-1:0][MEM_IDX_W-1:0]      lane_mem_q;
  type_entry_t                                         group_entry;
  logic                                                clear_q;
  logic        [    MEM_IDX_W-1:0]                     result_mem_q;

  // RUN STATE
  state_e                                              state_q;
  logic                                                busy_q;
  logic                                                done_q;
  logic                                                abort_q;
  logic                                                any_fail_q;
  logic                                                repair_done_q;
  phase_sel_t                                          phases_q;
  logic        [      POWER_W-1:0]                     budget_q;
  logic        [   APB_DATA_W-1:0]                     policy_q;
  logic        [   APB_DATA_W-1:0]                     cycles_q;
  logic        [   N_CLUSTERS-1:0][   N_MEMS-1:0]      pending_q;
  logic        [   N_CLUSTERS-1:0]                     running_q;
  logic        [   N_CLUSTERS-1:0][  GROUP_W-1:0]      group_weight_q;
  logic        [   N_CLUSTERS-1:0][    LANES-1:0]      group_lanes_q;
  logic        [      POWER_W-1:0]                     active_q;
  logic        [      POWER_W-1:0]                     peak_q;
  logic        [      POWER_W-1:0]                     release_q;
  logic        [RELEASE_PARTS-1:0][  POWER_W-1:0]      release_part_q;
  logic        [              1:0]                     release_stage_q;  // a release in each stage
  logic                                                release_pending;
  logic        [              5:0]                     index_q;  // memory or cluster in the prep steps

  // ESTIMATES
  logic                                                time_done;
  logic        [        TYPES-1:0][      G_W-1:0]      gtime_q;
  logic        [        TYPES-1:0][      E_W-1:0]      gwork_q;
  logic        [   N_CLUSTERS-1:0][      R_W-1:0]      full_time_q;
  logic        [   N_CLUSTERS-1:0][     WC_W-1:0]      work_q;
  logic        [   N_CLUSTERS-1:0][    TYPES-1:0][1:0] quarter_q;  // memories seen per type, modulo four
  logic        [         WT_W-1:0]                     work_total_q;
  logic        [         WT_W-1:0]                     work_running_q;
  logic        [         WT_W-1:0]                     work_all_q;

  // SCAN RESULT
  logic                                                scan_start;
  logic                                                scan_done;
  logic                                                best_found;
  logic                                                best_skip;
  logic        [     CL_IDX_W-1:0]                     best_cluster;
  logic        [    MEM_IDX_W-1:0]                     best_first;
  logic        [       TYPE_W-1:0]                     best_type;

  // GROUP FORMING
  logic        [       N_MEMS-1:0]                     same_q;
  logic        [      COUNT_W-1:0]                     count_q;
  logic        [        LANES-1:0][MEM_IDX_W-1:0]      member_q;
  logic        [              3:0][  COUNT_W-1:0]      quot_q;  // groups needed with sizes 1 to 4
  logic        [          R_W-1:0]                     other_time_q;
  logic        [          R_W-1:0]                     own_time_q;
  logic        [      COUNT_W-1:0]                     full_groups;  // groups of four
  logic        [          R_W-1:0]                     best_full_q;
  logic        [         WC_W-1:0]                     best_work_q;
  logic        [     WEIGHT_W-1:0]                     form_weight_q;
  logic        [          G_W-1:0]                     form_gtime_q;
  logic        [          E_W-1:0]                     form_gwork_q;
  logic        [          E_W+1:0]                     form_gwork3_q;
  logic        [        LANES-1:0][  GROUP_W-1:0]      weight_times_q;  // weight times 1 to 4
  logic        [      GROUP_W-1:0]                     launch_weight_q;
  logic        [              2:0]                     fit_size_q;
  logic        [    NEED_CMPS-1:0][      R_W+1:0]      need_time_q;
  logic        [    FORM_CMPS-1:0]                     form_le;
  logic        [    FORM_CMPS-1:0]                     form_valid;
  logic        [              2:0]                     group_size_q;
  logic        [              2:0]                     share_size;
  logic        [              2:0]                     need_size;
  logic        [              2:0]                     size_pick;
  logic        [       N_MEMS-1:0]                     taken;
  logic                                                drop_full;
  logic        [      POWER_W-1:0]                     launch_add;
  logic                                                do_launch;
  logic                                                do_skip;
  logic                                                run_end;
  logic        [   N_CLUSTERS-1:0]                     abort_mark;
  logic        [       N_MEMS-1:0]                     same_next;

  // DEFERRED ESTIMATE UPDATE
  logic                                                take_q;  // launch or skip of the last cycle
  logic                                                take_launch_q;
  logic        [   N_CLUSTERS-1:0]                     take_cluster_q;
  logic                                                take_drop_q;
  logic        [          E_W+2:0]                     taken_work_q;

  // PREP LOOKUP
  logic        [    MEM_IDX_W-1:0]                     prep_index;
  logic        [   N_CLUSTERS-1:0]                     prep_hit;
  logic        [   N_CLUSTERS-1:0][   TYPE_W-1:0]      prep_type;
  logic                                                prep_issue;
  logic                                                prep_add_q;
  logic        [   N_CLUSTERS-1:0][      E_W-1:0]      prep_work_q;
  logic        [   N_CLUSTERS-1:0][      G_W-1:0]      prep_time_q;
  logic                                                total_add_q;
  logic        [         WC_W-1:0]                     total_work_q;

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

  // MEMORY AT THE PREP INDEX
  // index_q stays below N_MEMS in ST_PREP_SUM, so its low bits pick the memory.
  assign prep_index = index_q[MEM_IDX_W-1:0];

  for (genvar c = 0; c < N_CLUSTERS; c++) begin : g_prep
    logic [MAX_MEMS-1:0] pending_wide;
    assign pending_wide = MAX_MEMS'(pending_q[c]);
    assign prep_hit[c]  = pending_wide[prep_index];
    assign prep_type[c] = TYPE_GRID[c][prep_index];
  end

  // SAME-TYPE MEMORIES OF THE BEST CLUSTER
  logic [  N_MEMS-1:0]             best_pending;
  logic [MAX_MEMS-1:0][TYPE_W-1:0] best_types;

  always_comb begin
    best_pending = '0;
    best_types   = '0;
    for (int c = 0; c < N_CLUSTERS; c++) begin
      if (best_cluster == CL_IDX_W'(c)) begin
        best_pending = pending_q[c];
        best_types   = TYPE_GRID[c];
      end
    end
    for (int m = 0; m < N_MEMS; m++) begin
      same_next[m] = best_pending[m] && best_types[m] == best_type;
    end
  end

  // FORM COMPARATORS
  logic [FORM_CMPS-1:0][CMP_W-1:0] form_a;
  logic [FORM_CMPS-1:0][CMP_W-1:0] form_b;
  logic [FORM_CMPS-1:0][CMP_W-1:0] form_c;
  logic [FORM_CMPS-1:0][CMP_W-1:0] form_d;

  always_comb begin
    for (int k = 0; k < SHARE_CMPS; k++) begin
      form_a[k] = CMP_W'(weight_times_q[k+1]);
      form_b[k] = work_all_q;
      form_c[k] = CMP_W'(budget_q);
      form_d[k] = CMP_W'(best_work_q);
    end
    for (int k = 0; k < NEED_CMPS; k++) begin
      form_a[SHARE_CMPS+k] = CMP_W'(need_time_q[k]);
      form_b[SHARE_CMPS+k] = CMP_W'(budget_q);
      form_c[SHARE_CMPS+k] = work_all_q;
      form_d[SHARE_CMPS+k] = CMP_W'(1);
    end
  end

  for (genvar k = 0; k < FORM_CMPS; k++) begin : g_form_cmp
    logic unused_tag;
    tj_sched_cmp #(
        .OP_W (CMP_W),
        .TAG_W(1)
    ) u_cmp (
        .clk    (clk),
        .rst_n  (rst_n),
        .valid_i(state_q == ST_FORM_ISSUE),
        .a_i    (form_a[k]),
        .b_i    (form_b[k]),
        .c_i    (form_c[k]),
        .d_i    (form_d[k]),
        .tag_i  (1'b0),
        .valid_o(form_valid[k]),
        .le_o   (form_le[k]),
        .tag_o  (unused_tag)
    );
  end

  // GROUP SIZE
  always_comb begin
    share_size = 3'd1;
    for (int k = 0; k < SHARE_CMPS; k++) begin
      if (form_le[k]) begin
        share_size = 3'(k + 2);
      end
    end
    need_size = 3'd4;
    for (int k = NEED_CMPS - 1; k >= 0; k--) begin
      if (form_le[SHARE_CMPS+k]) begin
        need_size = 3'(k + 1);
      end
    end
    if (policy_q[POLICY_NO_SHARE] || policy_q[POLICY_FIRST_COME]) begin
      share_size = 3'd4;
    end
    if (policy_q[POLICY_NO_NEED] || policy_q[POLICY_FIRST_COME]) begin
      need_size = 3'd1;
    end
    size_pick = share_size > need_size ? share_size : need_size;
    if (32'(size_pick) > 32'(count_q)) begin
      size_pick = 3'(count_q);
    end
    if (size_pick > fit_size_q) begin
      size_pick = fit_size_q;
    end
    if (phases_q.diag || best_skip) begin
      size_pick = 3'd1;
    end
  end

  // LAUNCH AND SKIP
  always_comb begin
    taken = '0;
    for (int k = 0; k < LANES; k++) begin
      for (int m = 0; m < N_MEMS; m++) begin
        taken[m] = taken[m] | (3'(k) < group_size_q && member_q[k] == MEM_IDX_W'(m));
      end
    end
  end

  // A group takes the last partial group of its type when it holds at least
  // the remainder, and then one full-group time leaves the cluster.
  assign drop_full = 32'(group_size_q) >= 32'(2'(count_q - 1'b1)) + 1;
  assign do_launch = state_q == ST_LAUNCH && !best_skip && !abort_q;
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
      mark_mem[c] = first_set(pending_q[c]);
      if (best_cluster == CL_IDX_W'(c)) begin
        launch_pulse[c] = do_launch;
        if (do_skip) begin
          mark_pulse[c] = 1'b1;
          mark_mem[c]   = best_first;
        end
      end
    end
  end

  assign full_groups = (count_q + COUNT_W'(3)) >> 2;

  // SEQUENCE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q         <= ST_IDLE;
      busy_q          <= 1'b0;
      done_q          <= 1'b0;
      abort_q         <= 1'b0;
      clear_q         <= 1'b0;
      phases_q        <= '0;
      budget_q        <= '0;
      policy_q        <= '0;
      index_q         <= '0;
      same_q          <= '0;
      count_q         <= '0;
      member_q        <= '0;
      quot_q          <= '0;
      own_time_q      <= '0;
      other_time_q    <= '0;
      fit_size_q      <= '0;
      group_size_q    <= '0;
      lane_valid_q    <= '0;
      lane_mem_q      <= '0;
      best_full_q     <= '0;
      best_work_q     <= '0;
      form_weight_q   <= '0;
      form_gtime_q    <= '0;
      form_gwork_q    <= '0;
      form_gwork3_q   <= '0;
      weight_times_q  <= '0;
      launch_weight_q <= '0;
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

        ST_PREP_TOTAL: begin
          index_q <= index_q + 1'b1;
          if (index_q == 6'(N_CLUSTERS)) begin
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

        // The best candidate holds still while forming, so its estimates are registered once here.
        ST_FORM_SAME: begin
          state_q       <= ST_FORM_COUNT;
          same_q        <= same_next;
          form_weight_q <= group_entry.weight;
          form_gtime_q  <= gtime_q[best_type];
          form_gwork_q  <= gwork_q[best_type];
          for (int c = 0; c < N_CLUSTERS; c++) begin
            if (best_cluster == CL_IDX_W'(c)) begin
              best_full_q <= full_time_q[c];
              best_work_q <= work_q[c];
            end
          end
        end

        ST_FORM_COUNT: begin
          state_q       <= ST_FORM_QUOT;
          count_q       <= count_ones(same_q);
          member_q[0]   <= first_set(same_q);
          member_q[1]   <= first_set(same_q & ~(N_MEMS'(1) << first_set(same_q)));
          form_gwork3_q <= (E_W + 2)'(form_gwork_q) + ((E_W + 2)'(form_gwork_q) << 1);
          for (int k = 0; k < LANES; k++) begin
            weight_times_q[k] <= GROUP_W'(form_weight_q) * GROUP_W'(k + 1);
          end
        end

        ST_FORM_QUOT: begin
          state_q     <= ST_FORM_OTHER;
          quot_q[0]   <= count_q;
          quot_q[1]   <= (count_q + 1'b1) >> 1;
          quot_q[2]   <= groups_of_three(count_q);
          quot_q[3]   <= full_groups;
          own_time_q  <= R_W'(form_gtime_q) * R_W'(full_groups);
          member_q[2] <= first_set(same_q & ~(N_MEMS'(1) << member_q[0]) & ~(N_MEMS'(1) << member_q[1]));
          fit_size_q  <= '0;
          for (int k = 0; k < LANES; k++) begin
            if (POWER_W'(weight_times_q[k]) <= budget_q - active_q) begin
              fit_size_q <= 3'(k + 1);
            end
          end
        end

        ST_FORM_OTHER: begin
          state_q <= ST_FORM_NEED;
          other_time_q <= best_full_q > own_time_q ? best_full_q - own_time_q : '0;
          member_q[3] <= first_set(
              same_q & ~(N_MEMS'(1) << member_q[0]) & ~(N_MEMS'(1) << member_q[1]) & ~(N_MEMS'(1) << member_q[2])
          );
        end

        ST_FORM_NEED: begin
          state_q <= ST_FORM_ISSUE;
        end

        ST_FORM_ISSUE: begin
          state_q <= ST_FORM_CMP;
        end

        ST_FORM_CMP: begin
          if (&form_valid) begin
            state_q <= ST_FORM_SIZE;
          end
        end

        ST_FORM_SIZE: begin
          group_size_q <= size_pick;
          lane_mem_q   <= member_q;
          lane_valid_q <= '0;
          for (int k = 0; k < LANES; k++) begin
            lane_valid_q[k] <= 3'(k) < size_pick;
          end
          launch_weight_q <= '0;
          for (int k = 0; k < LANES; k++) begin
            if (size_pick == 3'(k + 1)) begin
              launch_weight_q <= weight_times_q[k];
            end
          end
          if (best_skip) begin
            lane_mem_q[0] <= best_first;
          end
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

  // NEED OPERANDS
  // Time of the cluster if the current type runs in groups of k and the rest in full groups.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      need_time_q <= '0;
    end else if (state_q == ST_FORM_NEED) begin
      for (int k = 0; k < NEED_CMPS; k++) begin
        need_time_q[k] <= (R_W + 2)'(quot_q[k]) * (R_W + 2)'(form_gtime_q) + (R_W + 2)'(other_time_q);
      end
    end
  end

  // POWER ACCOUNTING
  // Weights of finished groups are summed in two registered stages, eight
  // clusters to a partial sum, and leave the active power the cycle after the
  // second. The late release only delays launches.
  logic [RELEASE_PARTS-1:0][RELEASE_PART-1:0][POWER_W-1:0] release_terms;
  logic [RELEASE_PARTS-1:0][POWER_W-1:0] release_part;
  logic [RELEASE_PART-1:0][POWER_W-1:0] release_parts;  // a tree of the same shape
  logic [POWER_W-1:0] release_sum;
  logic [POWER_W-1:0] active_next;

  // Pairwise sum of a power-of-two count of terms, so the adders form a tree
  function automatic logic [POWER_W-1:0] tree_sum(logic [RELEASE_PART-1:0][POWER_W-1:0] terms);
    logic [RELEASE_PART-1:0][POWER_W-1:0] level;
    level = terms;
    for (int width = RELEASE_PART / 2; width >= 1; width = width / 2) begin
      for (int i = 0; i < width; i++) begin
        level[i] = level[2*i] + level[2*i+1];
      end
    end
    return level[0];
  endfunction

  always_comb begin
    release_terms = '0;
    for (int c = 0; c < N_CLUSTERS; c++) begin
      if (cl_done[c] && running_q[c]) begin
        release_terms[c/RELEASE_PART][c%RELEASE_PART] = POWER_W'(group_weight_q[c]);
      end
    end
    for (int p = 0; p < RELEASE_PARTS; p++) begin
      release_part[p] = tree_sum(release_terms[p]);
    end
  end

  always_comb begin
    release_parts = '0;
    for (int p = 0; p < RELEASE_PARTS; p++) begin
      release_parts[p] = release_part_q[p];
    end
    release_sum = tree_sum(release_parts);
  end

  assign release_pending = release_stage_q != '0;
  assign active_next = active_q + launch_add - release_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      release_part_q  <= '0;
      release_stage_q <= '0;
      release_q       <= '0;
      active_q        <= '0;
      peak_q          <= '0;
      running_q       <= '0;
      group_weight_q  <= '0;
      group_lanes_q   <= '0;
      any_fail_q      <= 1'b0;
    end else begin
      release_part_q  <= release_part;
      release_stage_q <= {release_stage_q[0], (cl_done & running_q) != '0};
      release_q       <= release_sum;
      active_q        <= active_next;
      if (ctl.start && !busy_q) begin
        peak_q     <= '0;
        any_fail_q <= 1'b0;
      end else if (active_next > peak_q) begin
        peak_q <= active_next;
      end

      for (int c = 0; c < N_CLUSTERS; c++) begin
        if (cl_done[c] && running_q[c]) begin
          running_q[c] <= 1'b0;
          for (int k = 0; k < LANES; k++) begin
            if (group_lanes_q[c][k] &&
                (cl_verdict[c][k] == VERDICT_UNREPAIRABLE || cl_verdict[c][k] == VERDICT_VERIFY_FAIL)) begin
              any_fail_q <= 1'b1;
            end
          end
        end
        if (launch_pulse[c]) begin
          running_q[c]      <= 1'b1;
          group_weight_q[c] <= launch_weight_q;
          group_lanes_q[c]  <= lane_valid_q;
        end
      end
    end
  end

  // PENDING MEMORIES AND ESTIMATES
  function automatic logic [WT_W-1:0] minus_floor(logic [WT_W-1:0] value, logic [WT_W-1:0] amount);
    logic [WT_W:0] difference;
    difference = {1'b0, value} - {1'b0, amount};
    return difference[WT_W] ? '0 : difference[WT_W-1:0];
  endfunction

  // Prep addends one cycle ahead of their sums
  assign prep_issue = state_q == ST_PREP_SUM && index_q != 6'(N_MEMS);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prep_add_q   <= 1'b0;
      prep_work_q  <= '0;
      prep_time_q  <= '0;
      quarter_q    <= '0;
      total_add_q  <= 1'b0;
      total_work_q <= '0;
    end else begin
      prep_add_q <= prep_issue;
      for (int c = 0; c < N_CLUSTERS; c++) begin
        prep_work_q[c] <= '0;
        prep_time_q[c] <= '0;
        if (prep_issue && prep_hit[c]) begin
          prep_work_q[c] <= gwork_q[prep_type[c]];
          quarter_q[c][prep_type[c]] <= quarter_q[c][prep_type[c]] + 1'b1;
          if (quarter_q[c][prep_type[c]] == '0) begin
            prep_time_q[c] <= gtime_q[prep_type[c]];
          end
        end
      end

      total_add_q  <= state_q == ST_PREP_TOTAL && index_q != 6'(N_CLUSTERS);
      total_work_q <= '0;
      for (int c = 0; c < N_CLUSTERS; c++) begin
        if (index_q == 6'(c)) begin
          total_work_q <= work_q[c];
        end
      end

      if (ctl.start && !busy_q) begin
        quarter_q <= '0;
      end
    end
  end

  // Launches and skips leave the estimates one cycle later
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      take_q         <= 1'b0;
      take_launch_q  <= 1'b0;
      take_cluster_q <= '0;
      take_drop_q    <= 1'b0;
      taken_work_q   <= '0;
    end else begin
      take_q        <= do_launch || do_skip;
      take_launch_q <= do_launch;
      take_drop_q   <= drop_full;
      for (int c = 0; c < N_CLUSTERS; c++) begin
        take_cluster_q[c] <= best_cluster == CL_IDX_W'(c);
      end
      unique case (group_size_q)
        3'd2: taken_work_q <= (E_W + 3)'(form_gwork_q) << 1;
        3'd3: taken_work_q <= (E_W + 3)'(form_gwork3_q);
        3'd4: taken_work_q <= (E_W + 3)'(form_gwork_q) << 2;
        default: taken_work_q <= (E_W + 3)'(form_gwork_q);
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_q      <= '0;
      full_time_q    <= '0;
      work_q         <= '0;
      work_total_q   <= '0;
      work_running_q <= '0;
      work_all_q     <= '0;
      cycles_q       <= '0;
    end else begin
      // The running estimate skips its decrement in the cycle a launch adds
      // to it, so the two never chain in one cycle. It is one cycle of
      // active power high per launch.
      if (take_launch_q) begin
        work_running_q <= work_running_q + WT_W'(taken_work_q);
      end else begin
        work_running_q <= minus_floor(work_running_q, WT_W'(active_q));
      end
      work_all_q <= work_total_q + work_running_q;

      if (busy_q && cycles_q != '1) begin
        cycles_q <= cycles_q + 1'b1;
      end

      // Full-group time and work, one memory index per cycle
      if (prep_add_q) begin
        for (int c = 0; c < N_CLUSTERS; c++) begin
          work_q[c] <= work_q[c] + WC_W'(prep_work_q[c]);
          full_time_q[c] <= full_time_q[c] + R_W'(prep_time_q[c]);
        end
      end

      if (total_add_q) begin
        work_total_q <= work_total_q + WT_W'(total_work_q);
      end

      // Launched and skipped memories
      if (do_launch || do_skip) begin
        for (int c = 0; c < N_CLUSTERS; c++) begin
          if (best_cluster == CL_IDX_W'(c)) begin
            pending_q[c] <= pending_q[c] & ~taken;
          end
        end
      end

      if (take_q) begin
        work_total_q <= minus_floor(work_total_q, WT_W'(taken_work_q));
        for (int c = 0; c < N_CLUSTERS; c++) begin
          if (take_cluster_q[c]) begin
            work_q[c] <= WC_W'(minus_floor(WT_W'(work_q[c]), WT_W'(taken_work_q)));
            if (take_drop_q) begin
              full_time_q[c] <= R_W'(minus_floor(WT_W'(full_time_q[c]), WT_W'(form_gtime_q)));
            end
          end
        end
      end

      // An aborted cluster's lowest pending memory is marked and cleared
      for (int c = 0; c < N_CLUSTERS; c++) begin
        if (abort_mark[c]) begin
          pending_q[c] <= pending_q[c] & (pending_q[c] - 1'b1);
        end
      end

      if (ctl.start && !busy_q) begin
        pending_q      <= ctl.enable;
        full_time_q    <= '0;
        work_q         <= '0;
        work_total_q   <= '0;
        work_running_q <= '0;
        cycles_q       <= '0;
      end
    end
  end

  // RESULT READ
  // The request goes to the cluster's link port and waits for its answer, or
  // for a refusal when the link is not ready.
  logic                        result_issue_q;
  logic                        result_ack_q;
  logic                        result_refused_q;
  logic        [CLUSTER_W-1:0] result_cluster_q;
  mem_result_t                 result_data_q;

  always_comb begin
    result_pulse = '0;
    for (int c = 0; c < N_CLUSTERS; c++) begin
      result_pulse[c] = result_issue_q && result_cluster_q == CLUSTER_W'(c);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      result_mem_q     <= '0;
      result_cluster_q <= '0;
      result_issue_q   <= 1'b0;
      result_ack_q     <= 1'b0;
      result_refused_q <= 1'b0;
      result_data_q    <= '0;
    end else begin
      result_issue_q   <= ctl.result_req;
      result_ack_q     <= 1'b0;
      result_refused_q <= 1'b0;
      if (ctl.result_req) begin
        result_mem_q     <= ctl.result_mem;
        result_cluster_q <= ctl.result_cluster;
      end
      for (int c = 0; c < N_CLUSTERS; c++) begin
        if (result_cluster_q == CLUSTER_W'(c) && cl_result_ack[c]) begin
          result_ack_q     <= 1'b1;
          result_refused_q <= cl_result_refused[c];
          result_data_q    <= cl_result[c];
        end
      end
    end
  end

  // STATUS
  assign ctl.busy = busy_q;
  assign ctl.done = done_q;
  assign ctl.any_fail = any_fail_q;
  assign ctl.power = active_q;
  assign ctl.peak = peak_q;
  assign ctl.cycles = cycles_q;
  assign ctl.boot_busy = boot_busy_i;
  assign ctl.fuse_busy = fuse_busy_i;
  assign ctl.result_ack = result_ack_q;
  assign ctl.result_refused = result_refused_q;
  assign ctl.result_data = result_data_q;

  // HUB STATUS
  // A loader or fuse pass owns every cluster's chain while it is busy.
  assign chain_taken_o = boot_busy_i || fuse_busy_i;
  assign link_error_o  = link_error_i != '0;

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
