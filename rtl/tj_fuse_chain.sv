// Lockstep chain read-out of the fuse pass: slot staging, record decode and chain commands.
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
  localparam int ITER_W = CLUSTER_W + 1;
  localparam int POS_W = 7;
  localparam int WINDOW_W = 1 + ROW_W;  // enable and the widest address
  localparam int TIMER_W = $clog2(TIMEOUT + 1);
  localparam int SENT_W = $clog2(MARKER_W + 1);

  if (N_CLUSTERS < 1 || N_CLUSTERS > MAX_CLUSTERS) begin : g_bad_clusters
    $error("tj_fuse_chain: N_CLUSTERS %0d out of range", N_CLUSTERS);
  end

  typedef enum logic [3:0] {
    CH_IDLE,
    CH_LENGTH,   // chain length of every cluster
    CH_OPEN,
    CH_SLOT,     // type of the slot's memory in every cluster
    CH_LOAD,     // segment lengths of the slot
    CH_SHIFT,    // lockstep shifts, bits coming back
    CH_EXTRACT,  // records of the staged slot, cluster by cluster
    CH_MARKER,   // sixteen more shifts bring every marker out
    CH_CLOSE,
    CH_COMMIT
  } chain_state_e;

  // Type of the memory in slot s of cluster c, from the build's type map.
  function automatic logic [TYPE_W-1:0] type_at(int cluster, logic [SLOT_W-1:0] slot);
    logic [MAX_MEMS-1:0][TYPE_W-1:0] row;
    row = TYPE_MAP[cluster*MAX_MEMS*TYPE_W+:MAX_MEMS*TYPE_W];
    return 32'(slot) < N_MEMS ? row[MEM_IDX_W'(N_MEMS-1)-slot] : '0;
  endfunction

  chain_state_e                                  state_q;
  logic                                          deliver_q;  // records go to the writer, not only counted
  logic                                          finished_q;
  logic                                          marker_ok_q;
  logic                                          length_ok_q;  // every OPEN passed its length check
  logic                                          link_lost_q;
  logic                                          fault_q;  // lost, extra or late chain bit
  logic         [     SLOT_W-1:0]                slot_q;
  logic         [       SLOT_W:0]                len_slot_q;
  logic                                          len_add_q;
  logic         [REC_TOTAL_W-1:0]                count_q;
  logic         [    TIMER_W-1:0]                timer_q;

  // TYPE TABLE COPY
  // Registered every cycle. The table is locked during a pass.
  logic         [      TYPES-1:0][SEG_LEN_W-1:0] type_seg_q;
  logic         [      TYPES-1:0][          2:0] type_rows_q;
  logic         [      TYPES-1:0][          3:0] type_rb_q;
  logic         [      TYPES-1:0][          2:0] type_spares_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      type_seg_q    <= '0;
      type_rows_q   <= '0;
      type_rb_q     <= '0;
      type_spares_q <= '0;
    end else begin
      for (int t = 0; t < TYPES; t++) begin
        type_seg_q[t]    <= seg_len_of(type_table_i[t]);
        type_rows_q[t]   <= type_table_i[t].spare_rows;
        type_rb_q[t]     <= row_bits_of(type_table_i[t]);
        type_spares_q[t] <= type_table_i[t].spare_rows + 3'(type_table_i[t].spare_cols);
      end
    end
  end

  // PER-CLUSTER STATE
  logic        [N_CLUSTERS-1:0][     TYPE_W-1:0] slot_type_q;
  logic        [N_CLUSTERS-1:0][  SEG_LEN_W-1:0] slot_seg_q;
  logic        [N_CLUSTERS-1:0][            2:0] slot_rows_q;
  logic        [N_CLUSTERS-1:0][            3:0] slot_rb_q;
  logic        [N_CLUSTERS-1:0][            2:0] slot_spares_q;
  logic        [N_CLUSTERS-1:0][CHAIN_LEN_W-1:0] length_q;
  logic        [N_CLUSTERS-1:0][  SEG_LEN_W-1:0] remaining_q;  // shifts still to send in this slot
  logic        [N_CLUSTERS-1:0][  SEG_LEN_W-1:0] rx_left_q;  // bits still to come back in this slot
  logic        [N_CLUSTERS-1:0][     SENT_W-1:0] sent_q;  // marker bits sent
  logic        [N_CLUSTERS-1:0][    SEG_MAX-1:0] stage_q;  // the slot's segment, last bit at the top
  logic        [N_CLUSTERS-1:0]                  shift_q;
  logic        [N_CLUSTERS-1:0]                  shift_data_q;
  logic        [N_CLUSTERS-1:0]                  cmd_pending_q;
  logic        [N_CLUSTERS-1:0]                  cmd_wait_q;
  link_chain_e                                   cmd_q;

  logic                                          done_q;
  logic                                          shifts_done;
  logic                                          bits_done;
  logic                                          cmds_done;
  logic                                          markers_found;
  logic                                          stray_bit;
  logic                                          any_bit;
  logic                                          in_pass;
  logic                                          abandon;
  logic        [N_CLUSTERS-1:0]                  cmd_issue;
  logic        [N_CLUSTERS-1:0]                  expecting;

  always_comb begin
    shifts_done   = 1'b1;
    bits_done     = 1'b1;
    markers_found = 1'b1;
    for (int c = 0; c < N_CLUSTERS; c++) begin
      shifts_done &= remaining_q[c] == '0;
      bits_done &= rx_left_q[c] == '0;
      markers_found &= stage_q[c][SEG_MAX-1-:MARKER_W] == CHAIN_MARKER;
      expecting[c] = (state_q == CH_SHIFT || state_q == CH_MARKER) && rx_left_q[c] != '0;
    end
  end

  assign cmds_done = cmd_pending_q == '0 && cmd_wait_q == '0;
  assign cmd_issue = cmd_pending_q & ~cmd_busy_i;
  assign any_bit = out_valid_i != '0;
  assign in_pass = state_q != CH_IDLE && state_q != CH_LENGTH;
  assign stray_bit = (out_valid_i & ~expecting) != '0 && state_q inside {CH_SLOT, CH_LOAD, CH_SHIFT, CH_EXTRACT, CH_MARKER};
  assign abandon = (link_lost_q || fault_q) && state_q inside {CH_SLOT, CH_LOAD, CH_SHIFT, CH_EXTRACT, CH_MARKER};

  // RECORD PIPELINE
  // Stage 1 picks the cluster's staged segment, stage 2 places the spare in
  // it, and the output stage cuts the field out. A disabled spare ends there.
  logic                         it_on_q;
  logic         [   ITER_W-1:0] it_cluster_q;
  logic         [          2:0] it_spare_q;
  logic         [CLUSTER_W-1:0] it_index;
  logic                         it_issue;
  logic                         it_last_spare;
  logic                         advance;

  logic                         s1_valid_q;
  logic         [CLUSTER_W-1:0] s1_cluster_q;
  logic         [          2:0] s1_spare_q;
  logic         [  SEG_MAX-1:0] s1_stage_q;
  logic         [          2:0] s1_rows_q;
  logic         [          3:0] s1_rb_q;
  logic         [    POS_W-1:0] s1_base_q;

  logic                         s2_valid_q;
  logic         [CLUSTER_W-1:0] s2_cluster_q;
  logic         [          1:0] s2_spare_q;
  logic                         s2_col_q;
  logic         [  SEG_MAX-1:0] s2_stage_q;
  logic         [          3:0] s2_rb_q;
  logic         [    POS_W-1:0] s2_pos_q;

  logic                         out_valid_q;
  fuse_record_t                 out_q;

  logic                         s1_col;
  logic         [          2:0] s1_col_index;
  logic         [    POS_W-1:0] s1_row_entry;
  logic         [    POS_W-1:0] s1_offset;
  logic         [ WINDOW_W-1:0] s2_window;
  logic         [    ROW_W-1:0] s2_row_mask;
  logic         [MEM_IDX_W-1:0] slot_mem;

  assign it_index = CLUSTER_W'(it_cluster_q);
  assign it_issue = it_on_q && it_spare_q < slot_spares_q[it_index];
  assign it_last_spare = it_spare_q + 3'd1 >= slot_spares_q[it_index];
  assign advance = !out_valid_q || rec_ready_i || !deliver_q;
  assign slot_mem = MEM_IDX_W'(N_MEMS - 1) - slot_q;

  assign s1_col = s1_spare_q >= s1_rows_q;
  assign s1_col_index = s1_spare_q - s1_rows_q;
  assign s1_row_entry = POS_W'(s1_rb_q) + POS_W'(1);
  assign s1_offset = s1_col ? POS_W'(s1_rows_q) * s1_row_entry + POS_W'(s1_col_index) * POS_W'(COL_ENTRY_W)
                            : POS_W'(s1_spare_q) * s1_row_entry;

  assign s2_window = WINDOW_W'({WINDOW_W'(0), s2_stage_q} >> s2_pos_q);
  assign s2_row_mask = ROW_W'((12'd1 << s2_rb_q) - 12'd1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      it_on_q      <= 1'b0;
      it_cluster_q <= '0;
      it_spare_q   <= '0;
      s1_valid_q   <= 1'b0;
      s1_cluster_q <= '0;
      s1_spare_q   <= '0;
      s1_stage_q   <= '0;
      s1_rows_q    <= '0;
      s1_rb_q      <= '0;
      s1_base_q    <= '0;
      s2_valid_q   <= 1'b0;
      s2_cluster_q <= '0;
      s2_spare_q   <= '0;
      s2_col_q     <= 1'b0;
      s2_stage_q   <= '0;
      s2_rb_q      <= '0;
      s2_pos_q     <= '0;
      out_valid_q  <= 1'b0;
      out_q        <= '0;
    end else if (abandon) begin
      it_on_q     <= 1'b0;
      s1_valid_q  <= 1'b0;
      s2_valid_q  <= 1'b0;
      out_valid_q <= 1'b0;
    end else begin
      if (state_q == CH_SHIFT && shifts_done && bits_done) begin
        it_on_q      <= 1'b1;
        it_cluster_q <= '0;
        it_spare_q   <= '0;
      end else if (it_on_q && advance) begin
        if (it_last_spare) begin
          it_spare_q   <= '0;
          it_cluster_q <= it_cluster_q + 1'b1;
          it_on_q      <= 32'(it_cluster_q) != N_CLUSTERS - 1;
        end else begin
          it_spare_q <= it_spare_q + 3'd1;
        end
      end

      if (advance) begin
        s1_valid_q    <= it_issue;
        s1_cluster_q  <= it_index;
        s1_spare_q    <= it_spare_q;
        s1_stage_q    <= stage_q[it_index];
        s1_rows_q     <= slot_rows_q[it_index];
        s1_rb_q       <= slot_rb_q[it_index];
        s1_base_q     <= POS_W'(SEG_MAX) - slot_seg_q[it_index];

        s2_valid_q    <= s1_valid_q;
        s2_cluster_q  <= s1_cluster_q;
        s2_spare_q    <= s1_col ? s1_col_index[1:0] : s1_spare_q[1:0];
        s2_col_q      <= s1_col;
        s2_stage_q    <= s1_stage_q;
        s2_rb_q       <= s1_rb_q;
        s2_pos_q      <= s1_base_q + s1_offset;

        out_valid_q   <= s2_valid_q && s2_window[0];
        out_q.mem     <= slot_mem;
        out_q.cluster <= s2_cluster_q;
        out_q.col     <= s2_col_q;
        out_q.spare   <= s2_spare_q;
        out_q.addr    <= s2_col_q ? ROW_W'(s2_window[BIT_W:1]) : s2_window[ROW_W:1] & s2_row_mask;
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
      slot_q        <= '0;
      len_slot_q    <= '0;
      len_add_q     <= 1'b0;
      count_q       <= '0;
      timer_q       <= '0;
      slot_type_q   <= '0;
      slot_seg_q    <= '0;
      slot_rows_q   <= '0;
      slot_rb_q     <= '0;
      slot_spares_q <= '0;
      length_q      <= '0;
      remaining_q   <= '0;
      rx_left_q     <= '0;
      sent_q        <= '0;
      stage_q       <= '0;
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
      if (in_pass && ready_i != '1) begin
        link_lost_q <= 1'b1;
      end
      if (stray_bit) begin
        fault_q <= 1'b1;
      end

      // returning bits
      for (int c = 0; c < N_CLUSTERS; c++) begin
        if (out_valid_i[c] && expecting[c]) begin
          stage_q[c]   <= {out_data_i[c], stage_q[c][SEG_MAX-1:1]};
          rx_left_q[c] <= rx_left_q[c] - 1'b1;
        end
      end

      if ((state_q == CH_SHIFT || state_q == CH_MARKER) && shifts_done && !bits_done && !any_bit) begin
        timer_q <= timer_q + 1'b1;
        if (timer_q == TIMER_W'(TIMEOUT - 1)) begin
          fault_q <= 1'b1;
        end
      end else begin
        timer_q <= '0;
      end

      // lockstep shifts a cycle apart, the marker first in every chain
      if (state_q == CH_SHIFT || state_q == CH_MARKER) begin
        for (int c = 0; c < N_CLUSTERS; c++) begin
          if (remaining_q[c] != '0 && !shift_q[c]) begin
            remaining_q[c]  <= remaining_q[c] - 1'b1;
            shift_q[c]      <= 1'b1;
            shift_data_q[c] <= sent_q[c] < SENT_W'(MARKER_W) && CHAIN_MARKER[sent_q[c][3:0]];
            if (sent_q[c] < SENT_W'(MARKER_W)) begin
              sent_q[c] <= sent_q[c] + 1'b1;
            end
          end
        end
      end

      if (out_valid_q && (rec_ready_i || !deliver_q)) begin
        count_q <= count_q + 1'b1;
      end

      if (abandon) begin
        marker_ok_q   <= 1'b0;
        remaining_q   <= '0;
        rx_left_q     <= '0;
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
              slot_q      <= '0;
              len_slot_q  <= '0;
              len_add_q   <= 1'b0;
              length_q    <= '0;
              sent_q      <= '0;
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
                slot_type_q[c] <= type_at(c, SLOT_W'(len_slot_q));
              end
              len_slot_q <= len_slot_q + 1'b1;
            end
            if (len_add_q) begin
              for (int c = 0; c < N_CLUSTERS; c++) begin
                length_q[c] <= length_q[c] + CHAIN_LEN_W'(type_seg_q[slot_type_q[c]]);
              end
            end else if (32'(len_slot_q) == N_MEMS) begin
              state_q       <= CH_OPEN;
              cmd_q         <= LCH_OPEN_NEW;
              cmd_pending_q <= '1;
            end
          end

          CH_OPEN: begin
            if (cmds_done) begin
              state_q <= link_lost_q ? CH_CLOSE : CH_SLOT;
              if (link_lost_q) begin
                cmd_q         <= LCH_CLOSE;
                cmd_pending_q <= '1;
              end
            end
          end

          CH_SLOT: begin
            for (int c = 0; c < N_CLUSTERS; c++) begin
              slot_type_q[c] <= type_at(c, slot_q);
            end
            state_q <= CH_LOAD;
          end

          CH_LOAD: begin
            for (int c = 0; c < N_CLUSTERS; c++) begin
              slot_seg_q[c]    <= type_seg_q[slot_type_q[c]];
              slot_rows_q[c]   <= type_rows_q[slot_type_q[c]];
              slot_rb_q[c]     <= type_rb_q[slot_type_q[c]];
              slot_spares_q[c] <= type_spares_q[slot_type_q[c]];
              remaining_q[c]   <= type_seg_q[slot_type_q[c]];
              rx_left_q[c]     <= type_seg_q[slot_type_q[c]];
            end
            state_q <= CH_SHIFT;
          end

          CH_SHIFT: begin
            if (shifts_done && bits_done) begin
              state_q <= CH_EXTRACT;
            end
          end

          CH_EXTRACT: begin
            if (!it_on_q && !s1_valid_q && !s2_valid_q && !out_valid_q) begin
              if (32'(slot_q) == N_MEMS - 1) begin
                state_q <= CH_MARKER;
                for (int c = 0; c < N_CLUSTERS; c++) begin
                  remaining_q[c] <= SEG_LEN_W'(MARKER_W);
                  rx_left_q[c]   <= SEG_LEN_W'(MARKER_W);
                end
              end else begin
                state_q <= CH_SLOT;
                slot_q  <= slot_q + 1'b1;
              end
            end
          end

          CH_MARKER: begin
            if (shifts_done && bits_done) begin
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
