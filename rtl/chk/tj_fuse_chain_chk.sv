// Bound assertions of the fuse read-out: shift spacing, issue order, field widths, field registers and shift count.
module tj_fuse_chain_chk
  import tj_pkg::*;
  import tj_fuse_pkg::*;
#(
    parameter int N_CLUSTERS = 2,
    parameter int N_MEMS = 4,
    parameter logic [MAX_CLUSTERS*MAX_MEMS*TYPE_W-1:0] TYPE_MAP = '0,
    parameter int INDEX_W = 1,
    parameter int PENDING_W = 5,
    parameter int FIELD_LEN_W = 4
) (
    input logic                                           clk,
    input logic                                           rst_n,
    input logic                                           open_i,
    input logic                                           idle,
    input logic                                           reading,
    input logic                                           read_over,
    input logic                                           abandon,
    input logic                                           issue,
    input logic        [    INDEX_W-1:0]                  pick,
    input logic        [CHAIN_LEN_W-1:0]                  cursor_q,
    input logic        [ N_CLUSTERS-1:0]                  walked_q,
    input logic        [ N_CLUSTERS-1:0][CHAIN_LEN_W-1:0] offset_q,
    input logic        [ N_CLUSTERS-1:0]                  held_q,
    input logic        [ N_CLUSTERS-1:0][  MEM_IDX_W-1:0] slot_q,
    input logic        [ N_CLUSTERS-1:0][            2:0] spare_q,
    input logic        [ N_CLUSTERS-1:0][FIELD_LEN_W-1:0] field_len,
    // Only the geometry fields of the table are checked.
    /* verilator lint_off UNUSEDSIGNAL */
    input type_entry_t [      TYPES-1:0]                  type_table_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        [ N_CLUSTERS-1:0][  PENDING_W-1:0] pending_q,
    input logic        [ N_CLUSTERS-1:0][CHAIN_LEN_W-1:0] length_q,
    input logic        [      INDEX_W:0]                  used_q,
    input logic                                           retire,
    input logic        [ N_CLUSTERS-1:0]                  shift_o,
    input logic                                           rec_valid_o,
    input logic                                           rec_ready_i,
    input logic        [   RECORD_W-1:0]                  rec_o
);

  localparam int KEY_W = CHAIN_LEN_W + INDEX_W;
  localparam int SHIFTS_W = CHAIN_LEN_W + 1;

  // SHIFTS
  for (genvar c = 0; c < N_CLUSTERS; c++) begin : g_spacing
    a_shift_spacing :
    assert property (@(posedge clk) disable iff (!rst_n) shift_o[c] |=> !shift_o[c])
    else $error("tj_fuse_chain_chk: cluster %0d shifted in two consecutive cycles", c);
  end

  a_shift_in_read :
  assert property (@(posedge clk) disable iff (!rst_n) shift_o != '0 |-> $past(reading))
  else $error("tj_fuse_chain_chk: chain shift outside a read-out");

  // Every chain gets its length plus the marker, exactly, in a read-out that ends normally.
  logic [N_CLUSTERS-1:0][SHIFTS_W-1:0] shifts_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shifts_q <= '0;
    end else begin
      for (int c = 0; c < N_CLUSTERS; c++) begin
        if (idle && open_i) begin
          shifts_q[c] <= '0;
        end else if (shift_o[c]) begin
          shifts_q[c] <= shifts_q[c] + 1'b1;
        end
      end
    end
  end

  for (genvar c = 0; c < N_CLUSTERS; c++) begin : g_count
    a_shift_count :
    assert property (@(posedge clk) disable iff (!rst_n) reading && read_over && !abandon |->
                     shifts_q[c] == SHIFTS_W'(length_q[c]) + SHIFTS_W'(MARKER_W))
    else
      $error(
          "tj_fuse_chain_chk: cluster %0d shifted %0d times, chain %0d plus marker",
          c,
          shifts_q[c],
          length_q[c]
      );

    a_cursor_behind :
    assert property (@(posedge clk) disable iff (!rst_n) reading && !walked_q[c] |-> offset_q[c] >= cursor_q)
    else $error("tj_fuse_chain_chk: cursor passed the next field of cluster %0d", c);
  end

  // ISSUE ORDER
  logic [KEY_W-1:0] last_key_q;
  logic             issued_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_key_q <= '0;
      issued_q   <= 1'b0;
    end else if (idle) begin
      issued_q <= 1'b0;
    end else if (issue) begin
      last_key_q <= {cursor_q, pick};
      issued_q   <= 1'b1;
    end
  end

  a_key_order :
  assert property (@(posedge clk) disable iff (!rst_n) issue && issued_q |-> {cursor_q, pick} > last_key_q)
  else $error("tj_fuse_chain_chk: field issued out of (offset, cluster) order");

  a_issue_to_free :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> !held_q[pick] && pending_q[pick] == '0)
  else $error("tj_fuse_chain_chk: field issued to cluster %0d with one in flight", pick);

  // FIELD WIDTHS
  // Written out from the type entry rather than taken from the package: a
  // spare row field is 1 + rb + row_seg_bits bits, a spare column field 9.
  function automatic logic [TYPE_W-1:0] type_of(int cluster, int mem);
    return TYPE_MAP[(cluster*MAX_MEMS+mem)*TYPE_W+:TYPE_W];
  endfunction

  function automatic int line_bits(logic [TYPE_W-1:0] mem_type);
    return int'(type_table_i[mem_type].addr_bits) - int'(type_table_i[mem_type].col_bits) +
        int'(type_table_i[mem_type].row_seg_bits);
  endfunction

  function automatic int own_field_len(int cluster, int slot, int spare);
    logic [TYPE_W-1:0] mem_type;
    mem_type = type_of(cluster, N_MEMS - 1 - slot);
    if (type_table_i[mem_type].spare_rows == '0 && type_table_i[mem_type].spare_cols == '0) return 1;
    if (spare < int'(type_table_i[mem_type].spare_rows)) return 1 + line_bits(mem_type);
    return COL_ENTRY_W;
  endfunction

  for (genvar c = 0; c < N_CLUSTERS; c++) begin : g_width
    a_field_width :
    assert property (@(posedge clk) disable iff (!rst_n) issue && int'(pick) == c |->
                     int'(field_len[c]) == own_field_len(c, int'(slot_q[c]), int'(spare_q[c])))
    else
      $error(
          "tj_fuse_chain_chk: cluster %0d slot %0d field %0d of %0d bits, its type gives %0d",
          c,
          slot_q[c],
          spare_q[c],
          field_len[c],
          own_field_len(c, int'(slot_q[c]), int'(spare_q[c]))
      );
  end

  // A record names a spare its memory has, and a row record's line fits.
  fuse_record_t      record;
  logic [TYPE_W-1:0] record_type;

  assign record = fuse_record_t'(rec_o);
  assign record_type = type_of(int'(record.cluster), int'(record.mem));

  a_record_spare :
  assert property (@(posedge clk) disable iff (!rst_n) rec_valid_o |->
                   (record.col ? 3'(record.spare) < 3'(type_table_i[record_type].spare_cols) :
                                 3'(record.spare) < type_table_i[record_type].spare_rows))
  else $error("tj_fuse_chain_chk: record names a spare its memory lacks");

  a_record_line :
  assert property (@(posedge clk) disable iff (!rst_n) rec_valid_o && !record.col |->
                   (32'(record.addr) >> line_bits(record_type)) == 0)
  else $error("tj_fuse_chain_chk: row record line 0x%0h wider than its type's line", record.addr);

  // ISSUE QUEUE
  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(used_q) <= N_CLUSTERS)
  else $error("tj_fuse_chain_chk: issue queue holds %0d fields", used_q);

  a_queue_held :
  assert property (@(posedge clk) disable iff (!rst_n) reading |-> 32'(used_q) == $countones(
      held_q
  ))
  else $error("tj_fuse_chain_chk: issue queue and field registers disagree");

  a_retire_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n) retire |-> used_q != '0)
  else $error("tj_fuse_chain_chk: retire from an empty issue queue");

  // RECORD HANDSHAKE
  a_record_held :
  assert property (@(posedge clk) disable iff (!rst_n) rec_valid_o && !rec_ready_i && !abandon |=>
                   rec_valid_o && $stable(
      rec_o
  ))
  else $error("tj_fuse_chain_chk: record dropped or changed before it was taken");

endmodule

bind tj_fuse_chain tj_fuse_chain_chk #(
    .N_CLUSTERS (N_CLUSTERS),
    .N_MEMS     (N_MEMS),
    .TYPE_MAP   (TYPE_MAP),
    .INDEX_W    (INDEX_W),
    .PENDING_W  (PENDING_W),
    .FIELD_LEN_W(FIELD_LEN_W)
) u_fuse_chain_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .open_i      (open_i),
    .idle        (state_q == CH_IDLE),
    .reading     (state_q == CH_READ),
    .read_over   (read_over),
    .abandon     (abandon),
    .issue       (issue),
    .pick        (pick),
    .cursor_q    (cursor_q),
    .walked_q    (walked_q),
    .offset_q    (offset_q),
    .held_q      (held_q),
    .slot_q      (slot_q),
    .spare_q     (spare_q),
    .field_len   (field_len),
    .type_table_i(type_table_i),
    .pending_q   (pending_q),
    .length_q    (length_q),
    .used_q      (used_q),
    .retire      (retire),
    .shift_o     (shift_o),
    .rec_valid_o (rec_valid_o),
    .rec_ready_i (rec_ready_i),
    .rec_o       (rec_o)
);
