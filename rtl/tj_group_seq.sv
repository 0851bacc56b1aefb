// Group sequencer of one cluster: test phases, repair commands and verdicts.
module tj_group_seq
  import tj_pkg::*;
(
    input  logic                                               clk,
    input  logic                                               rst_n,
    // launch and completion
    input  logic                                               launch_i,
    input  logic           [    LANES-1:0]                     launch_lanes_i,
    input  logic           [    LANES-1:0][     MEM_IDX_W-1:0] launch_mem_i,
    input  type_entry_t                                        launch_entry_i,
    input  phase_sel_t                                         launch_phases_i,
    input  logic                                               abort_i,
    input  logic                                               hold_i,
    output logic                                               idle_o,
    output logic                                               record_o,
    output logic                                               done_o,
    output logic           [    LANES-1:0]                     group_lanes_o,
    output mem_result_t    [    LANES-1:0]                     result_o,
    // command bus fields
    output logic           [    LANES-1:0]                     lane_valid_o,
    output logic           [    LANES-1:0][     MEM_IDX_W-1:0] lane_mem_o,
    output rmode_e                                             rmode_o,
    output mg_op_e                                             mg_op_o,
    output logic           [MEM_IDX_W-1:0]                     mg_mem_o,
    output logic                                               mg_col_o,
    output logic           [          1:0]                     mg_spare_o,
    output logic                                               mg_en_o,
    output logic           [    ROW_W-1:0]                     mg_addr_o,
    // march engine
           tj_march_if.seq                                     march,
    // lane register
    input  resp_t          [    LANES-1:0]                     lane_resp_i,
    output logic           [    LANES-1:0]                     route_lanes_o,
    output section_e                                           route_section_o,
    output logic                                               diag_on_o,
    // analyzers
    output logic           [    LANES-1:0]                     bira_load_o,
    output logic                                               bira_load_verify_o,
    output type_entry_t                                        bira_entry_o,
    output logic           [    LANES-1:0][MAX_SPARE_ROWS-1:0] bira_row_good_o,
    output logic           [    LANES-1:0][MAX_SPARE_COLS-1:0] bira_col_good_o,
    output repair_state_t  [    LANES-1:0]                     bira_state_o,
    output logic           [    LANES-1:0]                     bira_finish_o,
    input  logic           [    LANES-1:0]                     bira_all_failed_i,
    input  logic           [    LANES-1:0]                     bira_result_valid_i,
    input  logic           [    LANES-1:0]                     bira_repairable_i,
    input  repair_state_t  [    LANES-1:0]                     bira_repair_i,
    input  logic           [    LANES-1:0][MAX_SPARE_ROWS-1:0] bira_suspect_rows_i,
    input  logic           [    LANES-1:0][MAX_SPARE_COLS-1:0] bira_suspect_cols_i,
    input  logic           [    LANES-1:0]                     bira_uncovered_i
);

  // A compared read is tracked from the command flop until its failing word
  // has left the lane register, which is 3 + latency cycles later.
  localparam int PIPE_DEPTH = RESP_FIXED + MAX_LATENCY + 2;
  localparam int RETRY_W = 3;

  // per-lane management work, lowest bit first
  localparam logic [2:0] TODO_CLEAR = 3'd0;
  localparam logic [2:0] TODO_ROW = 3'd1;  // four row writes
  localparam logic [2:0] TODO_COL = 3'd5;  // two column writes
  localparam logic [2:0] TODO_READ = 3'd7;
  localparam int TODO_W = 8;

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_NEXT,    // pick and enter the next step
    ST_BATCH,   // management commands and state reads
    ST_START,   // load analyzers, start the march
    ST_RUN,
    ST_DRAIN,   // failing words still in flight
    ST_RESULT,  // waiting for analyzer results
    ST_DECIDE,
    ST_ABORT,
    ST_RECORD,
    ST_DONE
  } state_e;

  typedef enum logic [3:0] {
    STEP_LAUNCH,
    STEP_PREPARE,
    STEP_SPARE_ROW,
    STEP_SPARE_COL,
    STEP_ARRAY,
    STEP_REPAIR,
    STEP_VERIFY,
    STEP_DECIDE,
    STEP_FINAL,
    STEP_ABORT
  } step_e;

  localparam int STEPS = 10;

  // GROUP REGISTERS
  state_e state_q;
  step_e step_q;
  logic [LANES-1:0] group_lanes_q;
  logic [LANES-1:0] table_q;
  logic [LANES-1:0][MEM_IDX_W-1:0] lane_mem_q;
  type_entry_t entry_q;
  phase_sel_t phases_q;
  logic retry_round_q;
  rmode_e rmode_q;
  section_e section_q;
  logic row_map_q;

  // PER-LANE REGISTERS
  repair_state_t [LANES-1:0] lane_state_q;
  logic [LANES-1:0][MAX_SPARE_ROWS-1:0] bad_rows_q;
  logic [LANES-1:0][MAX_SPARE_COLS-1:0] bad_cols_q;
  logic [LANES-1:0] array_fail_q;
  logic [LANES-1:0] verify_fail_q;
  repair_state_t [LANES-1:0] repair_q;
  verdict_e [LANES-1:0] candidate_q;  // outcome of the array phase
  verdict_e [LANES-1:0] verdict_q;  // NOT_TESTED until final
  logic [LANES-1:0][RETRY_W-1:0] retries_q;
  logic [LANES-1:0][TODO_W-1:0] todo_q;
  logic [LANES-1:0] state_wait_q;
  logic [LANES-1:0] result_wait_q;

  // MARCH AND RESPONSE TRACKING
  logic march_active_q;
  logic march_seen_busy_q;
  logic [PIPE_DEPTH-1:0] pipe_q;
  logic march_compare;
  logic [PIPE_DEPTH-1:0] pipe_window;
  logic pending;
  logic march_over;

  assign march_compare = march.op_valid && march.op_compare && !march.op_write;

  always_comb begin
    pipe_window = '0;
    for (int i = 0; i < PIPE_DEPTH; i++) begin
      pipe_window[i] = i <= RESP_FIXED + 1 + int'(entry_q.latency);
    end
  end

  assign pending = march_compare || |(pipe_q & pipe_window);
  assign march_over = march.done || (march_seen_busy_q && !march.busy);

  // SPARE LIMITS
  logic [2:0] spare_rows;
  logic [1:0] spare_cols;
  logic [MAX_SPARE_ROWS-1:0] row_mask;
  logic [MAX_SPARE_COLS-1:0] col_mask;
  logic [RETRY_W-1:0] retry_limit;

  assign spare_rows  = entry_q.spare_rows;
  assign spare_cols  = entry_q.spare_cols;
  assign retry_limit = spare_rows + RETRY_W'(spare_cols);

  always_comb begin
    for (int i = 0; i < MAX_SPARE_ROWS; i++) begin
      row_mask[i] = i < int'(spare_rows);
    end
    for (int j = 0; j < MAX_SPARE_COLS; j++) begin
      col_mask[j] = j < int'(spare_cols);
    end
  end

  // COMMITTED SPARES OF EACH LANE
  logic [LANES-1:0][MAX_SPARE_ROWS-1:0] committed_rows;
  logic [LANES-1:0][MAX_SPARE_COLS-1:0] committed_cols;

  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      committed_rows[k] = lane_state_q[k].row_committed & lane_state_q[k].row_en;
      committed_cols[k] = lane_state_q[k].col_committed & lane_state_q[k].col_en;
    end
  end

  // STEP SELECTION
  logic verify_needed;
  logic [STEPS-1:0] step_on;
  step_e next_step;

  always_comb begin
    verify_needed = 1'b0;
    for (int k = 0; k < LANES; k++) begin
      verify_needed |= table_q[k] && candidate_q[k] != VERDICT_UNREPAIRABLE;
    end
  end

  always_comb begin
    step_on = '0;
    step_on[STEP_PREPARE] = retry_round_q || phases_q.spare || phases_q.array;
    step_on[STEP_SPARE_ROW] = !retry_round_q && phases_q.spare && spare_rows != 3'd0;
    step_on[STEP_SPARE_COL] = !retry_round_q && phases_q.spare && spare_cols != 2'd0;
    step_on[STEP_ARRAY] = phases_q.array;
    step_on[STEP_REPAIR] = (phases_q.array && phases_q.repair) || (phases_q.verify && verify_needed);
    step_on[STEP_VERIFY] = phases_q.verify && verify_needed;
    step_on[STEP_DECIDE] = 1'b1;
    step_on[STEP_FINAL] = 1'b1;
  end

  always_comb begin
    logic found;
    found = 1'b0;
    next_step = STEP_FINAL;
    for (int s = 0; s < STEPS; s++) begin
      if (!found && s > int'(step_q) && step_on[s]) begin
        found = 1'b1;
        next_step = step_e'(s);
      end
    end
  end

  // MANAGEMENT PICK
  logic pick_valid;
  logic [LANE_W-1:0] pick_lane;
  logic [2:0] pick_bit;

  always_comb begin
    pick_valid = 1'b0;
    pick_lane  = '0;
    pick_bit   = '0;
    for (int k = 0; k < LANES; k++) begin
      for (int b = 0; b < TODO_W; b++) begin
        if (!pick_valid && todo_q[k][b]) begin
          pick_valid = 1'b1;
          pick_lane  = LANE_W'(unsigned'(k));
          pick_bit   = 3'(unsigned'(b));
        end
      end
    end
  end

  always_comb begin
    logic [1:0] row_spare;
    logic column_spare;
    row_spare = 2'(pick_bit - TODO_ROW);
    column_spare = 1'(pick_bit - TODO_COL);
    mg_op_o = MG_NONE;
    mg_mem_o = lane_mem_q[pick_lane];
    mg_col_o = 1'b0;
    mg_spare_o = '0;
    mg_en_o = 1'b0;
    mg_addr_o = '0;
    if (pick_valid) begin
      if (pick_bit == TODO_CLEAR) begin
        mg_op_o = MG_CLEAR_NEW;
      end else if (pick_bit == TODO_READ) begin
        mg_op_o = MG_READ;
      end else if (pick_bit < TODO_COL) begin
        mg_op_o = MG_WRITE;
        mg_spare_o = row_spare;
        mg_en_o = 1'b1;
        mg_addr_o = repair_q[pick_lane].row_addr[row_spare];
      end else begin
        mg_op_o = MG_WRITE;
        mg_col_o = 1'b1;
        mg_spare_o = 2'(column_spare);
        mg_en_o = 1'b1;
        mg_addr_o = ROW_W'(repair_q[pick_lane].col_bit[column_spare]);
      end
    end
  end

  // LANE WORK FOR A STEP
  logic [LANES-1:0][TODO_W-1:0] prepare_todo;
  logic [LANES-1:0][TODO_W-1:0] repair_todo;
  logic [LANES-1:0][TODO_W-1:0] final_todo;
  logic [LANES-1:0][TODO_W-1:0] abort_todo;

  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      prepare_todo[k] = '0;
      prepare_todo[k][TODO_READ] = table_q[k];
      prepare_todo[k][TODO_CLEAR] = table_q[k] && retry_round_q;

      repair_todo[k] = '0;
      if (table_q[k]) begin
        if (phases_q.array && phases_q.repair) begin
          repair_todo[k][TODO_CLEAR] = 1'b1;
          if (candidate_q[k] == VERDICT_REPAIRED) begin
            repair_todo[k][TODO_ROW+:MAX_SPARE_ROWS] = repair_q[k].row_en;
            repair_todo[k][TODO_COL+:MAX_SPARE_COLS] = repair_q[k].col_en;
          end
        end
        repair_todo[k][TODO_READ] = phases_q.verify && verify_needed;
      end

      // A passing lane keeps uncommitted spares from an earlier run, so a
      // verify-only run does not undo soft repair.
      final_todo[k] = '0;
      final_todo[k][TODO_CLEAR] = group_lanes_q[k] &&
          (verdict_q[k] == VERDICT_UNREPAIRABLE || verdict_q[k] == VERDICT_VERIFY_FAIL);

      abort_todo[k] = '0;
      abort_todo[k][TODO_CLEAR] = group_lanes_q[k];
    end
  end

  // SPARE ROW ELEMENT OF A FAILING WORD
  // A spare-row pass walks port rows 0 to Rs/S - 1, so the line of a failing word is below four and is
  // the index of the element it marks. With col_high = 0 the line is the address shifted right by
  // col_bits - row_seg_bits, which is 2 to 4 for a legal entry.
  logic [LANES-1:0][1:0] fail_spare_row;
  logic [2:0] line_shift;
  logic [3:0] segment_low;  // lowest segment bit with col_high = 1

  assign line_shift  = entry_q.col_bits - 3'(entry_q.row_seg_bits);
  assign segment_low = entry_q.addr_bits - 4'(entry_q.row_seg_bits);

  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      logic [ADDR_W-1:0] address;
      logic [1:0] segment;
      address = lane_resp_i[k].addr;
      segment = 2'(address >> segment_low);
      if (entry_q.col_high) begin
        case (entry_q.row_seg_bits)
          2'd0: fail_spare_row[k] = address[1:0];
          2'd1: fail_spare_row[k] = {address[0], segment[0]};
          default: fail_spare_row[k] = segment;
        endcase
      end else begin
        case (line_shift)
          3'd2: fail_spare_row[k] = address[3:2];
          3'd3: fail_spare_row[k] = address[4:3];
          default: fail_spare_row[k] = address[5:4];
        endcase
      end
    end
  end

  // ROUTING
  logic route_on;
  logic in_section;
  logic early_exit;
  logic [LANES-1:0] lane_fail;

  assign in_section = state_q == ST_START || state_q == ST_RUN || state_q == ST_DRAIN;
  assign route_on   = in_section && (step_q == STEP_ARRAY || step_q == STEP_VERIFY);

  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      lane_fail[k] = lane_resp_i[k].fail && table_q[k];
    end
  end

  // Without diagnosis an array phase ends once no lane can be repaired.
  assign early_exit = step_q == STEP_ARRAY && !phases_q.diag && |table_q && (&(bira_all_failed_i | ~table_q));

  // VERIFY DECISION
  // A lane analyzed without REPAIR is VERIFY_FAIL when verify fails and
  // REPAIRABLE when spares from an earlier run cover its fails.
  logic [LANES-1:0] retry_lanes;
  verdict_e [LANES-1:0] decided;

  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      logic suspects;
      logic suspects_new;
      suspects = |bira_suspect_rows_i[k] || |bira_suspect_cols_i[k];
      suspects_new = !(|(bira_suspect_rows_i[k] & committed_rows[k])) && !(|(bira_suspect_cols_i[k] & committed_cols[k]));
      retry_lanes[k] = 1'b0;
      decided[k] = candidate_q[k];
      if (verify_fail_q[k] && candidate_q[k] != VERDICT_UNREPAIRABLE) begin
        decided[k] = VERDICT_VERIFY_FAIL;
        if (candidate_q[k] == VERDICT_REPAIRED && !bira_uncovered_i[k] && suspects && suspects_new
            && retries_q[k] < retry_limit) begin
          retry_lanes[k] = table_q[k];
        end
      end
    end
  end

  // OUTPUTS
  // No launch is taken while the cluster is in reset.
  assign idle_o = rst_n && state_q == ST_IDLE;
  assign record_o = state_q == ST_RECORD;
  assign done_o = state_q == ST_DONE;
  assign group_lanes_o = group_lanes_q;
  assign lane_valid_o = table_q;
  assign lane_mem_o = lane_mem_q;
  assign rmode_o = rmode_q;
  assign route_lanes_o = route_on ? table_q : '0;
  assign route_section_o = section_q;
  assign diag_on_o = phases_q.diag;

  assign march.start = state_q == ST_START;
  assign march.section = section_q;
  assign march.row_map = row_map_q;
  assign march.entry = entry_q;
  assign march.abort = march_active_q && (state_q == ST_ABORT || early_exit);
  assign march.hold = phases_q.diag && hold_i;

  assign bira_load_o = state_q == ST_START && (step_q == STEP_ARRAY || step_q == STEP_VERIFY) ? table_q : '0;
  assign bira_load_verify_o = step_q == STEP_VERIFY;
  assign bira_entry_o = entry_q;
  assign bira_state_o = lane_state_q;
  assign bira_finish_o = state_q == ST_DRAIN && step_q == STEP_ARRAY && !pending ? table_q : '0;

  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      bira_row_good_o[k] = ~bad_rows_q[k];
      bira_col_good_o[k] = ~bad_cols_q[k];
    end
  end

  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      logic keep_new;
      keep_new = verdict_q[k] == VERDICT_REPAIRED || verdict_q[k] == VERDICT_REPAIRABLE;
      result_o[k].verdict = verdict_q[k];
      result_o[k].retries = retries_q[k];
      result_o[k].new_rows = keep_new ? repair_q[k].row_en : '0;
      result_o[k].new_cols = keep_new ? repair_q[k].col_en : '0;
      result_o[k].bad_rows = bad_rows_q[k];
      result_o[k].bad_cols = bad_cols_q[k];
    end
  end

  // MARCH AND PIPE TRACKING
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      march_active_q <= 1'b0;
      march_seen_busy_q <= 1'b0;
      pipe_q <= '0;
    end else begin
      pipe_q <= {pipe_q[PIPE_DEPTH-2:0], march_compare};
      if (march.start) begin
        march_active_q <= 1'b1;
        march_seen_busy_q <= 1'b0;
      end else if (march_active_q) begin
        march_seen_busy_q <= march_seen_busy_q || march.busy;
        if (march_over) begin
          march_active_q <= 1'b0;
        end
      end
    end
  end

  // SEQUENCER
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      step_q <= STEP_LAUNCH;
      group_lanes_q <= '0;
      table_q <= '0;
      lane_mem_q <= '0;
      entry_q <= '0;
      phases_q <= '0;
      retry_round_q <= 1'b0;
      rmode_q <= RMODE_OFF;
      section_q <= SEC_SPARE;
      row_map_q <= 1'b0;
      lane_state_q <= '0;
      bad_rows_q <= '0;
      bad_cols_q <= '0;
      array_fail_q <= '0;
      verify_fail_q <= '0;
      repair_q <= '0;
      candidate_q <= '{default: VERDICT_NOT_TESTED};
      verdict_q <= '{default: VERDICT_NOT_TESTED};
      retries_q <= '0;
      todo_q <= '0;
      state_wait_q <= '0;
      result_wait_q <= '0;
    end else begin
      // management issue and state capture
      if (pick_valid) begin
        todo_q[pick_lane][pick_bit] <= 1'b0;
        if (pick_bit == TODO_READ) begin
          state_wait_q[pick_lane] <= 1'b1;
        end
      end
      for (int k = 0; k < LANES; k++) begin
        if (state_wait_q[k] && lane_resp_i[k].state) begin
          state_wait_q[k] <= 1'b0;
          lane_state_q[k] <= repair_state_t'(lane_resp_i[k].vec[REPAIR_STATE_W-1:0]);
        end
      end

      // failing words of a section
      if (in_section) begin
        for (int k = 0; k < LANES; k++) begin
          if (lane_fail[k]) begin
            case (step_q)
              STEP_SPARE_ROW: begin
                if (row_mask[fail_spare_row[k]] && !committed_rows[k][fail_spare_row[k]]) begin
                  bad_rows_q[k][fail_spare_row[k]] <= 1'b1;
                end
              end
              STEP_SPARE_COL: begin
                bad_cols_q[k] <= bad_cols_q[k] | (lane_resp_i[k].vec[MAX_SPARE_COLS-1:0] & col_mask & ~committed_cols[k]);
              end
              STEP_ARRAY: array_fail_q[k] <= 1'b1;
              STEP_VERIFY: verify_fail_q[k] <= 1'b1;
              default: ;
            endcase
          end
        end
      end

      // analyzer results
      for (int k = 0; k < LANES; k++) begin
        if (result_wait_q[k] && bira_result_valid_i[k]) begin
          result_wait_q[k] <= 1'b0;
          repair_q[k] <= bira_repair_i[k];
          if (!array_fail_q[k]) begin
            candidate_q[k] <= VERDICT_PASS;
          end else if (!bira_repairable_i[k]) begin
            candidate_q[k] <= VERDICT_UNREPAIRABLE;
          end else if (phases_q.repair) begin
            candidate_q[k] <= VERDICT_REPAIRED;
          end else begin
            candidate_q[k] <= VERDICT_REPAIRABLE;
          end
        end
      end

      case (state_q)
        ST_IDLE: begin
          if (launch_i) begin
            state_q <= ST_NEXT;
            step_q <= STEP_LAUNCH;
            group_lanes_q <= launch_lanes_i;
            table_q <= launch_lanes_i;
            lane_mem_q <= launch_mem_i;
            entry_q <= launch_entry_i;
            phases_q <= launch_phases_i;
            retry_round_q <= 1'b0;
            bad_rows_q <= '0;
            bad_cols_q <= '0;
            array_fail_q <= '0;
            verify_fail_q <= '0;
            repair_q <= '0;
            candidate_q <= '{default: VERDICT_PASS};
            verdict_q <= '{default: VERDICT_NOT_TESTED};
            retries_q <= '0;
          end
        end

        ST_NEXT: begin
          step_q <= next_step;
          case (next_step)
            STEP_PREPARE: begin
              todo_q  <= prepare_todo;
              state_q <= ST_BATCH;
            end
            STEP_SPARE_ROW: begin
              section_q <= SEC_SPARE;
              row_map_q <= 1'b1;
              rmode_q   <= RMODE_ROW_MAP;
              state_q   <= ST_START;
            end
            STEP_SPARE_COL: begin
              section_q <= SEC_SPARE;
              row_map_q <= 1'b0;
              rmode_q   <= RMODE_COL_MAP;
              state_q   <= ST_START;
            end
            STEP_ARRAY: begin
              section_q <= SEC_ARRAY;
              row_map_q <= 1'b0;
              rmode_q <= RMODE_COMMITTED;
              array_fail_q <= '0;
              state_q <= ST_START;
            end
            STEP_REPAIR: begin
              todo_q  <= repair_todo;
              state_q <= ST_BATCH;
            end
            STEP_VERIFY: begin
              section_q <= SEC_VERIFY;
              row_map_q <= 1'b0;
              rmode_q <= RMODE_ACTIVE;
              verify_fail_q <= '0;
              state_q <= ST_START;
            end
            STEP_DECIDE: state_q <= ST_DECIDE;
            default: begin
              todo_q  <= final_todo;
              state_q <= ST_BATCH;
            end
          endcase
        end

        ST_BATCH: begin
          if (!pick_valid && state_wait_q == '0) begin
            state_q <= step_q == STEP_FINAL || step_q == STEP_ABORT ? ST_RECORD : ST_NEXT;
          end
        end

        ST_START: state_q <= ST_RUN;

        ST_RUN: begin
          if (!march_active_q) begin
            state_q <= ST_DRAIN;
          end
        end

        // The analyzer classifies a verify word two cycles after it leaves the
        // lane register. The decide step comes later than that, so it needs no wait.
        ST_DRAIN: begin
          if (!pending) begin
            if (step_q == STEP_ARRAY) begin
              result_wait_q <= table_q;
              state_q <= ST_RESULT;
            end else begin
              state_q <= ST_NEXT;
            end
          end
        end

        ST_RESULT: begin
          if (result_wait_q == '0) begin
            state_q <= ST_NEXT;
          end
        end

        ST_DECIDE: begin
          for (int k = 0; k < LANES; k++) begin
            if (table_q[k] && !retry_lanes[k]) begin
              verdict_q[k] <= decided[k];
            end
            if (retry_lanes[k]) begin
              retries_q[k]  <= retries_q[k] + RETRY_W'(1'b1);
              bad_rows_q[k] <= bad_rows_q[k] | bira_suspect_rows_i[k];
              bad_cols_q[k] <= bad_cols_q[k] | bira_suspect_cols_i[k];
            end
          end
          state_q <= ST_NEXT;
          if (|retry_lanes) begin
            table_q <= retry_lanes;
            retry_round_q <= 1'b1;
            step_q <= STEP_LAUNCH;
            array_fail_q <= '0;
            verify_fail_q <= '0;
          end
        end

        ST_ABORT: begin
          if (!march_active_q && !pending && result_wait_q == '0) begin
            todo_q  <= abort_todo;
            step_q  <= STEP_ABORT;
            state_q <= ST_BATCH;
          end
        end

        ST_RECORD: state_q <= ST_DONE;

        ST_DONE: begin
          state_q <= ST_IDLE;
          table_q <= '0;
          rmode_q <= RMODE_OFF;
        end

        default: state_q <= ST_IDLE;
      endcase

      // abort at any point before the final step
      if (abort_i && state_q != ST_IDLE && state_q != ST_ABORT && state_q != ST_RECORD && state_q != ST_DONE
          && step_q != STEP_FINAL && step_q != STEP_ABORT) begin
        state_q <= ST_ABORT;
        todo_q <= '0;
        verdict_q <= '{default: VERDICT_ABORTED};
      end
    end
  end

endmodule
