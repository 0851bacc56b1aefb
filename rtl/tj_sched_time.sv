// Group time and work estimates per memory type, taken from the program at run start.
module tj_sched_time
  import tj_pkg::*;
#(
    parameter int G_W = 24,
    parameter int E_W = 32
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 start_i,
    input  logic            [      2:0]          section_sel_i,  // selected sections by section_e
           tj_prog_if.march                      prog,
    input  type_entry_t     [TYPES-1:0]          type_table_i,
    output logic                                 done_o,
    output logic            [TYPES-1:0][G_W-1:0] gtime_o,
    output logic            [TYPES-1:0][E_W-1:0] gwork_o
);

  localparam int OPS_W = 10;
  localparam int SUM_W = 32;
  localparam int TOTAL_W = SUM_W + 9;
  localparam int GROUP_OVERHEAD = 32;  // cycles added per group for preload, drain and results

  typedef enum logic [1:0] {
    TIME_IDLE,
    TIME_OPS,
    TIME_TYPE
  } time_state_e;

  time_state_e                          state_q;
  logic        [        5:0]            index_q;
  logic        [        2:0][OPS_W-1:0] ops_q;  // per section
  logic        [        2:0][SUM_W-1:0] pause_q;
  logic                                 done_q;

  // Element stage of the totals
  logic                                 elem_valid_q;
  march_elem_t                          elem_q;
  logic        [        2:0]            elem_in_q;  // inside each selected section

  // Type stage of the group time
  logic        [TOTAL_W-1:0]            main_time_q;
  logic        [TOTAL_W-1:0]            spare_time_q;
  logic        [TOTAL_W-1:0]            fixed_time_q;  // pauses and overhead

  logic                                 elem_issue;
  logic                                 type_issue;
  logic        [ TYPE_W-1:0]            issue_type;
  logic        [ TYPE_W-1:0]            time_type;
  logic        [ TYPE_W-1:0]            work_type;
  logic        [  OPS_W-1:0]            main_ops;
  logic        [        2:0]            spare_row_count;  // physical spare rows, Rs/S
  /* verilator lint_off UNUSEDSIGNAL */
  type_entry_t                          entry;  // geometry fields only
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [G_W-1:0] saturate_time(logic [TOTAL_W-1:0] value);
    return value > TOTAL_W'({G_W{1'b1}}) ? {G_W{1'b1}} : G_W'(value);
  endfunction

  // The type pass runs three stages: the shifted operation counts, their sum
  // with the pauses, and the work product.
  assign elem_issue = state_q == TIME_OPS && index_q != 6'(ELEMENTS);
  assign type_issue = state_q == TIME_TYPE && index_q < 6'(TYPES);
  assign issue_type = TYPE_W'(index_q);
  assign time_type = TYPE_W'(index_q - 6'd1);
  assign work_type = TYPE_W'(index_q - 6'd2);
  assign entry = type_table_i[issue_type];

  // The spare section runs once per spare kind, over Rs/S rows in the row pass.
  assign spare_row_count = entry.spare_rows >> entry.row_seg_bits;
  assign main_ops = ops_q[SEC_ARRAY] + ops_q[SEC_VERIFY] + (entry.spare_cols != '0 ? ops_q[SEC_SPARE] : '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q      <= TIME_IDLE;
      index_q      <= '0;
      ops_q        <= '0;
      pause_q      <= '0;
      gtime_o      <= '0;
      gwork_o      <= '0;
      done_q       <= 1'b0;
      elem_valid_q <= 1'b0;
      elem_q       <= '0;
      elem_in_q    <= '0;
      main_time_q  <= '0;
      spare_time_q <= '0;
      fixed_time_q <= '0;
    end else begin
      done_q       <= 1'b0;
      elem_valid_q <= elem_issue;

      // Element selection, then its sums
      if (elem_issue) begin
        elem_q <= prog.elem[ELEM_W'(index_q)];
        for (int s = 0; s < 3; s++) begin
          elem_in_q[s] <= ELEM_W'(index_q) >= prog.section[s].first && ELEM_W'(index_q) <= prog.section[s].last &&
              section_sel_i[s];
        end
      end
      if (elem_valid_q) begin
        for (int s = 0; s < 3; s++) begin
          if (elem_in_q[s]) begin
            if (elem_q.pause) begin
              pause_q[s] <= pause_q[s] + SUM_W'(pause_cycles_of(elem_q));
            end else begin
              ops_q[s] <= ops_q[s] + OPS_W'(elem_q.op_count);
            end
          end
        end
      end

      // Time and work per type
      if (type_issue) begin
        main_time_q  <= TOTAL_W'(main_ops) << entry.addr_bits;
        spare_time_q <= '0;
        if (spare_row_count != '0) begin
          spare_time_q <= (TOTAL_W'(ops_q[SEC_SPARE]) * TOTAL_W'(spare_row_count)) << entry.col_bits;
        end
      end
      if (state_q == TIME_TYPE && index_q == '0) begin
        fixed_time_q <= TOTAL_W'(pause_q[SEC_SPARE]) + TOTAL_W'(pause_q[SEC_ARRAY]) + TOTAL_W'(pause_q[SEC_VERIFY]) +
            TOTAL_W'(GROUP_OVERHEAD);
      end
      if (state_q == TIME_TYPE && index_q >= 6'd1 && index_q <= 6'(TYPES)) begin
        gtime_o[time_type] <= saturate_time(main_time_q + spare_time_q + fixed_time_q);
      end
      if (state_q == TIME_TYPE && index_q >= 6'd2) begin
        gwork_o[work_type] <= E_W'(type_table_i[work_type].weight) * E_W'(gtime_o[work_type]);
      end

      unique case (state_q)
        TIME_IDLE: begin
        end

        // One cycle past the last element drains the element stage.
        TIME_OPS: begin
          index_q <= index_q + 1'b1;
          if (index_q == 6'(ELEMENTS)) begin
            state_q <= TIME_TYPE;
            index_q <= '0;
          end
        end

        TIME_TYPE: begin
          index_q <= index_q + 1'b1;
          if (index_q == 6'(TYPES + 1)) begin
            state_q <= TIME_IDLE;
            done_q  <= 1'b1;
          end
        end

        default: state_q <= TIME_IDLE;
      endcase

      // A start restarts the estimate from any state. It also drops the done
      // pulse of an estimate that an aborted run left running.
      if (start_i) begin
        state_q      <= TIME_OPS;
        index_q      <= '0;
        ops_q        <= '0;
        pause_q      <= '0;
        elem_valid_q <= 1'b0;
        done_q       <= 1'b0;
      end
    end
  end

  assign done_o = done_q;

endmodule
