// Field registers of every cluster and the paced shift of every chain.
module tj_boot_chains
  import tj_pkg::*;
  import tj_boot_pkg::*;
#(
    parameter int N_CLUSTERS = 2,
    parameter int N_MEMS = 4,
    parameter logic [MAX_CLUSTERS*MAX_MEMS*TYPE_W-1:0] TYPE_MAP = '0
) (
    input logic clk,
    input logic rst_n,
    input logic restart_i,  // new load, cursors back to slot 0
    input geometry_t [TYPES-1:0] geometry_i,
    // load control
    input logic start_i,
    input logic pause_ok_i,  // data shifts may wait for records
    input logic frontier_open_i,  // every record is in a cluster
    input logic [OFFSET_W-1:0] frontier_i,  // lowest offset not yet in a cluster
    // store heads
    input logic [DISPATCH-1:0] head_valid_i,
    input fuse_record_t [DISPATCH-1:0] head_i,
    output logic [DISPATCH_W-1:0] pop_o,
    // records out of order in the merge
    input logic order_late_i,
    input logic [CLUSTER_W-1:0] order_cluster_i,
    // chain streams
    input logic [N_CLUSTERS-1:0] open_i,
    output logic [N_CLUSTERS-1:0] shift_o,
    output logic [N_CLUSTERS-1:0] shift_data_o,
    output logic started_o,
    output logic shifted_o,
    output logic empty_o,
    output logic [N_CLUSTERS-1:0] late_o
);

  localparam int MARK_CNT_W = $clog2(MARKER_W + 1);
  localparam int ARMED_CNT_W = 2;
  localparam int CL_SEL_W = N_CLUSTERS > 1 ? $clog2(N_CLUSTERS) : 1;

  function automatic logic [TYPE_W-1:0] type_of(int cluster, logic [MEM_IDX_W-1:0] mem);
    return TYPE_MAP[(cluster*MAX_MEMS+int'(mem))*TYPE_W+:TYPE_W];
  endfunction

  function automatic logic [MEM_IDX_W-1:0] mem_at(logic [SLOT_W-1:0] slot);
    return MEM_IDX_W'(N_MEMS - 1 - int'(slot));
  endfunction

  function automatic logic [FIELD_W-1:0] first_field(logic [2:0] rows, logic [1:0] cols);
    if (rows != '0) return '0;
    if (cols != '0) return FIELD_COL;
    return FIELD_PAD;
  endfunction

  function automatic logic [FIELD_BIT_W-1:0] last_bit(logic [4:0] row_entry,
                                                      logic [FIELD_W-1:0] field);
    if (field == FIELD_PAD) return '0;
    if (field[2]) return FIELD_BIT_W'(COL_ENTRY_W - 1);
    return FIELD_BIT_W'(row_entry - 1'b1);
  endfunction

  // Field after this one in the segment, FIELD_PAD past the last.
  function automatic logic [FIELD_W-1:0] next_field(logic [2:0] rows, logic [1:0] cols,
                                                    logic [FIELD_W-1:0] field);
    if (!field[2]) begin
      if (field + 1'b1 < rows) return field + 1'b1;
      if (cols != '0) return FIELD_COL;
      return FIELD_PAD;
    end
    if (field == FIELD_COL && cols == 2'd2) return FIELD_COL + 1'b1;
    return FIELD_PAD;
  endfunction

  function automatic armed_t armed_of(logic [MEM_IDX_W-1:0] mem, logic col, logic [1:0] spare,
                                      logic [ROW_W-1:0] addr);
    armed_t entry;
    entry.mem   = mem;
    entry.field = field_of(col, spare);
    entry.value = col ? ROW_W'(addr[BIT_W-1:0]) : addr;
    return entry;
  endfunction

  // PACE
  // A shift every other cycle from the first marker bit to the last data bit.
  // Only a load opened with a length check may hold its data shifts.
  logic step_q;
  logic started_q;
  logic [MARK_CNT_W-1:0] marker_q;  // marker bits left
  logic [OFFSET_W-1:0] position_q;  // data bit shifted next
  logic all_done;
  logic fire;
  logic marking;
  logic data_step;
  logic marker_bit;

  assign fire = started_q && step_q;
  assign marking = fire && marker_q != '0;
  assign data_step = fire && marker_q == '0 && !all_done
      && (!pause_ok_i || frontier_open_i || position_q < frontier_i);
  assign marker_bit = CHAIN_MARKER[4'(MARKER_W-marker_q)];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      step_q <= 1'b0;
    end else begin
      step_q <= !step_q;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || restart_i) begin
      started_q  <= 1'b0;
      marker_q   <= '0;
      position_q <= '0;
    end else begin
      if (start_i && !started_q) begin
        started_q <= 1'b1;
        marker_q  <= MARK_CNT_W'(MARKER_W);
      end else if (marking) begin
        marker_q <= marker_q - 1'b1;
      end
      if (data_step) begin
        position_q <= position_q + 1'b1;
      end
    end
  end

  // DISPATCH
  // The oldest records of the store go to their clusters in order, as long
  // as each finds room. A record that finds none holds back the ones behind
  // it, which are needed no earlier.
  logic [N_CLUSTERS-1:0][ARMED_CNT_W-1:0] count_q;
  logic [DISPATCH-1:0][CL_SEL_W-1:0] target;
  logic [DISPATCH-1:0] give;

  always_comb begin
    logic more;
    more  = 1'b1;
    pop_o = '0;
    for (int k = 0; k < DISPATCH; k++) begin
      int room;
      target[k] = head_i[k].cluster[CL_SEL_W-1:0];
      room = ARMED - int'(count_q[target[k]]);
      for (int j = 0; j < k; j++) begin
        if (target[j] == target[k]) begin
          room = room - 1;
        end
      end
      give[k] = more && head_valid_i[k] && room > 0;
      more = give[k];
      pop_o = pop_o + DISPATCH_W'(give[k]);
    end
  end

  // CURSORS AND FIELD REGISTERS
  armed_t [N_CLUSTERS-1:0][ARMED-1:0] armed_q;
  logic [N_CLUSTERS-1:0][SLOT_W-1:0] slot_q;
  logic [N_CLUSTERS-1:0][TYPE_W-1:0] type_q;
  logic [N_CLUSTERS-1:0][FIELD_W-1:0] field_q;
  logic [N_CLUSTERS-1:0][FIELD_BIT_W-1:0] bit_q;
  logic [N_CLUSTERS-1:0] done_q;
  logic [N_CLUSTERS-1:0][ROW_W-1:0] value_q;  // rest of the field being shifted
  logic [N_CLUSTERS-1:0] late_q;

  logic [N_CLUSTERS-1:0] match;
  logic [N_CLUSTERS-1:0] stale;
  logic [N_CLUSTERS-1:0] out_bit;

  always_comb begin
    for (int c = 0; c < N_CLUSTERS; c++) begin
      logic [FIELD_W-1:0] front_field;
      logic [SLOT_W-1:0] front_slot;
      logic same_field;
      logic passed;
      front_field = armed_q[c][0].field;
      front_slot = SLOT_W'(N_MEMS - 1 - int'(armed_q[c][0].mem));
      same_field = front_slot == slot_q[c] && front_field == field_q[c];
      passed = front_slot < slot_q[c] || (front_slot == slot_q[c] && front_field < field_q[c]);
      match[c] = count_q[c] != '0 && !done_q[c] && same_field && bit_q[c] == '0 && data_step;
      stale[c] = count_q[c] != '0 && (done_q[c] || passed || (same_field && bit_q[c] != '0));
      out_bit[c] = bit_q[c] == '0 ? match[c] : value_q[c][0];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || restart_i) begin
      count_q <= '0;
      late_q  <= '0;
      done_q  <= '0;
      slot_q  <= '0;
      bit_q   <= '0;
      value_q <= '0;
      for (int c = 0; c < N_CLUSTERS; c++) begin
        type_q[c] <= type_of(c, mem_at('0));
        field_q[c] <= first_field(
            geometry_i[type_of(c, mem_at('0))].rows, geometry_i[type_of(c, mem_at('0))].cols
        );
      end
    end else begin
      for (int c = 0; c < N_CLUSTERS; c++) begin
        armed_t [ARMED-1:0] entries;
        logic [ARMED_CNT_W-1:0] count;
        entries = armed_q[c];
        count   = count_q[c];

        // field register queue
        if (match[c] || stale[c]) begin
          entries[0] = entries[1];
          count = count - 1'b1;
        end
        for (int k = 0; k < DISPATCH; k++) begin
          if (give[k] && target[k] == CL_SEL_W'(c)) begin
            entries[count[0]] =
                armed_of(head_i[k].mem, head_i[k].col, head_i[k].spare, head_i[k].addr);
            count = count + 1'b1;
          end
        end
        armed_q[c] <= entries;
        count_q[c] <= count;

        if (stale[c] || (order_late_i && int'(order_cluster_i) == c)) begin
          late_q[c] <= 1'b1;
        end

        // cursor
        if (data_step && !done_q[c]) begin
          if (bit_q[c] == '0) begin
            value_q[c] <= match[c] ? armed_q[c][0].value : '0;
          end else begin
            value_q[c] <= value_q[c] >> 1;
          end
          if (bit_q[c] != last_bit(geometry_i[type_q[c]].row_entry, field_q[c])) begin
            bit_q[c] <= bit_q[c] + 1'b1;
          end else begin
            logic [FIELD_W-1:0] following;
            logic [ TYPE_W-1:0] next_type;
            following =
                next_field(geometry_i[type_q[c]].rows, geometry_i[type_q[c]].cols, field_q[c]);
            next_type = type_of(c, mem_at(slot_q[c] + 1'b1));
            bit_q[c] <= '0;
            if (following != FIELD_PAD) begin
              field_q[c] <= following;
            end else if (int'(slot_q[c]) == N_MEMS - 1) begin
              done_q[c] <= 1'b1;
            end else begin
              slot_q[c]  <= slot_q[c] + 1'b1;
              type_q[c]  <= next_type;
              field_q[c] <= first_field(geometry_i[next_type].rows, geometry_i[next_type].cols);
            end
          end
        end
      end
    end
  end

  assign all_done = done_q == '1;

  // CHAIN STREAMS
  logic [N_CLUSTERS-1:0] shift_q;
  logic [N_CLUSTERS-1:0] shift_data_q;

  always_ff @(posedge clk) begin
    if (!rst_n || restart_i) begin
      shift_q <= '0;
      shift_data_q <= '0;
    end else begin
      for (int c = 0; c < N_CLUSTERS; c++) begin
        shift_q[c] <= open_i[c] && (marking || (data_step && !done_q[c]));
        shift_data_q[c] <= open_i[c] && (marking ? marker_bit : data_step && !done_q[c] && out_bit[c]);
      end
    end
  end

  assign shift_o = shift_q;
  assign shift_data_o = shift_data_q;
  assign started_o = started_q;
  assign shifted_o = started_q && marker_q == '0 && all_done && shift_q == '0;
  assign empty_o = count_q == '0;
  assign late_o = late_q;

endmodule
