// Pending memories of a run and the time and work it has left.
module tj_sched_pending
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
    parameter int WT_W = 44
) (
    input  logic                              clk,
    input  logic                              rst_n,
    // run start and the prep steps
    input  logic                              clear_i,        // run start
    input  logic [N_CLUSTERS-1:0][N_MEMS-1:0] enable_i,
    input  logic                              busy_i,
    input  logic                              prep_sum_i,     // one memory index per cycle
    input  logic                              prep_total_i,   // one cluster per cycle
    input  logic [           5:0]             index_i,
    input  logic [     TYPES-1:0][   G_W-1:0] gtime_i,
    input  logic [     TYPES-1:0][   E_W-1:0] gwork_i,
    // launched or skipped group
    input  logic                              launch_i,
    input  logic                              skip_i,
    input  logic                              drop_full_i,
    input  logic [  CL_IDX_W-1:0]             cluster_i,
    input  logic [    N_MEMS-1:0]             taken_i,
    input  logic [           2:0]             group_size_i,
    input  logic [       G_W-1:0]             form_gtime_i,
    input  logic [       E_W-1:0]             form_gwork_i,
    input  logic [       E_W+1:0]             form_gwork3_i,
    input  logic [   POWER_W-1:0]             active_i,
    input  logic [N_CLUSTERS-1:0]             abort_mark_i,   // lowest pending memory leaves
    // what is left
    output logic [N_CLUSTERS-1:0][N_MEMS-1:0] pending_o,
    output logic [N_CLUSTERS-1:0][   R_W-1:0] full_time_o,
    output logic [N_CLUSTERS-1:0][  WC_W-1:0] work_o,
    output logic [      WT_W-1:0]             work_all_o,
    output logic [APB_DATA_W-1:0]             cycles_o
);

  localparam logic [MAX_CLUSTERS-1:0][MAX_MEMS-1:0][TYPE_W-1:0] TYPE_GRID = TYPE_MAP;

  logic [N_CLUSTERS-1:0][N_MEMS-1:0]      pending_q;
  logic [N_CLUSTERS-1:0][   R_W-1:0]      full_time_q;
  logic [N_CLUSTERS-1:0][  WC_W-1:0]      work_q;
  logic [N_CLUSTERS-1:0][ TYPES-1:0][1:0] quarter_q;  // memories seen per type, modulo four
  logic [      WT_W-1:0]                  work_total_q;
  logic [      WT_W-1:0]                  work_running_q;
  logic [      WT_W-1:0]                  work_all_q;
  logic [APB_DATA_W-1:0]                  cycles_q;

  // Launch or skip of the last cycle
  logic                                   take_q;
  logic                                   take_launch_q;
  logic [N_CLUSTERS-1:0]                  take_cluster_q;
  logic                                   take_drop_q;
  logic [       E_W+2:0]                  taken_work_q;

  // Prep addends
  logic [ MEM_IDX_W-1:0]                  prep_index;
  logic [N_CLUSTERS-1:0]                  prep_hit;
  logic [N_CLUSTERS-1:0][TYPE_W-1:0]      prep_type;
  logic                                   prep_issue;
  logic                                   prep_add_q;
  logic [N_CLUSTERS-1:0][   E_W-1:0]      prep_work_q;
  logic [N_CLUSTERS-1:0][   G_W-1:0]      prep_time_q;
  logic                                   total_add_q;
  logic [      WC_W-1:0]                  total_work_q;

  function automatic logic [WT_W-1:0] minus_floor(logic [WT_W-1:0] value, logic [WT_W-1:0] amount);
    logic [WT_W:0] difference;
    difference = {1'b0, value} - {1'b0, amount};
    return difference[WT_W] ? '0 : difference[WT_W-1:0];
  endfunction

  // MEMORY AT THE PREP INDEX
  // The index stays below N_MEMS while the prep sum issues, so its low bits pick the memory.
  assign prep_index = index_i[MEM_IDX_W-1:0];

  for (genvar c = 0; c < N_CLUSTERS; c++) begin : g_prep
    logic [MAX_MEMS-1:0] pending_wide;
    assign pending_wide = MAX_MEMS'(pending_q[c]);
    assign prep_hit[c]  = pending_wide[prep_index];
    assign prep_type[c] = TYPE_GRID[c][prep_index];
  end

  // PREP ADDENDS
  // Addends are registered one cycle ahead of their sums.
  assign prep_issue = prep_sum_i && index_i != 6'(N_MEMS);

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
          prep_work_q[c] <= gwork_i[prep_type[c]];
          quarter_q[c][prep_type[c]] <= quarter_q[c][prep_type[c]] + 1'b1;
          if (quarter_q[c][prep_type[c]] == '0) begin
            prep_time_q[c] <= gtime_i[prep_type[c]];
          end
        end
      end

      total_add_q  <= prep_total_i && int'(index_i) < N_CLUSTERS;
      total_work_q <= '0;
      for (int c = 0; c < N_CLUSTERS; c++) begin
        if (index_i == 6'(c)) begin
          total_work_q <= work_q[c];
        end
      end

      if (clear_i) begin
        quarter_q <= '0;
      end
    end
  end

  // DEFERRED TAKE
  // Launches and skips leave the estimates one cycle later.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      take_q         <= 1'b0;
      take_launch_q  <= 1'b0;
      take_cluster_q <= '0;
      take_drop_q    <= 1'b0;
      taken_work_q   <= '0;
    end else begin
      take_q        <= launch_i || skip_i;
      take_launch_q <= launch_i;
      take_drop_q   <= drop_full_i;
      for (int c = 0; c < N_CLUSTERS; c++) begin
        take_cluster_q[c] <= cluster_i == CL_IDX_W'(c);
      end
      unique case (group_size_i)
        3'd2: taken_work_q <= (E_W + 3)'(form_gwork_i) << 1;
        3'd3: taken_work_q <= (E_W + 3)'(form_gwork3_i);
        3'd4: taken_work_q <= (E_W + 3)'(form_gwork_i) << 2;
        default: taken_work_q <= (E_W + 3)'(form_gwork_i);
      endcase
    end
  end

  // PENDING MEMORIES AND ESTIMATES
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
        work_running_q <= minus_floor(work_running_q, WT_W'(active_i));
      end
      work_all_q <= work_total_q + work_running_q;

      if (busy_i && cycles_q != '1) begin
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
      if (launch_i || skip_i) begin
        for (int c = 0; c < N_CLUSTERS; c++) begin
          if (cluster_i == CL_IDX_W'(c)) begin
            pending_q[c] <= pending_q[c] & ~taken_i;
          end
        end
      end

      if (take_q) begin
        work_total_q <= minus_floor(work_total_q, WT_W'(taken_work_q));
        for (int c = 0; c < N_CLUSTERS; c++) begin
          if (take_cluster_q[c]) begin
            work_q[c] <= WC_W'(minus_floor(WT_W'(work_q[c]), WT_W'(taken_work_q)));
            if (take_drop_q) begin
              full_time_q[c] <= R_W'(minus_floor(WT_W'(full_time_q[c]), WT_W'(form_gtime_i)));
            end
          end
        end
      end

      // An aborted cluster's lowest pending memory is marked and cleared
      for (int c = 0; c < N_CLUSTERS; c++) begin
        if (abort_mark_i[c]) begin
          pending_q[c] <= pending_q[c] & (pending_q[c] - 1'b1);
        end
      end

      if (clear_i) begin
        pending_q      <= enable_i;
        full_time_q    <= '0;
        work_q         <= '0;
        work_total_q   <= '0;
        work_running_q <= '0;
        cycles_q       <= '0;
      end
    end
  end

  assign pending_o = pending_q;
  assign full_time_o = full_time_q;
  assign work_o = work_q;
  assign work_all_o = work_all_q;
  assign cycles_o = cycles_q;

endmodule
