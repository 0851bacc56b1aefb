// Assertions on the scheduler's power accounting, launches and run end.
module tj_sched_chk
  import tj_pkg::*;
#(
    parameter int N_CLUSTERS = 2,
    parameter int N_MEMS = 4,
    parameter int GROUP_W = WEIGHT_W + 2,
    parameter int FORM_CMPS = 7,
    parameter int FORM_LAT = 3
) (
    input logic                                        clk,
    input logic                                        rst_n,
    input logic        [   POWER_W-1:0]                active,
    input logic        [   POWER_W-1:0]                budget,
    input logic        [   POWER_W-1:0]                release_power,
    input logic        [   POWER_W-1:0]                launch_power,
    input logic                                        busy,
    input logic                                        done,
    input logic                                        diag,
    input logic        [N_CLUSTERS-1:0]                running,
    input logic        [N_CLUSTERS-1:0]                idle,
    input logic        [N_CLUSTERS-1:0]                cluster_done,
    input logic        [N_CLUSTERS-1:0]                launch,
    input logic        [N_CLUSTERS-1:0]                mark,
    input logic        [N_CLUSTERS-1:0][  GROUP_W-1:0] group_weight,
    input logic        [N_CLUSTERS-1:0][   N_MEMS-1:0] pending,
    input logic        [    N_MEMS-1:0]                taken,
    input logic        [     LANES-1:0]                lane_valid,
    // run command, locked registers and the launched group
    input logic                                        start,
    input logic        [N_CLUSTERS-1:0][   N_MEMS-1:0] enable,
    input logic        [   POWER_W-1:0]                budget_reg,
    input type_entry_t [     TYPES-1:0]                type_table,
    input logic                                        boot_busy,
    input logic                                        fuse_busy,
    input logic        [     LANES-1:0][MEM_IDX_W-1:0] lane_mem,
    input logic        [  WEIGHT_W-1:0]                entry_weight,
    // run start
    input logic                                        start_taken,    // START in the idle state
    input logic                                        prep_time,      // waiting for the time estimate
    input logic                                        prep_sum,       // first step that reads the estimate
    input logic                                        scan_start,
    input logic                                        form_issue,
    input logic                                        time_done,
    input logic                                        time_fresh,     // estimate restarted, nothing summed yet
    input logic                                        time_quiet,     // no done pulse or element in its stage
    input logic                                        abort_flag,
    input logic                                        release_quiet,  // release sums and stages empty
    input logic                                        take_quiet,     // no deferred launch or skip
    input logic                                        prep_quiet,     // no prep addend in flight
    input logic                                        sums_clear,     // work and time sums at zero
    input logic                                        counts_clear,   // quarter counts, prep index and CYCLES at zero
    input logic        [           2:0]                scan_control,   // issuing, draining, done
    input logic        [           3:0]                scan_stages,
    input logic        [           2:0]                crit_stages,
    input logic        [ FORM_CMPS-1:0]                form_valid
);

  logic [POWER_W+5:0] held_power;

  always_comb begin
    held_power = (POWER_W + 6)'(release_power);
    for (int c = 0; c < N_CLUSTERS; c++) begin
      if (running[c]) begin
        held_power = held_power + (POWER_W + 6)'(group_weight[c]);
      end
    end
  end

  // POWER BUDGET
  // The immediate form is the one the formal flow reads.
  always_ff @(posedge clk) begin
    if (rst_n) begin
      a_power_budget_now : assert (active <= budget);
    end
  end

  a_power_budget :
  assert property (@(posedge clk) disable iff (!rst_n) active <= budget);
  a_power_held :
  assert property (@(posedge clk) disable iff (!rst_n) (POWER_W + 6)'(active) == held_power);
  a_launch_fits :
  assert property (@(posedge clk) disable iff (!rst_n) launch != '0 |-> active + launch_power <= budget);
  a_budget_stable :
  assert property (@(posedge clk) disable iff (!rst_n) busy |=> $stable(budget));

  // LATCHED WEIGHTS
  for (genvar c = 0; c < N_CLUSTERS; c++) begin : g_cluster
    a_weight_latched :
    assert property (@(posedge clk) disable iff (!rst_n) running[c] && !cluster_done[c] |=> $stable(group_weight[c]));
    // A link that comes up between the scan and the launch marks its program
    // for sending and drops idle, so only the running flag is checked here.
    a_launch_not_running :
    assert property (@(posedge clk) disable iff (!rst_n) launch[c] |-> !running[c]);
    a_running_not_idle :
    assert property (@(posedge clk) disable iff (!rst_n) running[c] && !cluster_done[c] |-> !idle[c]);
    a_launch_pending :
    assert property (@(posedge clk) disable iff (!rst_n) launch[c] |-> (taken & ~pending[c]) == '0 && taken != '0);
    a_mark_idle :
    assert property (@(posedge clk) disable iff (!rst_n) mark[c] |-> !running[c] && !launch[c]);
  end

  a_one_launch :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(launch));

  // RUN END AND DIAGNOSIS
  a_done_once :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> !busy && $past(busy));
  a_done_empty :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> pending == '0 && running == '0 && active == '0);
  a_idle_empty :
  assert property (@(posedge clk) disable iff (!rst_n) !busy |-> running == '0 && launch == '0);
  a_diag_single :
  assert property (@(posedge clk) disable iff (!rst_n) busy && diag |-> $onehot0(running));
  a_diag_one_lane :
  assert property (@(posedge clk) disable iff (!rst_n) launch != '0 && diag |-> lane_valid == LANES'(1));

  // GROUPS HELD BY THE LINK PORTS
  // A port holds a launched group until its completion, and a completed
  // group's weight stays counted for two more cycles while it is released.
  logic [N_CLUSTERS-1:0] outstanding_q;
  logic [N_CLUSTERS-1:0][1:0] releasing_q;
  logic [N_CLUSTERS-1:0][GROUP_W-1:0] held_weight_q;
  logic [N_CLUSTERS-1:0][1:0][GROUP_W-1:0] released_weight_q;
  logic [N_CLUSTERS-1:0][N_MEMS-1:0] enabled_q;
  logic [N_CLUSTERS-1:0][N_MEMS-1:0] launched_q;
  logic [GROUP_W-1:0] launch_weight;
  logic [MAX_MEMS-1:0] members_wide;
  logic [N_MEMS-1:0] members;
  logic members_distinct;
  logic [POWER_W+5:0] port_power;

  always_comb begin
    launch_weight = '0;
    members_wide = '0;
    members_distinct = 1'b1;
    for (int k = 0; k < LANES; k++) begin
      if (lane_valid[k]) begin
        launch_weight = launch_weight + GROUP_W'(entry_weight);
        if (32'(lane_mem[k]) >= N_MEMS || members_wide[lane_mem[k]]) begin
          members_distinct = 1'b0;
        end
        members_wide[lane_mem[k]] = 1'b1;
      end
    end
    members = members_wide[N_MEMS-1:0];
  end

  always_comb begin
    port_power = '0;
    for (int c = 0; c < N_CLUSTERS; c++) begin
      if (outstanding_q[c]) begin
        port_power = port_power + (POWER_W + 6)'(held_weight_q[c]);
      end
      for (int s = 0; s < 2; s++) begin
        if (releasing_q[c][s]) begin
          port_power = port_power + (POWER_W + 6)'(released_weight_q[c][s]);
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
        if (cluster_done[c] && outstanding_q[c]) begin
          outstanding_q[c] <= 1'b0;
          releasing_q[c][0] <= 1'b1;
          released_weight_q[c][0] <= held_weight_q[c];
        end
        if (launch[c]) begin
          outstanding_q[c] <= 1'b1;
          held_weight_q[c] <= launch_weight;
          launched_q[c] <= launched_q[c] | members;
        end
      end
      if (start && !busy) begin
        enabled_q  <= enable;
        launched_q <= '0;
      end
    end
  end

  // BUDGET AGAINST THE PORTS' VIEW
  a_power_budget_reg :
  assert property (@(posedge clk) disable iff (!rst_n) active <= budget_reg);
  a_power_ports :
  assert property (@(posedge clk) disable iff (!rst_n) (POWER_W + 6)'(active) == port_power);
  a_budget_locked :
  assert property (@(posedge clk) disable iff (!rst_n) busy || boot_busy || fuse_busy |=> $stable(budget_reg));
  a_table_locked :
  assert property (@(posedge clk) disable iff (!rst_n) busy || boot_busy || fuse_busy |=> $stable(type_table));
  a_run_answered :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> outstanding_q == '0);

  for (genvar c = 0; c < N_CLUSTERS; c++) begin : g_port
    a_done_held :
    assert property (@(posedge clk) disable iff (!rst_n) cluster_done[c] |-> outstanding_q[c]);
    a_launch_answered_first :
    assert property (@(posedge clk) disable iff (!rst_n) launch[c] |-> !outstanding_q[c]);
    a_launch_group :
    assert property (@(posedge clk) disable iff (!rst_n) launch[c] |-> lane_valid != '0 && members_distinct);
    a_launch_enabled_once :
    assert property (@(posedge clk) disable iff (!rst_n) launch[c] |-> (members & ~(enabled_q[c] & ~launched_q[c])) == '0);
  end

  // TIME ESTIMATE OF THE RUN
  // An estimate left running by an aborted run is restarted by START, and
  // its done pulse must never let the new run go on.
  logic own_estimate_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      own_estimate_q <= 1'b0;
    end else if (start_taken) begin
      own_estimate_q <= 1'b0;
    end else if (time_done && busy) begin
      own_estimate_q <= 1'b1;
    end
  end

  a_estimate_own :
  assert property (@(posedge clk) disable iff (!rst_n) prep_sum |-> own_estimate_q);

  // RUN START FROM IDLE STATE
  // State that START does not load is idle when START is taken. Running
  // groups and active power are covered by a_idle_empty and a_power_ports.
  // The scan and form pipelines may still drain an aborted run's work then,
  // so they are checked where the run first uses them. Forming registers not
  // named here are written before they are read in every group.
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start_taken |->
      release_quiet && release_power == '0 && take_quiet && prep_quiet);
  a_start_loaded :
  assert property (@(posedge clk) disable iff (!rst_n) start_taken |=>
      prep_time && busy && !abort_flag && time_fresh && time_quiet && sums_clear && counts_clear &&
      pending == enabled_q);

  // The form comparators answer FORM_LAT cycles after their issue.
  logic [FORM_LAT-1:0] form_age_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      form_age_q <= '0;
    end else begin
      form_age_q <= {form_age_q[FORM_LAT-2:0], form_issue};
    end
  end

  a_scan_fresh :
  assert property (@(posedge clk) disable iff (!rst_n)
      scan_start |-> scan_control == '0 && scan_stages == '0 && crit_stages == '0);
  a_form_fresh :
  assert property (@(posedge clk) disable iff (!rst_n) form_issue |-> form_age_q == '0 && form_valid == '0);
  a_form_answer :
  assert property (@(posedge clk) disable iff (!rst_n) form_valid != '0 |-> form_age_q[FORM_LAT-1]);

endmodule

bind tj_sched tj_sched_chk #(
    .N_CLUSTERS(N_CLUSTERS),
    .N_MEMS    (N_MEMS),
    .GROUP_W   (GROUP_W),
    .FORM_CMPS (FORM_CMPS)
) u_sched_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .active       (active_q),
    .budget       (budget_q),
    .release_power(u_power.release_q + u_power.release_sum),
    .launch_power (launch_add),
    .busy         (busy_q),
    .done         (done_q),
    .diag         (phases_q.diag),
    .running      (running_q),
    .idle         (cl_idle),
    .cluster_done (cl_done),
    .launch       (launch_pulse),
    .mark         (mark_pulse),
    .group_weight (group_weight_q),
    .pending      (pending_q),
    .taken        (taken),
    .lane_valid   (lane_valid_q),
    .start        (ctl.start),
    .enable       (ctl.enable),
    .budget_reg   (ctl.budget),
    .type_table   (ctl.type_table),
    .boot_busy    (boot_busy_i),
    .fuse_busy    (fuse_busy_i),
    .lane_mem     (lane_mem_q),
    .entry_weight (group_entry.weight),
    .start_taken  (ctl.start && state_q == ST_IDLE),
    .prep_time    (state_q == ST_PREP_TIME),
    .prep_sum     (state_q == ST_PREP_SUM),
    .scan_start   (state_q == ST_SCAN),
    .form_issue   (state_q == ST_FORM_ISSUE),
    .time_done    (time_done),
    .time_fresh   (u_time.state_q == 2'd1 && u_time.index_q == '0 && u_time.ops_q == '0 && u_time.pause_q == '0),
    .time_quiet   (!u_time.done_q && !u_time.elem_valid_q),
    .abort_flag   (abort_q),
    .release_quiet(u_power.release_stage_q == '0 && u_power.release_part_q == '0),
    .take_quiet   (!u_pending.take_q && !u_pending.take_launch_q),
    .prep_quiet   (!u_pending.prep_add_q && !u_pending.total_add_q),
    .sums_clear   (work_q == '0 && full_time_q == '0 && u_pending.work_total_q == '0 && u_pending.work_running_q == '0),
    .counts_clear (u_pending.quarter_q == '0 && index_q == '0 && cycles_q == '0),
    .scan_control ({u_scan.issue_q, u_scan.draining_q, u_scan.done_q}),
    .scan_stages  ({u_scan.s1_valid_q, u_scan.s2_valid_q, u_scan.s3_valid_q, u_scan.s4_valid_q}),
    .crit_stages  ({u_scan.u_crit_cmp.valid1_q, u_scan.u_crit_cmp.valid2_q, u_scan.u_crit_cmp.valid_o}),
    .form_valid   (u_form.form_valid)
);
