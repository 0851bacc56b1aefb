// Power held by the running groups, its peak, and the fail flag of the run.
module tj_sched_power
  import tj_pkg::*;
#(
    parameter int N_CLUSTERS = 2,
    parameter int GROUP_W = WEIGHT_W + 2
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   clear_i,            // run start
    // launches and completions
    input  logic     [N_CLUSTERS-1:0]              launch_i,
    input  logic     [   GROUP_W-1:0]              launch_weight_i,
    input  logic     [     LANES-1:0]              lane_valid_i,
    input  logic     [   POWER_W-1:0]              launch_add_i,
    input  logic     [N_CLUSTERS-1:0]              done_i,
    input  verdict_e [N_CLUSTERS-1:0][  LANES-1:0] verdict_i,
    // held power
    output logic     [N_CLUSTERS-1:0]              running_o,
    output logic     [N_CLUSTERS-1:0][GROUP_W-1:0] group_weight_o,
    output logic     [   POWER_W-1:0]              active_o,
    output logic     [   POWER_W-1:0]              peak_o,
    output logic                                   release_pending_o,
    output logic                                   any_fail_o
);

  localparam int RELEASE_PART = 8;  // clusters per partial release sum
  localparam int RELEASE_PARTS = (N_CLUSTERS + RELEASE_PART - 1) / RELEASE_PART;

  logic [   N_CLUSTERS-1:0]                                running_q;
  logic [   N_CLUSTERS-1:0][     GROUP_W-1:0]              group_weight_q;
  logic [   N_CLUSTERS-1:0][       LANES-1:0]              group_lanes_q;
  logic [      POWER_W-1:0]                                active_q;
  logic [      POWER_W-1:0]                                peak_q;
  logic [      POWER_W-1:0]                                release_q;
  logic [RELEASE_PARTS-1:0][     POWER_W-1:0]              release_part_q;
  logic [              1:0]                                release_stage_q;  // a release in each stage
  logic                                                    any_fail_q;

  // RELEASE SUMS
  // Weights of finished groups are summed in two registered stages, eight
  // clusters to a partial sum, and leave the active power the cycle after the
  // second. The late release only delays launches.
  logic [RELEASE_PARTS-1:0][RELEASE_PART-1:0][POWER_W-1:0] release_terms;
  logic [RELEASE_PARTS-1:0][     POWER_W-1:0]              release_part;
  logic [ RELEASE_PART-1:0][     POWER_W-1:0]              release_parts;  // a tree of the same shape
  logic [      POWER_W-1:0]                                release_sum;
  logic [      POWER_W-1:0]                                active_next;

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
      if (done_i[c] && running_q[c]) begin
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

  assign active_next = active_q + launch_add_i - release_q;

  // ACTIVE POWER AND RUNNING GROUPS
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
      release_stage_q <= {release_stage_q[0], (done_i & running_q) != '0};
      release_q       <= release_sum;
      active_q        <= active_next;
      if (clear_i) begin
        peak_q     <= '0;
        any_fail_q <= 1'b0;
      end else if (active_next > peak_q) begin
        peak_q <= active_next;
      end

      for (int c = 0; c < N_CLUSTERS; c++) begin
        if (done_i[c] && running_q[c]) begin
          running_q[c] <= 1'b0;
          for (int k = 0; k < LANES; k++) begin
            if (group_lanes_q[c][k] &&
                (verdict_i[c][k] == VERDICT_UNREPAIRABLE || verdict_i[c][k] == VERDICT_VERIFY_FAIL)) begin
              any_fail_q <= 1'b1;
            end
          end
        end
        if (launch_i[c]) begin
          running_q[c]      <= 1'b1;
          group_weight_q[c] <= launch_weight_i;
          group_lanes_q[c]  <= lane_valid_i;
        end
      end
    end
  end

  assign running_o = running_q;
  assign group_weight_o = group_weight_q;
  assign active_o = active_q;
  assign peak_o = peak_q;
  assign release_pending_o = release_stage_q != '0;
  assign any_fail_o = any_fail_q;

endmodule
