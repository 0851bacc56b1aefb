// Record streams of the valid passes, merged in the order of need.
module tj_boot_stream
  import tj_pkg::*;
  import tj_boot_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic start_i,
    input logic [PASSES-1:0] pass_valid_i,
    input logic [PASSES-1:0][BYTE_AW-1:0] pass_start_i,
    input logic [PASSES-1:0][COUNT_W-1:0] pass_count_i,
    // fuse reads
    input logic read_en_i,
    output logic rd_req_o,
    output logic [FUSE_WORD_AW-1:0] rd_addr_o,
    input logic rd_busy_i,
    input logic rd_ack_i,
    input logic [FUSE_WORD_W-1:0] rd_data_i,
    output logic rd_idle_o,
    // head positions from the layout
    output spare_name_t decode_o,
    input logic decode_valid_i,
    input logic [OFFSET_W-1:0] decode_offset_i,
    // merged records
    output logic push_o,
    output fuse_record_t push_record_o,
    input logic push_ready_i,
    output logic named_o,  // a record naming a spare, taken from its stream
    output logic order_late_o,  // a record behind the last one pushed
    output logic [CLUSTER_W-1:0] order_cluster_o,
    output logic [OFFSET_W-1:0] last_offset_o,
    output logic done_o  // no record now or later
);

  localparam int WINDOW_W = 8 * WINDOW_BYTES;
  localparam int WORD_CNT_W = 3;

  // STREAM WINDOWS
  logic [PASSES-1:0][BYTE_AW-1:0] addr_q;  // next byte to read
  logic [PASSES-1:0][REC_BYTES_W-1:0] left_q;  // bytes not yet requested
  logic [PASSES-1:0][WINDOW_W-1:0] window_q;
  logic [PASSES-1:0][WINDOW_CNT_W-1:0] count_q;  // bytes held

  logic pending_q;
  logic [1:0] pend_stream_q;
  logic [1:0] pend_offset_q;
  logic [WORD_CNT_W-1:0] pend_bytes_q;

  logic [PASSES-1:0] live;  // records still to come
  logic [PASSES-1:0] head;  // a whole record at the window head
  logic [PASSES-1:0] want;
  fuse_record_t [PASSES-1:0] head_record;

  for (genvar k = 0; k < PASSES; k++) begin : g_head
    assign head_record[k] = window_q[k][RECORD_W-1:0];
    assign head[k] = count_q[k] >= WINDOW_CNT_W'(RECORD_BYTES);
    assign live[k] = head[k] || left_q[k] != '0 || (pending_q && pend_stream_q == 2'(k));
    assign want[k] = left_q[k] != '0 && count_q[k] <= WINDOW_CNT_W'(WINDOW_BYTES - WORD_BYTES);
  end

  // READ CHOICE
  // The stream holding the fewest bytes is served first, so a stream without
  // a whole record, which holds up the merge, never waits behind the others.
  logic [1:0] read_stream;
  logic read_any;
  logic [1:0] read_offset;
  logic [REC_BYTES_W-1:0] read_left;
  logic [WORD_CNT_W-1:0] read_bytes;

  always_comb begin
    read_stream = '0;
    read_any = 1'b0;
    for (int k = 0; k < PASSES; k++) begin
      if (want[k] && (!read_any || count_q[k] < count_q[read_stream])) begin
        read_stream = 2'(k);
        read_any = 1'b1;
      end
    end
  end

  assign read_offset = addr_q[read_stream][1:0];
  assign read_left = left_q[read_stream];
  assign read_bytes = read_left < REC_BYTES_W'(WORD_BYTES) - REC_BYTES_W'(read_offset) ?
      WORD_CNT_W'(read_left) : WORD_CNT_W'(WORD_BYTES) - WORD_CNT_W'(read_offset);
  assign rd_req_o = read_en_i && read_any && !pending_q && !rd_busy_i;
  assign rd_addr_o = addr_q[read_stream][BYTE_AW-2:2];

  // HEAD KEYS
  // One head a cycle gets its position from the layout. A record naming no
  // spare of the layout is marked for dropping.
  logic [PASSES-1:0] keyed_q;
  logic [PASSES-1:0] usable_q;
  logic [PASSES-1:0][KEY_W-1:0] key_q;
  logic [1:0] decode_stream;
  logic decode_any;
  logic [PASSES-1:0] popped;

  always_comb begin
    decode_stream = '0;
    decode_any = 1'b0;
    for (int k = PASSES - 1; k >= 0; k--) begin
      if (head[k] && !keyed_q[k]) begin
        decode_stream = 2'(k);
        decode_any = 1'b1;
      end
    end
  end

  assign decode_o.cluster = head_record[decode_stream].cluster;
  assign decode_o.mem = head_record[decode_stream].mem;
  assign decode_o.col = head_record[decode_stream].col;
  assign decode_o.spare = head_record[decode_stream].spare;

  always_ff @(posedge clk) begin
    if (!rst_n || start_i) begin
      keyed_q  <= '0;
      usable_q <= '0;
      key_q    <= '0;
    end else begin
      for (int k = 0; k < PASSES; k++) begin
        if (popped[k]) begin
          keyed_q[k] <= 1'b0;
        end else if (decode_any && decode_stream == 2'(k)) begin
          keyed_q[k]  <= 1'b1;
          usable_q[k] <= decode_valid_i;
          key_q[k]    <= {decode_offset_i, head_record[k].cluster};
        end
      end
    end
  end

  // MERGE
  // Lowest (offset, cluster) first. Where two heads have the same key, the
  // earlier pass is dropped and the later one stays, so the later pass wins.
  logic merge_ready;
  logic [PASSES-1:0] wins;
  logic [1:0] pick;
  logic unusable;
  logic [1:0] unusable_stream;
  logic shadowed;
  logic pop;
  logic emit;

  always_comb begin
    merge_ready = live != '0;
    unusable = 1'b0;
    unusable_stream = '0;
    for (int k = PASSES - 1; k >= 0; k--) begin
      if (live[k] && !keyed_q[k]) begin
        merge_ready = 1'b0;
      end
      if (keyed_q[k] && !usable_q[k]) begin
        unusable = 1'b1;
        unusable_stream = 2'(k);
      end
    end
    for (int k = 0; k < PASSES; k++) begin
      wins[k] = keyed_q[k] && usable_q[k];
      for (int j = 0; j < PASSES; j++) begin
        if (j != k && keyed_q[j] && usable_q[j]) begin
          if (j < k ? key_q[j] <= key_q[k] : key_q[j] < key_q[k]) begin
            wins[k] = 1'b0;
          end
        end
      end
    end
    pick = '0;
    for (int k = PASSES - 1; k >= 0; k--) begin
      if (wins[k]) begin
        pick = 2'(k);
      end
    end
    shadowed = 1'b0;
    for (int k = 0; k < PASSES; k++) begin
      if (2'(k) > pick && keyed_q[k] && usable_q[k] && key_q[k] == key_q[pick]) begin
        shadowed = 1'b1;
      end
    end
  end

  // Merged keys must rise. A record at or behind the last key pushed comes
  // from a pass out of order and is dropped, and its cluster is marked late.
  logic [KEY_W-1:0] last_key_q;
  logic pushed_any_q;
  logic behind;

  assign behind = pushed_any_q && key_q[pick] <= last_key_q;
  assign pop = unusable || (merge_ready && (shadowed || behind || push_ready_i));
  assign emit = !unusable && merge_ready && !shadowed && !behind && push_ready_i;

  always_comb begin
    popped = '0;
    if (pop) begin
      popped[unusable?unusable_stream : pick] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || start_i) begin
      last_key_q   <= '0;
      pushed_any_q <= 1'b0;
    end else if (emit) begin
      last_key_q   <= key_q[pick];
      pushed_any_q <= 1'b1;
    end
  end

  assign push_o = emit;
  assign named_o = !unusable && merge_ready && (shadowed || behind || push_ready_i);
  assign push_record_o = head_record[pick];
  assign order_late_o = !unusable && merge_ready && !shadowed && behind;
  assign order_cluster_o = head_record[pick].cluster;
  assign last_offset_o = last_key_q[KEY_W-1:CLUSTER_W];

  // WINDOW UPDATE
  logic [FUSE_WORD_W-1:0] arrived;
  logic [FUSE_WORD_W-1:0] arrived_mask;

  assign arrived = rd_data_i >> (8 * pend_offset_q);
  assign arrived_mask = ~(FUSE_WORD_W'('1) << (8 * pend_bytes_q));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      addr_q <= '0;
      left_q <= '0;
      window_q <= '0;
      count_q <= '0;
      pending_q <= 1'b0;
      pend_stream_q <= '0;
      pend_offset_q <= '0;
      pend_bytes_q <= '0;
    end else if (start_i) begin
      for (int k = 0; k < PASSES; k++) begin
        addr_q[k] <= pass_start_i[k] + BYTE_AW'(HEADER_BYTES);
        left_q[k] <= pass_valid_i[k] ? record_bytes_of(pass_count_i[k]) : '0;
      end
      window_q <= '0;
      count_q  <= '0;
    end else begin
      if (rd_req_o) begin
        pending_q <= 1'b1;
        pend_stream_q <= read_stream;
        pend_offset_q <= read_offset;
        pend_bytes_q <= read_bytes;
        addr_q[read_stream] <= {addr_q[read_stream][BYTE_AW-1:2] + 1'b1, 2'b00};
        left_q[read_stream] <= read_left - REC_BYTES_W'(read_bytes);
      end else if (rd_ack_i) begin
        pending_q <= 1'b0;
      end

      // The arriving bytes go in above the bytes held before any pop, so the
      // merge choice does not feed the placement.
      for (int k = 0; k < PASSES; k++) begin
        logic arrives;
        logic [WINDOW_W-1:0] merged;
        arrives = rd_ack_i && pending_q && pend_stream_q == 2'(k);
        merged  = window_q[k];
        if (arrives) begin
          merged = merged | (WINDOW_W'(arrived & arrived_mask) << (8 * count_q[k]));
        end
        window_q[k] <= popped[k] ? merged >> RECORD_W : merged;
        count_q[k] <= count_q[k] + (arrives ? WINDOW_CNT_W'(pend_bytes_q) : '0)
            - (popped[k] ? WINDOW_CNT_W'(RECORD_BYTES) : '0);
      end
    end
  end

  assign done_o = live == '0;
  assign rd_idle_o = !pending_q;

endmodule
