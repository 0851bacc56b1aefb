// Record streams of the valid passes, merged in chain order.
module tj_boot_stream
  import tj_pkg::*;
  import tj_boot_pkg::*;
#(
    parameter int N_MEMS = 4
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic                                         start_i,
    input  logic         [      PASSES-1:0]              pass_valid_i,
    input  logic         [      PASSES-1:0][BYTE_AW-1:0] pass_start_i,
    input  logic         [      PASSES-1:0][COUNT_W-1:0] pass_count_i,
    // fuse reads
    input  logic                                         read_en_i,
    output logic                                         rd_req_o,
    output logic         [FUSE_WORD_AW-1:0]              rd_addr_o,
    input  logic                                         rd_busy_i,
    input  logic                                         rd_ack_i,
    input  logic         [ FUSE_WORD_W-1:0]              rd_data_i,
    output logic                                         rd_idle_o,
    // merged records
    output logic                                         rec_valid_o,
    output fuse_record_t                                 rec_o,
    output logic         [      SLOT_W-1:0]              rec_slot_o,
    output logic                                         rec_done_o,    // no record now or later
    input  logic                                         rec_take_i
);

  localparam int KEY_W = SLOT_W + CLUSTER_W;
  localparam int WINDOW_W = 8 * WINDOW_BYTES;
  localparam int WORD_CNT_W = 3;

  // A record naming a memory past N_MEMS sorts as slot 0, so it is taken at
  // once and dropped by the slot buffers.
  function automatic logic [SLOT_W-1:0] slot_of(logic [MEM_IDX_W-1:0] mem);
    return int'(mem) < N_MEMS ? SLOT_W'(N_MEMS - 1 - int'(mem)) : '0;
  endfunction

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
  logic [PASSES-1:0][KEY_W-1:0] key;
  fuse_record_t [PASSES-1:0] head_record;

  for (genvar k = 0; k < PASSES; k++) begin : g_head
    assign head_record[k] = window_q[k][RECORD_W-1:0];
    assign key[k] = {slot_of(head_record[k].mem), head_record[k].cluster};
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

  // MERGE
  // Lowest (slot, cluster) first, and the earlier pass first among equal keys,
  // so a later pass is applied later and wins.
  logic merge_ready;
  logic [PASSES-1:0] wins;
  logic [1:0] pick;
  logic pop;

  always_comb begin
    merge_ready = live != '0;
    for (int k = 0; k < PASSES; k++) begin
      if (live[k] && !head[k]) begin
        merge_ready = 1'b0;
      end
    end
    for (int k = 0; k < PASSES; k++) begin
      wins[k] = head[k];
      for (int j = 0; j < PASSES; j++) begin
        if (j != k && head[j]) begin
          if (j < k ? key[j] <= key[k] : key[j] < key[k]) begin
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
  end

  logic rec_valid_q;
  fuse_record_t rec_q;
  logic [SLOT_W-1:0] rec_slot_q;

  assign pop = merge_ready && (!rec_valid_q || rec_take_i);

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
        window_q[k] <= pop && pick == 2'(k) ? merged >> RECORD_W : merged;
        count_q[k] <= count_q[k] + (arrives ? WINDOW_CNT_W'(pend_bytes_q) : '0)
            - (pop && pick == 2'(k) ? WINDOW_CNT_W'(RECORD_BYTES) : '0);
      end
    end
  end

  // MERGED RECORD
  always_ff @(posedge clk) begin
    if (!rst_n || start_i) begin
      rec_valid_q <= 1'b0;
      rec_q <= '0;
      rec_slot_q <= '0;
    end else if (pop) begin
      rec_valid_q <= 1'b1;
      rec_q <= head_record[pick];
      rec_slot_q <= slot_of(head_record[pick].mem);
    end else if (rec_take_i) begin
      rec_valid_q <= 1'b0;
    end
  end

  assign rec_valid_o = rec_valid_q;
  assign rec_o = rec_q;
  assign rec_slot_o = rec_slot_q;
  assign rec_done_o = !rec_valid_q && live == '0;
  assign rd_idle_o = !pending_q;

endmodule
