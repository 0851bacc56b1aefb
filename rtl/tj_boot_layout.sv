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
    input spare_name_t head_i,
    output logic head_valid_o,  // present memory and a spare its type has
    output logic [OFFSET_W-1:0] head_offset_o,
    // store head position
    input spare_name_t store_i,
    output logic [OFFSET_W-1:0] store_offset_o
);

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
        row_entry = 5'(row_entry_w_of(type_table_i[t]));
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
  function automatic logic [OFFSET_W-1:0] field_position(
      logic [SEG_POS_W-1:0] col_base, logic [4:0] row_entry, logic col, logic [1:0] spare);
    if (col) begin
      return OFFSET_W'(col_base) + (spare[0] ? OFFSET_W'(COL_ENTRY_W) : '0);
    end
    return (spare[0] ? OFFSET_W'(row_entry) : '0) + (spare[1] ? OFFSET_W'(row_entry) << 1 : '0);
  endfunction

  function automatic logic [OFFSET_W-1:0] offset_of(
      logic [CLUSTER_W-1:0] cluster, logic [MEM_IDX_W-1:0] mem, logic col, logic [1:0] spare);
    logic [SLOT_W-1:0] slot;
    logic [TYPE_W-1:0] mem_type;
    if (int'(cluster) >= N_CLUSTERS || int'(mem) >= N_MEMS) begin
      return '0;
    end
    slot = SLOT_W'(N_MEMS - 1 - int'(mem));
    mem_type = type_of(cluster, mem);
    return slot_base_q[cluster][slot] + field_position(
        geometry_q[mem_type].col_base, geometry_q[mem_type].row_entry, col, spare
    );
  endfunction

  logic [2:0] head_rows;
  logic [1:0] head_cols;

  assign head_rows = geometry_q[type_of(head_i.cluster, head_i.mem)].rows;
  assign head_cols = geometry_q[type_of(head_i.cluster, head_i.mem)].cols;
  assign head_valid_o = int'(head_i.cluster) < N_CLUSTERS && int'(head_i.mem) < N_MEMS
      && (head_i.col ? !head_i.spare[1] && head_i.spare < head_cols : 3'(head_i.spare) < head_rows);
  assign head_offset_o = offset_of(head_i.cluster, head_i.mem, head_i.col, head_i.spare);
  assign store_offset_o = offset_of(store_i.cluster, store_i.mem, store_i.col, store_i.spare);

endmodule
