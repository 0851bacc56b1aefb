// Scan of every cluster for the next group to form, one cluster per cycle.
module tj_sched_scan
  import tj_pkg::*;
#(
    parameter int N_CLUSTERS = 2,
    parameter int N_MEMS = 4,
    parameter logic [MAX_CLUSTERS*MAX_MEMS*TYPE_W-1:0] TYPE_MAP = '0,
    parameter int CL_IDX_W = 1,
    parameter int G_W = 24,
    parameter int R_W = 30,
    parameter int WT_W = 44,
    parameter int CMP_W = WT_W
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     start_i,
    // cluster state
    input  logic        [N_CLUSTERS-1:0]             running_i,
    input  logic        [N_CLUSTERS-1:0]             idle_i,
    input  logic        [N_CLUSTERS-1:0][N_MEMS-1:0] pending_i,
    input  logic                                     single_i,           // diagnosis: nothing else may run
    input  logic                                     release_pending_i,
    // estimates and power
    input  logic        [N_CLUSTERS-1:0][   R_W-1:0] full_time_i,
    input  logic        [     TYPES-1:0][   G_W-1:0] gtime_i,
    input  type_entry_t [     TYPES-1:0]             type_table_i,
    input  logic        [   POWER_W-1:0]             budget_i,
    input  logic        [   POWER_W-1:0]             active_i,
    input  logic        [      WT_W-1:0]             work_all_i,
    input  logic                                     crit_order_i,       // else lowest index first
    // best candidate
    output logic                                     done_o,
    output logic                                     found_o,
    output logic                                     skip_o,             // its first memory is over the budget
    output logic        [  CL_IDX_W-1:0]             cluster_o,
    output logic        [ MEM_IDX_W-1:0]             first_o,
    output logic        [    TYPE_W-1:0]             type_o
);

  localparam int DEPTH = 7;  // stages including the comparator

  typedef struct packed {
    logic                 skip;
    logic                 fit;
    logic [CL_IDX_W-1:0]  cluster;
    logic [MEM_IDX_W-1:0] first;
    logic [TYPE_W-1:0]    mem_type;
    logic [R_W-1:0]       full_time;
  } scan_tag_t;

  localparam logic [MAX_CLUSTERS-1:0][MAX_MEMS-1:0][TYPE_W-1:0] TYPE_GRID = TYPE_MAP;

  logic                      issue_q;
  logic      [   CL_IDX_W:0] index_q;
  logic      [          3:0] wait_q;
  logic                      draining_q;
  logic                      done_q;
  logic      [N_CLUSTERS-1:0] ready_q;  // idle with pending memories at the scan start
  logic                      blocked_q;  // diagnosis gate at the scan start
  logic      [ POWER_W-1:0]  active_q;
  logic      [    WT_W-1:0]  work_all_q;
  logic                      eligible;
  logic                      s1_valid_q;
  logic      [ CL_IDX_W-1:0] s1_cluster_q;
  logic      [   N_MEMS-1:0] s1_pending_q;
  logic                      s2_valid_q;
  logic      [ CL_IDX_W-1:0] s2_cluster_q;
  logic      [MEM_IDX_W-1:0] s2_first_q;
  logic                      s3_valid_q;
  scan_tag_t                 s3_tag_q;
  scan_tag_t                 s3_checked;
  logic                      s4_valid_q;
  scan_tag_t                 s4_tag_q;
  logic      [    CMP_W-1:0] s4_time_q;  // full-group time plus one more group
  logic      [ WEIGHT_W-1:0] s3_weight;
  logic                      crit_valid;
  logic                      crit_le;
  scan_tag_t                 crit_tag;
  logic                      crit_now;
  logic                      better;
  logic                      best_valid_q;
  logic                      best_crit_q;
  /* verilator lint_off UNUSEDSIGNAL */
  scan_tag_t                 best_q;  // fit is only needed while scanning
  /* verilator lint_on UNUSEDSIGNAL */

  // ISSUE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_q    <= 1'b0;
      index_q    <= '0;
      wait_q     <= '0;
      draining_q <= 1'b0;
      done_q     <= 1'b0;
    end else begin
      done_q <= 1'b0;
      if (start_i) begin
        issue_q    <= 1'b1;
        index_q    <= '0;
        draining_q <= 1'b0;
      end else if (issue_q) begin
        index_q <= index_q + 1'b1;
        if (index_q == (CL_IDX_W + 1)'(N_CLUSTERS - 1)) begin
          issue_q    <= 1'b0;
          draining_q <= 1'b1;
          wait_q     <= '0;
        end
      end else if (draining_q) begin
        wait_q <= wait_q + 1'b1;
        if (wait_q == 4'(DEPTH - 1)) begin
          draining_q <= 1'b0;
          done_q     <= 1'b1;
        end
      end
    end
  end

  // SCAN START
  // Every cluster of one scan is judged on the state at its start, so a
  // change part way through cannot favour a cluster issued later. A cluster
  // must still be ready in its own issue cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready_q    <= '0;
      blocked_q  <= 1'b0;
      active_q   <= '0;
      work_all_q <= '0;
    end else if (start_i) begin
      for (int c = 0; c < N_CLUSTERS; c++) begin
        ready_q[c] <= !running_i[c] && idle_i[c] && pending_i[c] != '0;
      end
      blocked_q  <= single_i && (running_i != '0 || release_pending_i);
      active_q   <= active_i;
      work_all_q <= work_all_i;
    end
  end

  // STAGES
  // A cluster can take a group when it is idle and has pending memories. In
  // diagnosis mode nothing else may run or still hold power.
  always_comb begin
    eligible = 1'b0;
    for (int c = 0; c < N_CLUSTERS; c++) begin
      if (index_q == (CL_IDX_W + 1)'(c)) begin
        eligible = issue_q && ready_q[c] && !running_i[c] && idle_i[c] && pending_i[c] != '0;
      end
    end
    if (blocked_q) begin
      eligible = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_q   <= 1'b0;
      s1_cluster_q <= '0;
      s1_pending_q <= '0;
      s2_valid_q   <= 1'b0;
      s2_cluster_q <= '0;
      s2_first_q   <= '0;
      s3_valid_q   <= 1'b0;
      s3_tag_q     <= '0;
    end else begin
      s1_valid_q   <= eligible;
      s1_cluster_q <= CL_IDX_W'(index_q);
      s1_pending_q <= '0;
      for (int c = 0; c < N_CLUSTERS; c++) begin
        if (index_q == (CL_IDX_W + 1)'(c)) begin
          s1_pending_q <= pending_i[c];
        end
      end

      s2_valid_q <= s1_valid_q;
      s2_cluster_q <= s1_cluster_q;
      s2_first_q <= vec_ops#(N_MEMS)::first_set(s1_pending_q);

      s3_valid_q <= s2_valid_q;
      s3_tag_q <= '0;
      s3_tag_q.cluster <= s2_cluster_q;
      s3_tag_q.first <= s2_first_q;
      for (int c = 0; c < N_CLUSTERS; c++) begin
        if (s2_cluster_q == CL_IDX_W'(c)) begin
          s3_tag_q.mem_type  <= TYPE_GRID[c][s2_first_q];
          s3_tag_q.full_time <= full_time_i[c];
        end
      end
    end
  end

  // Power checks of the first memory, next to the critical test.
  assign s3_weight = type_table_i[s3_tag_q.mem_type].weight;

  always_comb begin
    s3_checked = s3_tag_q;
    s3_checked.skip = POWER_W'(s3_weight) > budget_i;
    s3_checked.fit = POWER_W'(s3_weight) <= budget_i - active_q;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s4_valid_q <= 1'b0;
      s4_tag_q   <= '0;
      s4_time_q  <= '0;
    end else begin
      s4_valid_q <= s3_valid_q;
      s4_tag_q   <= s3_checked;
      s4_time_q  <= CMP_W'(s3_tag_q.full_time) + CMP_W'(gtime_i[s3_tag_q.mem_type]);
    end
  end

  // A cluster is critical when one group more than its full groups would end
  // it after the point where the work left fills the budget.
  tj_sched_cmp #(
      .OP_W (CMP_W),
      .TAG_W($bits(scan_tag_t))
  ) u_crit_cmp (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid_i(s4_valid_q),
      .a_i    (s4_time_q),
      .b_i    (CMP_W'(budget_i)),
      .c_i    (work_all_q),
      .d_i    (CMP_W'(1)),
      .tag_i  (s4_tag_q),
      .valid_o(crit_valid),
      .le_o   (crit_le),
      .tag_o  (crit_tag)
  );

  // BEST CANDIDATE
  // Skips first, then critical clusters, then the most full-group time left,
  // then the lowest index.
  assign crit_now = !crit_le && crit_order_i;

  always_comb begin
    better = 1'b0;
    if (crit_valid && (crit_tag.skip || crit_tag.fit)) begin
      if (!best_valid_q) begin
        better = 1'b1;
      end else if (crit_tag.skip != best_q.skip) begin
        better = crit_tag.skip;
      end else if (crit_now != best_crit_q) begin
        better = crit_now;
      end else if (crit_order_i) begin
        better = crit_tag.full_time > best_q.full_time;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      best_valid_q <= 1'b0;
      best_crit_q  <= 1'b0;
      best_q       <= '0;
    end else if (start_i) begin
      best_valid_q <= 1'b0;
    end else if (better) begin
      best_valid_q <= 1'b1;
      best_crit_q  <= crit_now;
      best_q       <= crit_tag;
    end
  end

  assign done_o = done_q;
  assign found_o = best_valid_q;
  assign skip_o = best_q.skip;
  assign cluster_o = best_q.cluster;
  assign first_o = best_q.first;
  assign type_o = best_q.mem_type;

endmodule
