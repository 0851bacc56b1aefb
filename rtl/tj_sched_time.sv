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

  time_state_e                  state_q;
  logic        [5:0]            index_q;
  logic        [2:0][OPS_W-1:0] ops_q;  // per section
  logic        [2:0][SUM_W-1:0] pause_q;
  logic                         done_q;

  // The spare section runs once per spare kind, over Rs rows in the row pass.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [TOTAL_W-1:0] group_time(type_entry_t entry);  // geometry fields only
    logic [TOTAL_W-1:0] total;
    logic [  OPS_W-1:0] main_ops;
    main_ops = ops_q[SEC_ARRAY] + ops_q[SEC_VERIFY] + (entry.spare_cols != '0 ? ops_q[SEC_SPARE] : '0);
    total = TOTAL_W'(main_ops) << entry.addr_bits;
    if (entry.spare_rows != '0) begin
      total = total + ((TOTAL_W'(ops_q[SEC_SPARE]) * TOTAL_W'(entry.spare_rows)) << entry.col_bits);
    end
    total = total + TOTAL_W'(pause_q[SEC_SPARE]) + TOTAL_W'(pause_q[SEC_ARRAY]) + TOTAL_W'(pause_q[SEC_VERIFY]) +
        TOTAL_W'(GROUP_OVERHEAD);
    return total;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [G_W-1:0] saturate_time(logic [TOTAL_W-1:0] value);
    return value > TOTAL_W'({G_W{1'b1}}) ? {G_W{1'b1}} : G_W'(value);
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= TIME_IDLE;
      index_q <= '0;
      ops_q   <= '0;
      pause_q <= '0;
      gtime_o <= '0;
      gwork_o <= '0;
      done_q  <= 1'b0;
    end else begin
      done_q <= 1'b0;
      unique case (state_q)
        TIME_IDLE: begin
        end

        // Operation and pause totals of the selected sections
        TIME_OPS: begin
          for (int s = 0; s < 3; s++) begin
            if (ELEM_W'(index_q) >= prog.section[s].first && ELEM_W'(index_q) <= prog.section[s].last && section_sel_i[s])
            begin
              if (prog.elem[ELEM_W'(index_q)].pause) begin
                pause_q[s] <= pause_q[s] + SUM_W'(pause_cycles_of(prog.elem[ELEM_W'(index_q)]));
              end else begin
                ops_q[s] <= ops_q[s] + OPS_W'(prog.elem[ELEM_W'(index_q)].op_count);
              end
            end
          end
          index_q <= index_q + 1'b1;
          if (index_q == 6'(ELEMENTS - 1)) begin
            state_q <= TIME_TYPE;
            index_q <= '0;
          end
        end

        // Time and work per type. The work product trails the time by one cycle.
        TIME_TYPE: begin
          if (index_q < 6'(TYPES)) begin
            gtime_o[TYPE_W'(index_q)] <= saturate_time(group_time(type_table_i[TYPE_W'(index_q)]));
          end
          if (index_q != '0) begin
            gwork_o[TYPE_W'(index_q-1'b1)] <= E_W'(type_table_i[TYPE_W'(index_q-1'b1)].weight) *
                E_W'(gtime_o[TYPE_W'(index_q-1'b1)]);
          end
          index_q <= index_q + 1'b1;
          if (index_q == 6'(TYPES)) begin
            state_q <= TIME_IDLE;
            done_q  <= 1'b1;
          end
        end

        default: state_q <= TIME_IDLE;
      endcase

      // A start restarts the estimate from any state.
      if (start_i) begin
        state_q <= TIME_OPS;
        index_q <= '0;
        ops_q   <= '0;
        pause_q <= '0;
      end
    end
  end

  assign done_o = done_q;

endmodule
