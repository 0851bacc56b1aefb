// Slot buffers of the loader and the lockstep shift of every chain.
module tj_boot_slots
  import tj_pkg::*;
  import tj_boot_pkg::*;
#(
    parameter int N_CLUSTERS = 2,
    parameter int N_MEMS = 4,
    parameter logic [MAX_CLUSTERS*MAX_MEMS*TYPE_W-1:0] TYPE_MAP = '0
) (
    input logic clk,
    input logic rst_n,
    input type_entry_t [TYPES-1:0] type_table_i,
    // chain lengths for the open
    output logic len_ready_o,
    output logic [N_CLUSTERS-1:0][CHAIN_LEN_W-1:0] chain_len_o,
    output logic steady_o,  // every slot as long in every cluster, none short
    input logic restart_i,  // second load from slot 0
    // merged records
    input logic rec_valid_i,
    input fuse_record_t rec_i,
    input logic [SLOT_W-1:0] rec_slot_i,
    input logic rec_done_i,
    output logic rec_take_o,
    output logic read_en_o,  // slots left to fill
    output logic applied_o,  // a record went into a slot buffer
    // chain streams
    input logic go_i,
    input logic [N_CLUSTERS-1:0] open_i,
    output logic [N_CLUSTERS-1:0] shift_o,
    output logic [N_CLUSTERS-1:0] shift_data_o,
    output logic shifted_o
);

  localparam int FIELD_W = ROW_ENTRY_MAX;  // widest spare entry
  localparam int MARK_CNT_W = $clog2(MARKER_W + 1);
  localparam int ARITH_W = 9;  // room for positions of an invalid type entry
  localparam int ENTRY_W = 5;
  localparam int CL_SEL_W = N_CLUSTERS > 1 ? $clog2(N_CLUSTERS) : 1;
  localparam int HOLD = 4;  // records set aside while their field is covered
  localparam int HOLD_W = $clog2(HOLD);
  localparam int STEADY_MIN = 16;  // shortest slot that leaves time to place the next one's records
  localparam logic [SEG_POS_W-1:0] SEG_TOP = SEG_POS_W'(SEG_MAX - 1);

  if (N_CLUSTERS < 1 || N_CLUSTERS > MAX_CLUSTERS) begin : g_bad_clusters
    $error("tj_boot_slots: N_CLUSTERS %0d out of range", N_CLUSTERS);
  end
  if (N_MEMS < 1 || N_MEMS > MAX_MEMS) begin : g_bad_mems
    $error("tj_boot_slots: N_MEMS %0d out of range", N_MEMS);
  end

  function automatic logic [TYPE_W-1:0] type_of(int cluster, logic [MEM_IDX_W-1:0] mem);
    logic [MAX_MEMS-1:0][TYPE_W-1:0] row = TYPE_MAP[cluster*MAX_MEMS*TYPE_W+:MAX_MEMS*TYPE_W];
    return row[mem];
  endfunction

  function automatic logic [SEG_POS_W-1:0] less_one(logic [SEG_POS_W-1:0] value);
    return value == '0 ? '0 : value - 1'b1;
  endfunction

  // TYPE GEOMETRY
  // Registered per type, so a record decode only selects and adds.
  typedef struct packed {
    logic [SEG_POS_W-1:0] col_base;   // position of column entry 0
    logic [ENTRY_W-1:0]   row_entry;  // enable and row bits
    logic [2:0]           rows;
    logic [1:0]           cols;
  } geometry_t;

  logic [TYPES-1:0][SEG_LEN_W-1:0] type_len_q;
  geometry_t [TYPES-1:0] geometry_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      type_len_q <= '0;
      geometry_q <= '0;
    end else begin
      for (int t = 0; t < TYPES; t++) begin
        logic [ENTRY_W-1:0] row_entry;
        row_entry = ENTRY_W'(row_bits_of(type_table_i[t])) + 1'b1;
        type_len_q[t] <= seg_len_of(type_table_i[t]);
        geometry_q[t].col_base <= SEG_POS_W'(type_table_i[t].spare_rows) * SEG_POS_W'(row_entry);
        geometry_q[t].row_entry <= row_entry;
        geometry_q[t].rows <= type_table_i[t].spare_rows;
        geometry_q[t].cols <= type_table_i[t].spare_cols;
      end
    end
  end

  // CHAIN LENGTHS
  // One memory per cycle in every cluster. Step 0 waits for the type lengths.
  logic [SLOT_W-1:0] len_step_q;
  logic len_ready_q;
  logic uneven_q;
  logic short_q;
  logic [N_CLUSTERS-1:0][CHAIN_LEN_W-1:0] len_sum_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      len_step_q  <= '0;
      len_ready_q <= 1'b0;
      uneven_q    <= 1'b0;
      short_q     <= 1'b0;
      len_sum_q   <= '0;
    end else if (!len_ready_q) begin
      len_step_q <= len_step_q + 1'b1;
      if (len_step_q != '0) begin
        for (int c = 0; c < N_CLUSTERS; c++) begin
          logic [SEG_LEN_W-1:0] segment;
          segment = type_len_q[type_of(c, MEM_IDX_W'(len_step_q-1'b1))];
          len_sum_q[c] <= len_sum_q[c] + CHAIN_LEN_W'(segment);
          if (segment != type_len_q[type_of(0, MEM_IDX_W'(len_step_q-1'b1))]) begin
            uneven_q <= 1'b1;
          end
          if (int'(segment) < STEADY_MIN) begin
            short_q <= 1'b1;
          end
        end
      end
      if (int'(len_step_q) == N_MEMS) begin
        len_ready_q <= 1'b1;
      end
    end
  end

  assign len_ready_o = len_ready_q;
  assign chain_len_o = len_sum_q;
  assign steady_o = !uneven_q && !short_q;

  // FILL SLOT
  // Records are applied to the slot after the one being shifted.
  logic [SLOT_W-1:0] fill_q;
  logic [MEM_IDX_W-1:0] fill_mem_q;
  logic [N_CLUSTERS-1:0][TYPE_W-1:0] fill_type_q;
  logic filling;
  logic slot_begin;

  assign filling = int'(fill_q) < N_MEMS;

  always_ff @(posedge clk) begin
    if (!rst_n || restart_i) begin
      fill_q <= '0;
      fill_mem_q <= MEM_IDX_W'(N_MEMS - 1);
      for (int c = 0; c < N_CLUSTERS; c++) begin
        fill_type_q[c] <= type_of(c, MEM_IDX_W'(N_MEMS - 1));
      end
    end else if (slot_begin) begin
      fill_q <= fill_q + 1'b1;
      if (fill_mem_q != '0) begin
        fill_mem_q <= fill_mem_q - 1'b1;
        for (int c = 0; c < N_CLUSTERS; c++) begin
          fill_type_q[c] <= type_of(c, fill_mem_q - 1'b1);
        end
      end
    end
  end

  // RECORD PIPELINE
  // Select the geometry of the record's memory, then place its field in the
  // segment, then aim it at the buffer, then write it once the bits of the
  // slot being shifted have cleared the field.
  logic [N_CLUSTERS-1:0][SEG_POS_W-1:0] rem_q;  // shifts left in the current slot
  logic [N_CLUSTERS-1:0][SEG_MAX-1:0] buffer_q;

  logic sel_valid_q;
  logic [CL_SEL_W-1:0] sel_cluster_q;
  logic sel_col_q;
  logic [1:0] sel_spare_q;
  logic [ROW_W-1:0] sel_addr_q;
  geometry_t sel_geometry_q;

  logic dec_valid_q;
  logic [CL_SEL_W-1:0] dec_cluster_q;
  logic [SEG_POS_W-1:0] dec_pos_q;
  logic [SEG_POS_W-1:0] dec_limit_q;  // most shifts left at which the field fits
  logic [FIELD_W-1:0] dec_field_q;
  logic [FIELD_W-1:0] dec_mask_q;

  logic put_valid_q;
  logic [CL_SEL_W-1:0] put_cluster_q;
  logic [SEG_POS_W-1:0] put_at_q;  // buffer position of field bit 0
  logic [SEG_POS_W-1:0] put_rem_q;  // shifts left after this cycle
  logic [SEG_POS_W-1:0] put_limit_q;
  logic [FIELD_W-1:0] put_field_q;
  logic [FIELD_W-1:0] put_mask_q;

  logic present;
  logic [CL_SEL_W-1:0] rec_cluster;
  logic sel_load;
  logic sel_move;
  logic dec_move;
  logic put_apply;
  logic put_hold;
  logic [ARITH_W-1:0] position;
  logic [ARITH_W-1:0] width;
  logic [ARITH_W-1:0] top;
  logic spare_ok;
  logic place_ok;
  logic [FIELD_W-1:0] field_mask;
  logic [SEG_POS_W-1:0] dec_rem;

  assign present = int'(rec_i.cluster) < N_CLUSTERS && int'(rec_i.mem) < N_MEMS;
  assign rec_cluster = present ? CL_SEL_W'(rec_i.cluster) : '0;

  assign put_apply = put_valid_q && put_rem_q <= put_limit_q;
  assign dec_move = dec_valid_q && (!put_valid_q || put_apply || put_hold);
  assign sel_move = sel_valid_q && (!dec_valid_q || dec_move);
  assign rec_take_o = rec_valid_i && (rec_slot_i < fill_q || (rec_slot_i == fill_q && filling
      && (!sel_valid_q || sel_move)));
  assign sel_load = rec_take_o && rec_slot_i == fill_q && present;

  always_comb begin
    if (sel_col_q) begin
      position = ARITH_W'(sel_geometry_q.col_base) + (sel_spare_q[0] ? ARITH_W'(COL_ENTRY_W) : '0);
      width = ARITH_W'(COL_ENTRY_W);
      spare_ok = sel_spare_q < sel_geometry_q.cols;
    end else begin
      position = (sel_spare_q[0] ? ARITH_W'(sel_geometry_q.row_entry) : '0)
          + (sel_spare_q[1] ? ARITH_W'(sel_geometry_q.row_entry) << 1 : '0);
      width = ARITH_W'(sel_geometry_q.row_entry);
      spare_ok = 3'(sel_spare_q) < sel_geometry_q.rows;
    end
    top = position + width - 1'b1;
    field_mask = ~(FIELD_W'('1) << width);
  end

  assign place_ok = spare_ok && !(sel_col_q && sel_spare_q[1]) && top <= ARITH_W'(SEG_MAX - 1);

  // SHIFT PACE
  // Chains shift every other cycle, and the slot buffers and counts move
  // with them. The idle cycles make a collar whose enable is stuck at 1 shift
  // on its own, so the cluster's marker check sees it.
  logic step_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      step_q <= 1'b0;
    end else begin
      step_q <= !step_q;
    end
  end

  // The field lands where the rest of the slot being shifted carries it.
  // Exactly one of the next two cycles shifts, so rem_q of that cluster
  // drops by one before the field is written.
  assign dec_rem  = less_one(rem_q[dec_cluster_q]);

  always_ff @(posedge clk) begin
    if (!rst_n || restart_i) begin
      sel_valid_q <= 1'b0;
      sel_cluster_q <= '0;
      sel_col_q <= 1'b0;
      sel_spare_q <= '0;
      sel_addr_q <= '0;
      sel_geometry_q <= '0;
      dec_valid_q <= 1'b0;
      dec_cluster_q <= '0;
      dec_pos_q <= '0;
      dec_limit_q <= '0;
      dec_field_q <= '0;
      dec_mask_q <= '0;
      put_valid_q <= 1'b0;
      put_cluster_q <= '0;
      put_at_q <= '0;
      put_rem_q <= '0;
      put_limit_q <= '0;
      put_field_q <= '0;
      put_mask_q <= '0;
    end else begin
      if (sel_load) begin
        sel_valid_q <= 1'b1;
        sel_cluster_q <= rec_cluster;
        sel_col_q <= rec_i.col;
        sel_spare_q <= rec_i.spare;
        sel_addr_q <= rec_i.addr;
        sel_geometry_q <= geometry_q[fill_type_q[rec_cluster]];
      end else if (sel_move) begin
        sel_valid_q <= 1'b0;
      end

      if (sel_move && place_ok) begin
        dec_valid_q <= 1'b1;
        dec_cluster_q <= sel_cluster_q;
        dec_pos_q <= SEG_POS_W'(position);
        dec_limit_q <= SEG_TOP - SEG_POS_W'(top);
        dec_field_q <= {sel_addr_q, 1'b1} & field_mask;
        dec_mask_q <= field_mask;
      end else if (dec_move) begin
        dec_valid_q <= 1'b0;
      end

      if (dec_move) begin
        put_valid_q <= 1'b1;
        put_cluster_q <= dec_cluster_q;
        put_at_q <= dec_pos_q + dec_rem;
        put_rem_q <= dec_rem;
        put_limit_q <= dec_limit_q;
        put_field_q <= dec_field_q;
        put_mask_q <= dec_mask_q;
      end else if (put_apply || put_hold) begin
        put_valid_q <= 1'b0;
      end else if (put_valid_q && put_rem_q != '0 && !step_q) begin
        put_rem_q <= put_rem_q - 1'b1;
        put_at_q  <= put_at_q - 1'b1;
      end
    end
  end

  assign applied_o = put_apply || put_hold;

  // HELD RECORDS
  // A record that must wait for the slot being shifted to clear its field
  // moves here, so the records behind it, which are mostly for other
  // clusters, are not held up and no slot has to wait. A held record is
  // written at the latest in the cycle its slot begins, when no bit of the
  // previous slot is left. A newer record for the same spare replaces it.
  logic [HOLD-1:0] hold_valid_q;
  logic [HOLD-1:0][CL_SEL_W-1:0] hold_cluster_q;
  logic [HOLD-1:0][SEG_POS_W-1:0] hold_at_q;
  logic [HOLD-1:0][SEG_POS_W-1:0] hold_rem_q;
  logic [HOLD-1:0][SEG_POS_W-1:0] hold_limit_q;
  logic [HOLD-1:0][FIELD_W-1:0] hold_field_q;
  logic [HOLD-1:0][FIELD_W-1:0] hold_mask_q;
  logic [HOLD-1:0] hold_apply;
  logic [HOLD_W-1:0] hold_free;
  logic hold_any_free;

  always_comb begin
    hold_free = '0;
    hold_any_free = 1'b0;
    for (int h = HOLD - 1; h >= 0; h--) begin
      if (!hold_valid_q[h]) begin
        hold_free = HOLD_W'(h);
        hold_any_free = 1'b1;
      end
    end
    for (int h = 0; h < HOLD; h++) begin
      hold_apply[h] = hold_valid_q[h] && hold_rem_q[h] <= hold_limit_q[h];
    end
  end

  assign put_hold = put_valid_q && !put_apply && hold_any_free;

  always_ff @(posedge clk) begin
    if (!rst_n || restart_i) begin
      hold_valid_q <= '0;
      hold_cluster_q <= '0;
      hold_at_q <= '0;
      hold_rem_q <= '0;
      hold_limit_q <= '0;
      hold_field_q <= '0;
      hold_mask_q <= '0;
    end else begin
      for (int h = 0; h < HOLD; h++) begin
        if (hold_apply[h]) begin
          hold_valid_q[h] <= 1'b0;
        end else if (hold_valid_q[h] && hold_rem_q[h] != '0 && !step_q) begin
          hold_rem_q[h] <= hold_rem_q[h] - 1'b1;
          hold_at_q[h]  <= hold_at_q[h] - 1'b1;
        end
        if (put_hold && hold_valid_q[h] && hold_cluster_q[h] == put_cluster_q && hold_at_q[h] == put_at_q) begin
          hold_valid_q[h] <= 1'b0;
        end
      end
      if (put_hold) begin
        hold_valid_q[hold_free] <= 1'b1;
        hold_cluster_q[hold_free] <= put_cluster_q;
        hold_at_q[hold_free] <= !step_q && put_rem_q != '0 ? put_at_q - 1'b1 : put_at_q;
        hold_rem_q[hold_free] <= !step_q && put_rem_q != '0 ? put_rem_q - 1'b1 : put_rem_q;
        hold_limit_q[hold_free] <= put_limit_q;
        hold_field_q[hold_free] <= put_field_q;
        hold_mask_q[hold_free] <= put_mask_q;
      end
    end
  end

  // SLOT SEQUENCE
  // The marker waits until slot 0 is in place, so a paced chain does not
  // pause between the marker and slot 0 while the first records are read.
  logic marker_started_q;
  logic [MARK_CNT_W-1:0] marker_q;  // marker bits left
  logic prior_done;
  logic fill_complete;

  always_comb begin
    prior_done = marker_started_q && marker_q <= MARK_CNT_W'(1);
    for (int c = 0; c < N_CLUSTERS; c++) begin
      if (rem_q[c] > SEG_POS_W'(1)) begin
        prior_done = 1'b0;
      end
    end
  end

  assign fill_complete = !sel_valid_q && !dec_valid_q && !put_valid_q
      && ((rec_valid_i && rec_slot_i > fill_q) || (!rec_valid_i && rec_done_i));
  assign slot_begin = go_i && filling && prior_done && fill_complete && step_q;

  always_ff @(posedge clk) begin
    if (!rst_n || restart_i) begin
      marker_started_q <= 1'b0;
      marker_q <= '0;
    end else if (go_i && !marker_started_q && fill_complete) begin
      marker_started_q <= 1'b1;
      marker_q <= MARK_CNT_W'(MARKER_W);
    end else if (marker_q != '0 && step_q) begin
      marker_q <= marker_q - 1'b1;
    end
  end

  // SLOT BUFFERS
  // Held records are written first, so the put stage, which holds the newest
  // record, wins on a shared field.
  logic [SEG_MAX-1:0] write_field;
  logic [SEG_MAX-1:0] write_mask;
  logic [HOLD-1:0][SEG_MAX-1:0] hold_field;
  logic [HOLD-1:0][SEG_MAX-1:0] hold_mask;

  assign write_field = SEG_MAX'(put_field_q) << put_at_q;
  assign write_mask  = SEG_MAX'(put_mask_q) << put_at_q;

  for (genvar h = 0; h < HOLD; h++) begin : g_hold_write
    assign hold_field[h] = SEG_MAX'(hold_field_q[h]) << hold_at_q[h];
    assign hold_mask[h]  = SEG_MAX'(hold_mask_q[h]) << hold_at_q[h];
  end

  always_ff @(posedge clk) begin
    if (!rst_n || restart_i) begin
      rem_q <= '0;
      buffer_q <= '0;
    end else begin
      for (int c = 0; c < N_CLUSTERS; c++) begin
        logic [SEG_MAX-1:0] next;
        next = step_q && rem_q[c] != '0 ? buffer_q[c] >> 1 : buffer_q[c];
        for (int h = 0; h < HOLD; h++) begin
          if (hold_apply[h] && hold_cluster_q[h] == CL_SEL_W'(c)) begin
            next = (next & ~hold_mask[h]) | hold_field[h];
          end
        end
        if (put_apply && put_cluster_q == CL_SEL_W'(c)) begin
          next = (next & ~write_mask) | write_field;
        end
        buffer_q[c] <= next;
        if (slot_begin) begin
          rem_q[c] <= type_len_q[fill_type_q[c]];
        end else if (step_q) begin
          rem_q[c] <= less_one(rem_q[c]);
        end
      end
    end
  end

  // CHAIN STREAMS
  logic [N_CLUSTERS-1:0] shift_q;
  logic [N_CLUSTERS-1:0] shift_data_q;
  logic marker_bit;

  assign marker_bit = CHAIN_MARKER[4'(MARKER_W-int'(marker_q))];

  always_ff @(posedge clk) begin
    if (!rst_n || restart_i) begin
      shift_q <= '0;
      shift_data_q <= '0;
    end else begin
      for (int c = 0; c < N_CLUSTERS; c++) begin
        shift_q[c] <= open_i[c] && step_q && (marker_q != '0 || rem_q[c] != '0);
        shift_data_q[c] <= open_i[c] && step_q && (marker_q != '0 ? marker_bit : rem_q[c] != '0 && buffer_q[c][0]);
      end
    end
  end

  assign shift_o = shift_q;
  assign shift_data_o = shift_data_q;
  assign read_en_o = filling;

  always_comb begin
    shifted_o = marker_started_q && !filling && marker_q == '0 && shift_q == '0;
    for (int c = 0; c < N_CLUSTERS; c++) begin
      if (rem_q[c] != '0) begin
        shifted_o = 1'b0;
      end
    end
  end

endmodule
