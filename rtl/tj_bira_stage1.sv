// Analyzer stage 1: the parts of a failing word that do not depend on sub-analyzer state.
module tj_bira_stage1
  import tj_pkg::*;
#(
    localparam int ROW_IDX_W = $clog2(MAX_SPARE_ROWS),
    localparam int COUNT_W = 3,  // failing bits, saturated at five
    localparam int FIRST_BITS = 4,
    localparam int SHIFT_W = 4  // up to type_entry_t.addr_bits
) (
    input logic clk,
    input logic rst_n,

    // CONFIGURATION HELD SINCE LOAD
    input logic [SHIFT_W-1:0] line_shift,
    input logic [ROW_W-1:0] shift_mask,
    input logic [ROW_W-1:0] raise_mask,  // zero unless col_high
    input logic [1:0] seg_bits,
    input logic [MAX_SPARE_ROWS-1:0] fixed_row_en,  // committed rows, or every enabled row in verify
    input logic [MAX_SPARE_ROWS-1:0][ROW_W-1:0] fixed_row_addr,
    input logic [MAX_SPARE_COLS-1:0] fixed_col_supply,  // column that wins its bit by priority
    input logic [MAX_SPARE_COLS-1:0][BIT_W-1:0] fixed_col_bit,
    input logic [DATA_W-1:0] fixed_col_mask,

    // FAILING WORD
    input logic word_accept,
    input logic [ADDR_W-1:0] word_addr,
    input logic [DATA_W-1:0] word_vec,

    // REGISTERED FOR STAGE 2
    output logic s1_valid,
    output logic [ROW_W-1:0] s1_row,
    output logic s1_row_hit,
    output logic [ROW_IDX_W-1:0] s1_row_index,
    output logic [MAX_SPARE_COLS-1:0] s1_col_hit,
    output logic [COUNT_W-1:0] s1_count,
    output logic [FIRST_BITS-1:0][BIT_W-1:0] s1_first
);

  localparam logic [COUNT_W-1:0] COUNT_SAT = 3'd5;
  localparam int LEAVES = 2 ** BIT_W;
  localparam int LEVELS = BIT_W;

  typedef logic [FIRST_BITS-1:0][BIT_W-1:0] first_t;

  logic [ROW_W-1:0] shifted;
  logic [ROW_W-1:0] raised;
  logic [ROW_W-1:0] line;
  logic row_hit;
  logic [ROW_IDX_W-1:0] row_index;
  logic [DATA_W-1:0] unsupplied;
  logic [LEAVES-1:0] remain;
  logic [LEAVES-1:0] padded_vec;
  logic [MAX_SPARE_COLS-1:0] col_hit;
  logic [COUNT_W-1:0] node_count[LEVELS+1][LEAVES];
  first_t node_first[LEVELS+1][LEAVES];

  // LINE
  always_comb begin
    shifted = ROW_W'(word_addr >> line_shift);
    raised = ROW_W'(word_addr) << seg_bits;
    line = (shifted & shift_mask) | (raised & raise_mask);
  end

  // FIXED ROWS
  always_comb begin
    row_hit   = 1'b0;
    row_index = '0;
    for (int i = 0; i < MAX_SPARE_ROWS; i++) begin
      if (fixed_row_en[i] && fixed_row_addr[i] == line) begin
        row_hit   = 1'b1;
        row_index = ROW_IDX_W'(unsigned'(i));
      end
    end
  end

  // FIXED COLUMNS
  always_comb begin
    padded_vec = LEAVES'(word_vec);
    for (int j = 0; j < MAX_SPARE_COLS; j++) begin
      col_hit[j] = fixed_col_supply[j] & padded_vec[fixed_col_bit[j]];
    end
    unsupplied = word_vec & ~fixed_col_mask;
    remain = LEAVES'(unsupplied);
  end

  // FIRST FAILING BITS
  // A balanced merge tree keeps the count and the first four indices at eight levels instead of a
  // 144-long priority chain.
  always_comb begin
    node_count = '{default: '0};
    node_first = '{default: '0};
    for (int leaf = 0; leaf < LEAVES; leaf++) begin
      node_count[0][leaf] = COUNT_W'(remain[leaf]);
      for (int slot = 0; slot < FIRST_BITS; slot++) begin
        node_first[0][leaf][slot] = BIT_W'(unsigned'(leaf));
      end
    end
    for (int level = 1; level <= LEVELS; level++) begin
      for (int node = 0; node < (LEAVES >> level); node++) begin
        node_count[level][node] = saturate(node_count[level-1][2*node], node_count[level-1][2*node+1]);
        node_first[level][node] =
            merge_first(node_count[level-1][2*node], node_first[level-1][2*node], node_first[level-1][2*node+1]);
      end
    end
  end

  // STAGE REGISTER
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= word_accept;
    end
  end

  always_ff @(posedge clk) begin
    s1_row <= line;
    s1_row_hit <= row_hit;
    s1_row_index <= row_index;
    s1_col_hit <= col_hit;
    s1_count <= node_count[LEVELS][0];
    s1_first <= node_first[LEVELS][0];
  end

  function automatic logic [COUNT_W-1:0] saturate(logic [COUNT_W-1:0] left, logic [COUNT_W-1:0] right);
    logic [COUNT_W:0] sum;
    sum = {1'b0, left} + {1'b0, right};
    return sum > {1'b0, COUNT_SAT} ? COUNT_SAT : sum[COUNT_W-1:0];
  endfunction

  function automatic first_t merge_first(logic [COUNT_W-1:0] left_count, first_t left, first_t right);
    first_t merged;
    merged = right;
    for (int take = 1; take <= FIRST_BITS; take++) begin
      if (int'(left_count) >= take) begin
        for (int slot = 0; slot < FIRST_BITS; slot++) begin
          merged[slot] = slot < take ? left[slot] : right[slot-take];
        end
      end
    end
    return merged;
  endfunction

endmodule
