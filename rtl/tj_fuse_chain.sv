// Chain read-out of the fuse pass in field order, with one field register per cluster.
module tj_fuse_chain
  import tj_pkg::*;
  import tj_fuse_pkg::*;
#(
    parameter int N_CLUSTERS = 2,
    parameter int N_MEMS = 4,
    parameter logic [MAX_CLUSTERS*MAX_MEMS*TYPE_W-1:0] TYPE_MAP = '0,
    parameter int TIMEOUT = 1024  // idle cycles before a missing chain bit counts as a fault
) (
    input logic clk,
    input logic rst_n,
    // control
    input logic open_i,  // one cycle: read every chain once
    input logic deliver_i,  // with open_i: records go out, else only counted
    input logic commit_i,  // one cycle: LCH_COMMIT everywhere
    output logic done_o,  // one cycle: read-out or commit over
    output logic marker_ok_o,  // after a read-out: every marker found
    output logic link_lost_o,  // a link dropped or refused a command
    output logic watch_o,  // links must stay ready: a read-out or commit is under way
    output logic rec_end_o,  // the read-out has no record left
    output logic [RECORD_W-1:0] rec_o,
    output logic rec_valid_o,
    input logic rec_ready_i,
    output logic [REC_TOTAL_W-1:0] count_o,  // records of the last read-out
    input type_entry_t [TYPES-1:0] type_table_i,
    // chain ports
    output logic [N_CLUSTERS-1:0] cmd_req_o,
    output link_chain_e cmd_o,
    output logic [N_CLUSTERS-1:0][CHAIN_LEN_W-1:0] cmd_length_o,
    input logic [N_CLUSTERS-1:0] cmd_busy_i,
    input logic [N_CLUSTERS-1:0] cmd_ack_i,
    input logic [N_CLUSTERS-1:0] cmd_refused_i,
    input logic [N_CLUSTERS-1:0] cmd_marker_ok_i,
    output logic [N_CLUSTERS-1:0] shift_o,
    output logic [N_CLUSTERS-1:0] shift_data_o,
    input logic [N_CLUSTERS-1:0] out_valid_i,
    input logic [N_CLUSTERS-1:0] out_data_i,
    input logic [N_CLUSTERS-1:0] ready_i
);

  localparam int SLOT_W = MEM_IDX_W;
  localparam int FIELD_W = ROW_ENTRY_MAX;  // enable and the widest line
  localparam int FIELD_LEN_W = 4;
  localparam int SPARE_W = 3;
  localparam int PENDING_W = 5;  // a field and the marker, 28 shifts at most
  localparam int INDEX_W = N_CLUSTERS > 1 ? $clog2(
      N_CLUSTERS
  ) : 1;  // a cluster, or a place in the issue order
  localparam int TIMER_W = $clog2(TIMEOUT + 1);
  localparam int SENT_W = $clog2(MARKER_W + 1);

  if (N_CLUSTERS < 1 || N_CLUSTERS > MAX_CLUSTERS) begin : g_bad_clusters
    $error("tj_fuse_chain: N_CLUSTERS %0d out of range", N_CLUSTERS);
  end

  typedef enum logic [2:0] {
    CH_IDLE,
    CH_LENGTH,  // chain length of every cluster
    CH_OPEN,
    CH_READ,    // fields issued in key order, bits coming back
    CH_CLOSE,
    CH_COMMIT
  } chain_state_e;

  // Type of the memory in slot s of cluster c, from the build's type map.
  function automatic logic [TYPE_W-1:0] type_at(int cluster, logic [SLOT_W-1:0] slot);
    logic [MAX_MEMS-1:0][TYPE_W-1:0] row;
    row = TYPE_MAP[cluster*MAX_MEMS*TYPE_W+:MAX_MEMS*TYPE_W];
    return 32'(slot) < N_MEMS ? row[MEM_IDX_W'(N_MEMS-1)-slot] : '0;
  endfunction

  chain_state_e state_q;
  logic deliver_q;  // records go to the writer, not only counted
  logic finished_q;
  logic marker_ok_q;
  logic length_ok_q;  // every OPEN passed its length check
  logic link_lost_q;
  logic fault_q;  // lost, extra or late chain bit
  logic [SLOT_W:0] len_slot_q;
  logic len_add_q;
  logic [REC_TOTAL_W-1:0] count_q;
  logic [TIMER_W-1:0] timer_q;
  logic [CHAIN_LEN_W-1:0] cursor_q;  // offset the issue has reached

  // TYPE TABLE COPY
  // Registered every cycle. The table is locked during a pass.
  logic [TYPES-1:0][SEG_LEN_W-1:0] type_seg_q;
  logic [TYPES-1:0][2:0] type_rows_q;
  logic [TYPES-1:0][FIELD_LEN_W-1:0] type_row_w_q;  // spare row entry, enable and line
  logic [TYPES-1:0][SPARE_W-1:0] type_spares_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      type_seg_q    <= '0;
      type_rows_q   <= '0;
      type_row_w_q  <= '0;
      type_spares_q <= '0;
    end else begin
      for (int t = 0; t < TYPES; t++) begin
        type_seg_q[t]    <= seg_len_of(type_table_i[t]);
        type_rows_q[t]   <= type_table_i[t].spare_rows;
        type_row_w_q[t]  <= row_entry_w_of(type_table_i[t]);
        type_spares_q[t] <= type_table_i[t].spare_rows + 3'(type_table_i[t].spare_cols);
      end
    end
  end

  // PER-CLUSTER STATE
  logic         [N_CLUSTERS-1:0][     TYPE_W-1:0] len_type_q;
  logic         [N_CLUSTERS-1:0][CHAIN_LEN_W-1:0] length_q;
  logic         [N_CLUSTERS-1:0]                  cmd_pending_q;
  logic         [N_CLUSTERS-1:0]                  cmd_wait_q;
  link_chain_e                                    cmd_q;

  // field walk, stream order
  logic         [N_CLUSTERS-1:0][     SLOT_W-1:0] slot_q;
  logic         [N_CLUSTERS-1:0][    SPARE_W-1:0] spare_q;
  logic         [N_CLUSTERS-1:0]                  walked_q;  // every field issued
  logic         [N_CLUSTERS-1:0][CHAIN_LEN_W-1:0] offset_q;  // stream position of the next field
  logic         [N_CLUSTERS-1:0][            2:0] slot_rows_q;
  logic         [N_CLUSTERS-1:0][FIELD_LEN_W-1:0] slot_row_w_q;
  logic         [N_CLUSTERS-1:0][    SPARE_W-1:0] slot_spares_q;

  // field register
  logic         [N_CLUSTERS-1:0]                  held_q;
  logic         [N_CLUSTERS-1:0][FIELD_LEN_W-1:0] got_q;
  logic         [N_CLUSTERS-1:0][FIELD_LEN_W-1:0] len_q;
  logic         [N_CLUSTERS-1:0][    FIELD_W-1:0] bits_q;
  logic         [N_CLUSTERS-1:0][  MEM_IDX_W-1:0] mem_q;
  logic         [N_CLUSTERS-1:0]                  col_q;
  logic         [N_CLUSTERS-1:0][            1:0] index_q;
  logic         [N_CLUSTERS-1:0]                  pad_q;

  // shifts and the marker
  logic         [N_CLUSTERS-1:0][  PENDING_W-1:0] pending_q;  // shifts still to send
  logic         [N_CLUSTERS-1:0][     SENT_W-1:0] sent_q;  // marker bits sent
  logic         [N_CLUSTERS-1:0][     SENT_W-1:0] mark_got_q;  // marker bits back
  logic         [N_CLUSTERS-1:0]                  mark_bad_q;
  logic         [N_CLUSTERS-1:0]                  shift_q;
  logic         [N_CLUSTERS-1:0]                  shift_data_q;

  // issue order
  logic         [N_CLUSTERS-1:0][    INDEX_W-1:0] order_q;
  logic         [   INDEX_W-1:0]                  head_q;
  logic         [   INDEX_W-1:0]                  tail_q;
  logic         [     INDEX_W:0]                  used_q;

  logic                                           out_valid_q;
  fuse_record_t                                   out_q;
  logic                                           done_q;

  logic         [N_CLUSTERS-1:0]                  take_field;
  logic         [N_CLUSTERS-1:0]                  take_mark;
  logic         [N_CLUSTERS-1:0]                  expecting;
  logic                                           stray_bit;
  logic                                           any_bit;
  logic                                           shifts_sent;
  logic                                           markers_back;
  logic                                           markers_found;
  logic                                           in_pass;
  logic                                           abandon;
  logic                                           cmds_done;
  logic         [N_CLUSTERS-1:0]                  cmd_issue;

  // FIELD OF EACH CLUSTER
  logic         [N_CLUSTERS-1:0][FIELD_LEN_W-1:0] field_len;
  logic         [N_CLUSTERS-1:0]                  field_col;
  logic         [N_CLUSTERS-1:0][            1:0] field_index;
  logic         [N_CLUSTERS-1:0]                  field_pad;
  logic         [N_CLUSTERS-1:0]                  slot_last;

  always_comb begin
    for (int c = 0; c < N_CLUSTERS; c++) begin
      field_pad[c] = slot_spares_q[c] == '0;
      field_col[c] = spare_q[c] >= slot_rows_q[c];
      field_index[c] = field_col[c] ? 2'(spare_q[c] - slot_rows_q[c]) : 2'(spare_q[c]);
      field_len[c]   = field_pad[c] ? FIELD_LEN_W'(1) : field_col[c] ? FIELD_LEN_W'(COL_ENTRY_W) : slot_row_w_q[c];
      slot_last[c] = field_pad[c] || spare_q[c] + SPARE_W'(1) >= slot_spares_q[c];
    end
  end

  // ISSUE
  // The lowest cluster whose next field starts at the cursor goes first. With
  // none there the cursor moves on, so fields go out in (offset, cluster)
  // order. A cluster keeps one field in flight, and the issue waits for it.
  logic [N_CLUSTERS-1:0] match;
  logic [   INDEX_W-1:0] pick;
  logic                  any_match;
  logic                  issue;
  logic [N_CLUSTERS-1:0] issue_to;
  logic                  all_walked;

  always_comb begin
    pick      = '0;
    any_match = 1'b0;
    for (int c = N_CLUSTERS - 1; c >= 0; c--) begin
      match[c] = state_q == CH_READ && !walked_q[c] && offset_q[c] == cursor_q;
      if (match[c]) begin
        pick      = INDEX_W'(c);
        any_match = 1'b1;
      end
    end
  end

  assign all_walked = walked_q == '1;
  assign issue = any_match && !held_q[pick] && !abandon;

  for (genvar c = 0; c < N_CLUSTERS; c++) begin : g_issue
    assign issue_to[c] = issue && 32'(pick) == c;
  end

  // RETURNING BITS
  // Bits of a cluster fill its field register until the field is complete.
  // After the last field the next sixteen are its marker.
  always_comb begin
    shifts_sent   = 1'b1;
    markers_back  = 1'b1;
    markers_found = 1'b1;
    for (int c = 0; c < N_CLUSTERS; c++) begin
      expecting[c]  = (held_q[c] && got_q[c] != len_q[c]) || (walked_q[c] && mark_got_q[c] != SENT_W'(MARKER_W));
      take_field[c] = state_q == CH_READ && out_valid_i[c] && held_q[c] && got_q[c] != len_q[c];
      take_mark[c]  = state_q == CH_READ && out_valid_i[c] && !take_field[c] && walked_q[c] &&
                      mark_got_q[c] != SENT_W'(MARKER_W);
      shifts_sent &= pending_q[c] == '0;
      markers_back &= mark_got_q[c] == SENT_W'(MARKER_W);
      markers_found &= !mark_bad_q[c];
    end
  end

  assign any_bit   = out_valid_i != '0;
  assign stray_bit = state_q == CH_READ && (out_valid_i & ~(take_field | take_mark)) != '0;
  assign in_pass   = state_q != CH_IDLE && state_q != CH_LENGTH;
  assign abandon   = (link_lost_q || fault_q) && state_q == CH_READ;
  assign cmds_done = cmd_pending_q == '0 && cmd_wait_q == '0;
  assign cmd_issue = cmd_pending_q & ~cmd_busy_i;

  // RETIRE
  // Fields leave in the order they were issued. A pad or a disabled spare
  // gives no record.
  logic [INDEX_W-1:0] head;
  logic               head_ready;
  logic               advance;
  logic               retire;
  logic               read_over;

  assign head       = order_q[head_q];
  assign head_ready = used_q != '0 && held_q[head] && got_q[head] == len_q[head];
  assign advance    = !out_valid_q || rec_ready_i || !deliver_q;
  assign retire     = state_q == CH_READ && head_ready && advance && !abandon;
  assign read_over  = all_walked && shifts_sent && markers_back && used_q == '0 && !out_valid_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_q      <= '0;
      tail_q      <= '0;
      used_q      <= '0;
      order_q     <= '0;
      out_valid_q <= 1'b0;
      out_q       <= '0;
    end else if (abandon || state_q == CH_IDLE) begin
      head_q      <= '0;
      tail_q      <= '0;
      used_q      <= '0;
      out_valid_q <= 1'b0;
    end else begin
      if (issue) begin
        order_q[tail_q] <= pick;
        tail_q          <= 32'(tail_q) == N_CLUSTERS - 1 ? '0 : tail_q + 1'b1;
      end
      if (retire) begin
        head_q <= 32'(head_q) == N_CLUSTERS - 1 ? '0 : head_q + 1'b1;
      end
      used_q <= used_q + (INDEX_W + 1)'(issue) - (INDEX_W + 1)'(retire);

      if (advance) begin
        out_valid_q   <= retire && !pad_q[head] && bits_q[head][0];
        out_q.mem     <= mem_q[head];
        out_q.cluster <= CLUSTER_W'(head);
        out_q.col     <= col_q[head];
        out_q.spare   <= index_q[head];
        out_q.addr    <= bits_q[head][FIELD_W-1:1];
      end
    end
  end

  // FIELD WALK AND FIELD REGISTERS
  // The slot's type is looked up every cycle. A cluster never issues in two
  // consecutive cycles, so the lookup is ready for its next field.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_q        <= '0;
      spare_q       <= '0;
      walked_q      <= '0;
      offset_q      <= '0;
      slot_rows_q   <= '0;
      slot_row_w_q  <= '0;
      slot_spares_q <= '0;
      held_q        <= '0;
      got_q         <= '0;
      len_q         <= '0;
      bits_q        <= '0;
      mem_q         <= '0;
      col_q         <= '0;
      index_q       <= '0;
      pad_q         <= '0;
      mark_got_q    <= '0;
      mark_bad_q    <= '0;
    end else begin
      for (int c = 0; c < N_CLUSTERS; c++) begin
        slot_rows_q[c]   <= type_rows_q[type_at(c, slot_q[c])];
        slot_row_w_q[c]  <= type_row_w_q[type_at(c, slot_q[c])];
        slot_spares_q[c] <= type_spares_q[type_at(c, slot_q[c])];

        if (state_q == CH_IDLE) begin
          slot_q[c]     <= '0;
          spare_q[c]    <= '0;
          walked_q[c]   <= 1'b0;
          offset_q[c]   <= '0;
          held_q[c]     <= 1'b0;
          mark_got_q[c] <= '0;
          mark_bad_q[c] <= 1'b0;
        end else if (abandon) begin
          held_q[c] <= 1'b0;
        end else begin
          if (issue_to[c]) begin
            offset_q[c] <= offset_q[c] + CHAIN_LEN_W'(field_len[c]);
            held_q[c]   <= 1'b1;
            got_q[c]    <= '0;
            len_q[c]    <= field_len[c];
            bits_q[c]   <= '0;
            mem_q[c]    <= MEM_IDX_W'(N_MEMS - 1) - slot_q[c];
            col_q[c]    <= field_col[c];
            index_q[c]  <= field_index[c];
            pad_q[c]    <= field_pad[c];
            if (slot_last[c]) begin
              spare_q[c]  <= '0;
              slot_q[c]   <= slot_q[c] + 1'b1;
              walked_q[c] <= 32'(slot_q[c]) == N_MEMS - 1;
            end else begin
              spare_q[c] <= spare_q[c] + 1'b1;
            end
          end else if (retire && 32'(head) == c) begin
            held_q[c] <= 1'b0;
          end

          if (take_field[c]) begin
            bits_q[c][got_q[c]] <= out_data_i[c];
            got_q[c]            <= got_q[c] + 1'b1;
          end
          if (take_mark[c]) begin
            if (out_data_i[c] != CHAIN_MARKER[mark_got_q[c][3:0]]) begin
              mark_bad_q[c] <= 1'b1;
            end
            mark_got_q[c] <= mark_got_q[c] + 1'b1;
          end
        end
      end
    end
  end

  // SEQUENCE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q       <= CH_IDLE;
      deliver_q     <= 1'b0;
      finished_q    <= 1'b0;
      marker_ok_q   <= 1'b0;
      length_ok_q   <= 1'b0;
      link_lost_q   <= 1'b0;
      fault_q       <= 1'b0;
      len_slot_q    <= '0;
      len_add_q     <= 1'b0;
      count_q       <= '0;
      timer_q       <= '0;
      cursor_q      <= '0;
      len_type_q    <= '0;
      length_q      <= '0;
      pending_q     <= '0;
      sent_q        <= '0;
      shift_q       <= '0;
      shift_data_q  <= '0;
      cmd_pending_q <= '0;
      cmd_wait_q    <= '0;
      cmd_q         <= LCH_CLOSE;
    end else begin
      shift_q      <= '0;
      shift_data_q <= '0;

      // commands
      for (int c = 0; c < N_CLUSTERS; c++) begin
        if (cmd_issue[c]) begin
          cmd_pending_q[c] <= 1'b0;
        end
        if (cmd_ack_i[c]) begin
          cmd_wait_q[c] <= 1'b0;
        end else if (cmd_issue[c]) begin
          cmd_wait_q[c] <= 1'b1;
        end
        if (cmd_ack_i[c] && cmd_refused_i[c]) begin
          link_lost_q <= 1'b1;
        end
        if (cmd_ack_i[c] && cmd_q == LCH_OPEN_NEW && !cmd_marker_ok_i[c]) begin
          length_ok_q <= 1'b0;
        end
      end

      // link watch
      if (watch_o && ready_i != '1) begin
        link_lost_q <= 1'b1;
      end
      if (stray_bit) begin
        fault_q <= 1'b1;
      end

      // A bit owed and none arriving, with every shift sent, is a lost bit.
      if (state_q == CH_READ && shifts_sent && expecting != '0 && !any_bit) begin
        timer_q <= timer_q + 1'b1;
        if (timer_q == TIMER_W'(TIMEOUT - 1)) begin
          fault_q <= 1'b1;
        end
      end else begin
        timer_q <= '0;
      end

      // A field's shifts, a cycle apart, the marker first in every chain. The
      // last field of a chain brings sixteen more for its marker.
      for (int c = 0; c < N_CLUSTERS; c++) begin
        if (issue_to[c]) begin
          pending_q[c] <= PENDING_W'(field_len[c]) + (slot_last[c] && 32'(slot_q[c]) == N_MEMS - 1 ?
                                                      PENDING_W'(MARKER_W) : '0);
        end else if (pending_q[c] != '0 && !shift_q[c]) begin
          pending_q[c]    <= pending_q[c] - 1'b1;
          shift_q[c]      <= 1'b1;
          shift_data_q[c] <= sent_q[c] < SENT_W'(MARKER_W) && CHAIN_MARKER[sent_q[c][3:0]];
          if (sent_q[c] < SENT_W'(MARKER_W)) begin
            sent_q[c] <= sent_q[c] + 1'b1;
          end
        end
      end

      if (state_q == CH_READ && !any_match && !all_walked) begin
        cursor_q <= cursor_q + 1'b1;
      end

      if (out_valid_q && (rec_ready_i || !deliver_q)) begin
        count_q <= count_q + 1'b1;
      end

      if (abandon) begin
        marker_ok_q   <= 1'b0;
        pending_q     <= '0;
        cmd_q         <= LCH_CLOSE;
        cmd_pending_q <= '1;
        state_q       <= CH_CLOSE;
      end else begin
        unique case (state_q)
          CH_IDLE: begin
            if (open_i) begin
              state_q     <= CH_LENGTH;
              finished_q  <= 1'b0;
              marker_ok_q <= 1'b0;
              length_ok_q <= 1'b1;
              link_lost_q <= 1'b0;
              fault_q     <= 1'b0;
              count_q     <= '0;
              deliver_q   <= deliver_i;
              len_slot_q  <= '0;
              len_add_q   <= 1'b0;
              length_q    <= '0;
              sent_q      <= '0;
              cursor_q    <= '0;
            end else if (commit_i) begin
              state_q       <= CH_COMMIT;
              link_lost_q   <= 1'b0;
              cmd_q         <= LCH_COMMIT;
              cmd_pending_q <= '1;
            end
          end

          // The slot types come one cycle ahead of their sum.
          CH_LENGTH: begin
            len_add_q <= 32'(len_slot_q) < N_MEMS;
            if (32'(len_slot_q) < N_MEMS) begin
              for (int c = 0; c < N_CLUSTERS; c++) begin
                len_type_q[c] <= type_at(c, SLOT_W'(len_slot_q));
              end
              len_slot_q <= len_slot_q + 1'b1;
            end
            if (len_add_q) begin
              for (int c = 0; c < N_CLUSTERS; c++) begin
                length_q[c] <= length_q[c] + CHAIN_LEN_W'(type_seg_q[len_type_q[c]]);
              end
            end else if (32'(len_slot_q) == N_MEMS) begin
              state_q       <= CH_OPEN;
              cmd_q         <= LCH_OPEN_NEW;
              cmd_pending_q <= '1;
            end
          end

          CH_OPEN: begin
            if (cmds_done) begin
              state_q <= link_lost_q ? CH_CLOSE : CH_READ;
              if (link_lost_q) begin
                cmd_q         <= LCH_CLOSE;
                cmd_pending_q <= '1;
              end
            end
          end

          CH_READ: begin
            if (read_over) begin
              state_q       <= CH_CLOSE;
              marker_ok_q   <= markers_found;
              cmd_q         <= LCH_CLOSE;
              cmd_pending_q <= '1;
            end
          end

          CH_CLOSE, CH_COMMIT: begin
            if (cmds_done) begin
              state_q    <= CH_IDLE;
              finished_q <= 1'b1;
            end
          end

          default: state_q <= CH_IDLE;
        endcase
      end
    end
  end

  // OUTPUTS

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_q <= 1'b0;
    end else begin
      done_q <= (state_q == CH_CLOSE || state_q == CH_COMMIT) && cmds_done;
    end
  end

  assign done_o      = done_q;
  // A failed length check counts as a misplaced marker.
  assign marker_ok_o = marker_ok_q && length_ok_q && !link_lost_q && !fault_q;
  assign link_lost_o = link_lost_q;
  assign watch_o     = in_pass && !(state_q == CH_COMMIT && cmds_done);
  assign rec_end_o   = finished_q && deliver_q;
  assign rec_o       = out_q;
  assign rec_valid_o = out_valid_q && deliver_q;
  assign count_o     = count_q;

  for (genvar c = 0; c < N_CLUSTERS; c++) begin : g_cmd
    assign cmd_req_o[c]    = cmd_issue[c];
    assign cmd_length_o[c] = cmd_q == LCH_OPEN_NEW ? length_q[c] : '0;
  end

  assign cmd_o        = cmd_q;
  assign shift_o      = shift_q;
  assign shift_data_o = shift_data_q;

endmodule
