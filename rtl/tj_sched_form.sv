// Group forming for the best cluster of a scan: members, size and weight.
module tj_sched_form
  import tj_pkg::*;
#(
    parameter int N_CLUSTERS = 2,
    parameter int N_MEMS = 4,
    parameter logic [MAX_CLUSTERS*MAX_MEMS*TYPE_W-1:0] TYPE_MAP = '0,
    parameter int CL_IDX_W = 1,
    parameter int G_W = 24,
    parameter int E_W = 32,
    parameter int R_W = 30,
    parameter int WC_W = 38,
    parameter int WT_W = 44,
    parameter int CMP_W = WT_W,
    parameter int GROUP_W = WEIGHT_W + 2,
    parameter int SHARE_CMPS = 3,
    parameter int NEED_CMPS = 4
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    // forming steps, one cycle each but the compare
    input  logic                                 same_i,
    input  logic                                 count_i,
    input  logic                                 quot_i,
    input  logic                                 other_i,
    input  logic                                 need_i,
    input  logic                                 issue_i,
    input  logic                                 size_i,
    // best candidate of the scan
    input  logic [  CL_IDX_W-1:0]                best_cluster_i,
    input  logic [ MEM_IDX_W-1:0]                best_first_i,
    input  logic [    TYPE_W-1:0]                best_type_i,
    input  logic                                 best_skip_i,
    input  logic [  WEIGHT_W-1:0]                weight_i,
    // run state and estimates
    input  logic [N_CLUSTERS-1:0][   N_MEMS-1:0] pending_i,
    input  logic [     TYPES-1:0][      G_W-1:0] gtime_i,
    input  logic [     TYPES-1:0][      E_W-1:0] gwork_i,
    input  logic [N_CLUSTERS-1:0][      R_W-1:0] full_time_i,
    input  logic [N_CLUSTERS-1:0][     WC_W-1:0] work_i,
    input  logic [      WT_W-1:0]                work_all_i,
    input  logic [   POWER_W-1:0]                budget_i,
    input  logic [   POWER_W-1:0]                active_i,
    input  logic                                 no_share_i,       // no cap at the share of the budget
    input  logic                                 no_need_i,        // no raise to the size needed
    input  logic                                 single_i,         // diagnosis: one memory a group
    // formed group
    output logic                                 ready_o,          // every comparator answered
    output logic [           2:0]                size_o,           // zero when nothing fits
    output logic [           2:0]                group_size_o,
    output logic [     LANES-1:0]                lane_valid_o,
    output logic [     LANES-1:0][MEM_IDX_W-1:0] lane_mem_o,
    output logic [   GROUP_W-1:0]                launch_weight_o,
    output logic [    N_MEMS-1:0]                taken_o,
    output logic                                 drop_full_o,      // last partial group taken
    output logic [       G_W-1:0]                form_gtime_o,
    output logic [       E_W-1:0]                form_gwork_o,
    output logic [       E_W+1:0]                form_gwork3_o
);

  localparam int COUNT_W = $clog2(MAX_MEMS + 1);
  localparam int FORM_CMPS = SHARE_CMPS + NEED_CMPS;

  localparam logic [MAX_CLUSTERS-1:0][MAX_MEMS-1:0][TYPE_W-1:0] TYPE_GRID = TYPE_MAP;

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

  logic [   N_MEMS-1:0]                same_q;
  logic [  COUNT_W-1:0]                count_q;
  logic [    LANES-1:0][MEM_IDX_W-1:0] member_q;
  logic [          3:0][  COUNT_W-1:0] quot_q;  // groups needed with sizes 1 to 4
  logic [      R_W-1:0]                other_time_q;
  logic [      R_W-1:0]                own_time_q;
  logic [  COUNT_W-1:0]                full_groups;  // groups of four
  logic [      R_W-1:0]                best_full_q;
  logic [     WC_W-1:0]                best_work_q;
  logic [ WEIGHT_W-1:0]                form_weight_q;
  logic [      G_W-1:0]                form_gtime_q;
  logic [      E_W-1:0]                form_gwork_q;
  logic [      E_W+1:0]                form_gwork3_q;
  logic [    LANES-1:0][  GROUP_W-1:0] weight_times_q;  // weight times 1 to 4
  logic [  GROUP_W-1:0]                launch_weight_q;
  logic [          2:0]                fit_size_q;
  logic [NEED_CMPS-1:0][      R_W+1:0] need_time_q;
  logic [FORM_CMPS-1:0]                form_le;
  logic [FORM_CMPS-1:0]                form_valid;
  logic [          2:0]                group_size_q;
  logic [    LANES-1:0]                lane_valid_q;
  logic [    LANES-1:0][MEM_IDX_W-1:0] lane_mem_q;
  logic [          2:0]                share_size;
  logic [          2:0]                need_size;
  logic [          2:0]                size_pick;
  logic [   N_MEMS-1:0]                same_next;

  // SAME-TYPE MEMORIES OF THE BEST CLUSTER
  logic [   N_MEMS-1:0]                best_pending;
  logic [ MAX_MEMS-1:0][   TYPE_W-1:0] best_types;

  always_comb begin
    best_pending = '0;
    best_types   = '0;
    for (int c = 0; c < N_CLUSTERS; c++) begin
      if (best_cluster_i == CL_IDX_W'(c)) begin
        best_pending = pending_i[c];
        best_types   = TYPE_GRID[c];
      end
    end
    for (int m = 0; m < N_MEMS; m++) begin
      same_next[m] = best_pending[m] && best_types[m] == best_type_i;
    end
  end

  assign full_groups = (count_q + COUNT_W'(3)) >> 2;

  // FORMING STEPS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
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
      // The best candidate holds still while forming, so its estimates are registered once here.
      if (same_i) begin
        same_q        <= same_next;
        form_weight_q <= weight_i;
        form_gtime_q  <= gtime_i[best_type_i];
        form_gwork_q  <= gwork_i[best_type_i];
        for (int c = 0; c < N_CLUSTERS; c++) begin
          if (best_cluster_i == CL_IDX_W'(c)) begin
            best_full_q <= full_time_i[c];
            best_work_q <= work_i[c];
          end
        end
      end

      if (count_i) begin
        count_q       <= count_ones(same_q);
        member_q[0]   <= vec_ops#(N_MEMS)::first_set(same_q);
        member_q[1]   <= vec_ops#(N_MEMS)::first_set(same_q & ~(N_MEMS'(1) << vec_ops#(N_MEMS)::first_set(same_q)));
        form_gwork3_q <= (E_W + 2)'(form_gwork_q) + ((E_W + 2)'(form_gwork_q) << 1);
        for (int k = 0; k < LANES; k++) begin
          weight_times_q[k] <= GROUP_W'(form_weight_q) * GROUP_W'(k + 1);
        end
      end

      if (quot_i) begin
        quot_q[0]   <= count_q;
        quot_q[1]   <= (count_q + 1'b1) >> 1;
        quot_q[2]   <= groups_of_three(count_q);
        quot_q[3]   <= full_groups;
        own_time_q  <= R_W'(form_gtime_q) * R_W'(full_groups);
        member_q[2] <= vec_ops#(N_MEMS)::first_set(same_q & ~(N_MEMS'(1) << member_q[0]) & ~(N_MEMS'(1) << member_q[1]));
        fit_size_q  <= '0;
        for (int k = 0; k < LANES; k++) begin
          if (POWER_W'(weight_times_q[k]) <= budget_i - active_i) begin
            fit_size_q <= 3'(k + 1);
          end
        end
      end

      if (other_i) begin
        other_time_q <= best_full_q > own_time_q ? best_full_q - own_time_q : '0;
        member_q[3] <= vec_ops#(N_MEMS)::first_set(
            same_q & ~(N_MEMS'(1) << member_q[0]) & ~(N_MEMS'(1) << member_q[1]) & ~(N_MEMS'(1) << member_q[2])
        );
      end

      if (size_i) begin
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
        if (best_skip_i) begin
          lane_mem_q[0] <= best_first_i;
        end
      end
    end
  end

  // NEED OPERANDS
  // Time of the cluster if the current type runs in groups of k and the rest in full groups.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      need_time_q <= '0;
    end else if (need_i) begin
      for (int k = 0; k < NEED_CMPS; k++) begin
        need_time_q[k] <= (R_W + 2)'(quot_q[k]) * (R_W + 2)'(form_gtime_q) + (R_W + 2)'(other_time_q);
      end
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
      form_b[k] = work_all_i;
      form_c[k] = CMP_W'(budget_i);
      form_d[k] = CMP_W'(best_work_q);
    end
    for (int k = 0; k < NEED_CMPS; k++) begin
      form_a[SHARE_CMPS+k] = CMP_W'(need_time_q[k]);
      form_b[SHARE_CMPS+k] = CMP_W'(budget_i);
      form_c[SHARE_CMPS+k] = work_all_i;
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
        .valid_i(issue_i),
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
    if (no_share_i) begin
      share_size = 3'd4;
    end
    if (no_need_i) begin
      need_size = 3'd1;
    end
    size_pick = share_size > need_size ? share_size : need_size;
    if (32'(size_pick) > 32'(count_q)) begin
      size_pick = 3'(count_q);
    end
    if (size_pick > fit_size_q) begin
      size_pick = fit_size_q;
    end
    if (single_i || best_skip_i) begin
      size_pick = 3'd1;
    end
  end

  // TAKEN MEMORIES
  always_comb begin
    taken_o = '0;
    for (int k = 0; k < LANES; k++) begin
      for (int m = 0; m < N_MEMS; m++) begin
        taken_o[m] = taken_o[m] | (3'(k) < group_size_q && member_q[k] == MEM_IDX_W'(m));
      end
    end
  end

  // A group takes the last partial group of its type when it holds at least
  // the remainder, and then one full-group time leaves the cluster.
  assign drop_full_o = 32'(group_size_q) >= 32'(2'(count_q - 1'b1)) + 1;

  assign ready_o = &form_valid;
  assign size_o = size_pick;
  assign group_size_o = group_size_q;
  assign lane_valid_o = lane_valid_q;
  assign lane_mem_o = lane_mem_q;
  assign launch_weight_o = launch_weight_q;
  assign form_gtime_o = form_gtime_q;
  assign form_gwork_o = form_gwork_q;
  assign form_gwork3_o = form_gwork3_q;

endmodule
