// Chain layout of the loader: type geometry, slot offsets and record positions.
module tj_boot_layout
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
    output logic ready_o,
    output logic [N_CLUSTERS-1:0][CHAIN_LEN_W-1:0] chain_len_o,
    output geometry_t [TYPES-1:0] geometry_o,
    // stream head position
    input fuse_record_t head_i,
    output logic head_valid_o,  // present memory and a spare its type has
    output logic [OFFSET_W-1:0] head_offset_o,
    // store head position
    input fuse_record_t store_i,
    output logic [OFFSET_W-1:0] store_offset_o
);

  localparam int ARITH_W = OFFSET_W + 1;

  if (N_CLUSTERS < 1 || N_CLUSTERS > MAX_CLUSTERS) begin : g_bad_clusters
    $error("tj_boot_layout: N_CLUSTERS %0d out of range", N_CLUSTERS);
  end
  if (N_MEMS < 1 || N_MEMS > MAX_MEMS) begin : g_bad_mems
    $error("tj_boot_layout: N_MEMS %0d out of range", N_MEMS);
  end

  function automatic logic [TYPE_W-1:0] type_of(logic [CLUSTER_W-1:0] cluster,
                                                logic [MEM_IDX_W-1:0] mem);
    return TYPE_MAP[(int'(cluster)*MAX_MEMS+int'(mem))*TYPE_W+:TYPE_W];
  endfunction

  // TYPE GEOMETRY
  logic [TYPES-1:0][SEG_LEN_W-1:0] type_len_q;
  geometry_t [TYPES-1:0] geometry_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      type_len_q <= '0;
      geometry_q <= '0;
    end else begin
      for (int t = 0; t < TYPES; t++) begin
        logic [4:0] row_entry;
        row_entry = 5'(row_bits_of(type_table_i[t])) + 1'b1;
        type_len_q[t] <= seg_len_of(type_table_i[t]);
        geometry_q[t].col_base <= SEG_POS_W'(type_table_i[t].spare_rows) * SEG_POS_W'(row_entry);
        geometry_q[t].row_entry <= row_entry;
        geometry_q[t].rows <= type_table_i[t].spare_rows;
        geometry_q[t].cols <= type_table_i[t].spare_cols;
      end
    end
  end

  assign geometry_o = geometry_q;

  // SLOT OFFSETS
  // One slot per cycle in every cluster. Step 0 waits for the type lengths.
  logic [SLOT_W-1:0] step_q;
  logic ready_q;
  logic [N_CLUSTERS-1:0][CHAIN_LEN_W-1:0] sum_q;
  logic [N_CLUSTERS-1:0][N_MEMS-1:0][OFFSET_W-1:0] slot_base_q;  // chain layout, no fuse data

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      step_q  <= '0;
      ready_q <= 1'b0;
      sum_q   <= '0;
    end else if (!ready_q) begin
      step_q <= step_q + 1'b1;
      if (step_q != '0) begin
        for (int c = 0; c < N_CLUSTERS; c++) begin
          logic [MEM_IDX_W-1:0] mem;
          mem = MEM_IDX_W'(N_MEMS - int'(step_q));
          sum_q[c] <= sum_q[c] + CHAIN_LEN_W'(type_len_q[type_of(CLUSTER_W'(c), mem)]);
        end
      end
      if (int'(step_q) == N_MEMS) begin
        ready_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!ready_q && step_q != '0) begin
      for (int c = 0; c < N_CLUSTERS; c++) begin
        slot_base_q[c][int'(step_q)-1] <= sum_q[c];
      end
    end
  end

  assign ready_o = ready_q;
  assign chain_len_o = sum_q;

  // RECORD POSITION
  function automatic logic [ARITH_W-1:0] field_position(geometry_t geometry, fuse_record_t record);
    if (record.col) begin
      return ARITH_W'(geometry.col_base) + (record.spare[0] ? ARITH_W'(COL_ENTRY_W) : '0);
    end
    return (record.spare[0] ? ARITH_W'(geometry.row_entry) : '0)
        + (record.spare[1] ? ARITH_W'(geometry.row_entry) << 1 : '0);
  endfunction

  function automatic logic [OFFSET_W-1:0] offset_of(fuse_record_t record);
    logic [SLOT_W-1:0] slot;
    logic [ARITH_W-1:0] offset;
    if (int'(record.cluster) >= N_CLUSTERS || int'(record.mem) >= N_MEMS) begin
      return '0;
    end
    slot = SLOT_W'(N_MEMS - 1 - int'(record.mem));
    offset = ARITH_W'(slot_base_q[record.cluster][slot])
        + field_position(geometry_q[type_of(record.cluster, record.mem)], record);
    return OFFSET_W'(offset);
  endfunction

  geometry_t head_geometry;

  assign head_geometry = geometry_q[type_of(head_i.cluster, head_i.mem)];
  assign head_valid_o = int'(head_i.cluster) < N_CLUSTERS && int'(head_i.mem) < N_MEMS
      && (head_i.col ? !head_i.spare[1] && 2'(head_i.spare) < head_geometry.cols
                     : 3'(head_i.spare) < head_geometry.rows);
  assign head_offset_o = offset_of(head_i);
  assign store_offset_o = offset_of(store_i);

endmodule
