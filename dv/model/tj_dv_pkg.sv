package tj_dv_pkg;
  import tj_pkg::*;

  // FAULTS
  typedef enum {
    STUCK0,
    STUCK1
  } tj_fault_kind_e;

  typedef enum {
    MAIN,
    SPARE_ROW,
    SPARE_COL
  } tj_cell_where_e;

  // REPAIR PORT
  // Same layout as the memory model's repair port, so the two assign to each other.
  typedef struct packed {
    bit [MAX_SPARE_ROWS-1:0]            rr_en;
    bit [MAX_SPARE_ROWS-1:0][ROW_W-1:0] rr_addr;
    bit [MAX_SPARE_COLS-1:0]            rc_en;
    bit [MAX_SPARE_COLS-1:0][BIT_W-1:0] rc_bit;
  } tj_rport_t;

  // MARCH OPERATIONS
  typedef struct {
    bit       valid;
    bit       write;
    bit       compare;
    int       addr;
    bit [31:0] tile;
  } tj_op_t;

  // PREDICTED FAILING WORDS
  typedef enum {
    FAIL_SPARE_ROW,  // spare test in row map
    FAIL_SPARE_COL,  // spare test in column map
    FAIL_ARRAY,
    FAIL_VERIFY
  } tj_fail_phase_e;

  typedef struct {
    tj_fail_phase_e    phase;
    int                round;  // retry round, 0 for the first pass
    bit [ADDR_W-1:0]   addr;
    bit [DATA_W-1:0]   vec;
  } tj_fail_t;

  // FUSE RECORDS
  typedef struct {
    int cluster;
    int mem;
    bit col;  // 1 = spare column
    int spare;
    int addr;  // line or bit index
  } tj_fuse_record_t;

  // ADDRESS MAP
  function automatic int row_count(type_entry_t e);
    return 1 << int'(row_bits_of(e));
  endfunction

  function automatic int mux_count(type_entry_t e);
    return 1 << int'(e.col_bits);
  endfunction

  function automatic int row_mask(type_entry_t e);
    return row_count(e) - 1;
  endfunction

  function automatic int port_row_of(type_entry_t e, int addr);
    if (e.col_high) return addr & row_mask(e);
    return (addr >> int'(e.col_bits)) & row_mask(e);
  endfunction

  function automatic int col_of(type_entry_t e, int addr);
    if (e.col_high) return (addr >> int'(row_bits_of(e))) & (mux_count(e) - 1);
    return addr & (mux_count(e) - 1);
  endfunction

  // LINES AND ELEMENTS
  // The row segment of a word is the top row_seg_bits bits of its column field, wherever
  // col_high places that field.
  function automatic int seg_count(type_entry_t e);
    return 1 << int'(e.row_seg_bits);
  endfunction

  function automatic int seg_positions(type_entry_t e);
    return mux_count(e) >> int'(e.row_seg_bits);
  endfunction

  function automatic int segment_of(type_entry_t e, int addr);
    return col_of(e, addr) >> (int'(e.col_bits) - int'(e.row_seg_bits));
  endfunction

  // port row followed by the top row_seg_bits bits of the column
  function automatic int word_line_of(type_entry_t e, int port_row, int col);
    return (port_row << int'(e.row_seg_bits)) | (col >> (int'(e.col_bits) - int'(e.row_seg_bits)));
  endfunction

  function automatic int line_of(type_entry_t e, int addr);
    return word_line_of(e, port_row_of(e, addr), col_of(e, addr));
  endfunction

  function automatic int line_count(type_entry_t e);
    return 1 << int'(line_bits_of(e));
  endfunction

  function automatic int line_mask(type_entry_t e);
    return line_count(e) - 1;
  endfunction

  // physical spare rows, each with S elements
  function automatic int spare_row_count(type_entry_t e);
    return int'(e.spare_rows) >> int'(e.row_seg_bits);
  endfunction

  function automatic int phys_row_of(type_entry_t e, int port_row);
    return (port_row ^ int'(e.row_key)) & row_mask(e);
  endfunction

  function automatic int port_addr_of(type_entry_t e, int port_row, int col);
    if (e.col_high) return (col << int'(row_bits_of(e))) | port_row;
    return (port_row << int'(e.col_bits)) | col;
  endfunction

  function automatic bit [DATA_W-1:0] width_mask_of(type_entry_t e);
    bit [DATA_W-1:0] mask = '0;
    for (int b = 0; b < int'(e.width) && b < DATA_W; b++) mask[b] = 1'b1;
    return mask;
  endfunction

  function automatic bit [DATA_W-1:0] replicate_tile(bit [TILE_W-1:0] tile);
    bit [5*TILE_W-1:0] copies = {5{tile}};
    return copies[DATA_W-1:0];
  endfunction

  // REPAIR STATE HELPERS
  // Unused spares read zero and a committed flag without its enable means nothing.
  function automatic repair_state_t state_clean(type_entry_t e, repair_state_t st);
    repair_state_t out = st;
    for (int i = 0; i < MAX_SPARE_ROWS; i++) begin
      if (i >= int'(e.spare_rows)) begin
        out.row_en[i] = 1'b0;
        out.row_addr[i] = '0;
        out.row_committed[i] = 1'b0;
      end
      out.row_committed[i] &= out.row_en[i];
    end
    for (int j = 0; j < MAX_SPARE_COLS; j++) begin
      if (j >= int'(e.spare_cols)) begin
        out.col_en[j] = 1'b0;
        out.col_bit[j] = '0;
        out.col_committed[j] = 1'b0;
      end
      out.col_committed[j] &= out.col_en[j];
    end
    return out;
  endfunction

  function automatic repair_state_t state_clear_new(repair_state_t st);
    repair_state_t out = st;
    for (int i = 0; i < MAX_SPARE_ROWS; i++)
      if (!out.row_committed[i]) begin
        out.row_en[i] = 1'b0;
        out.row_addr[i] = '0;
      end
    for (int j = 0; j < MAX_SPARE_COLS; j++)
      if (!out.col_committed[j]) begin
        out.col_en[j] = 1'b0;
        out.col_bit[j] = '0;
      end
    return out;
  endfunction

  // Active register as seen by the chain after MG_CAPTURE_NEW.
  function automatic repair_state_t state_new_only(repair_state_t st);
    repair_state_t out = st;
    for (int i = 0; i < MAX_SPARE_ROWS; i++)
      if (out.row_committed[i]) begin
        out.row_en[i] = 1'b0;
        out.row_addr[i] = '0;
      end
    for (int j = 0; j < MAX_SPARE_COLS; j++)
      if (out.col_committed[j]) begin
        out.col_en[j] = 1'b0;
        out.col_bit[j] = '0;
      end
    out.row_committed = '0;
    out.col_committed = '0;
    return out;
  endfunction

  // Write the new spares of an analyzer result, as MG_WRITE does.
  function automatic repair_state_t state_write_new(repair_state_t st, repair_state_t repair);
    repair_state_t out = st;
    for (int i = 0; i < MAX_SPARE_ROWS; i++)
      if (repair.row_en[i]) begin
        out.row_en[i] = 1'b1;
        out.row_addr[i] = repair.row_addr[i];
        out.row_committed[i] = 1'b0;
      end
    for (int j = 0; j < MAX_SPARE_COLS; j++)
      if (repair.col_en[j]) begin
        out.col_en[j] = 1'b1;
        out.col_bit[j] = repair.col_bit[j];
        out.col_committed[j] = 1'b0;
      end
    return out;
  endfunction

  // Repair port of a collar for each rmode.
  function automatic tj_rport_t rport_of(type_entry_t e, rmode_e mode, repair_state_t st);
    tj_rport_t port = '0;
    for (int i = 0; i < int'(e.spare_rows); i++)
      case (mode)
        RMODE_ROW_MAP: begin
          port.rr_en[i] = 1'b1;
          port.rr_addr[i] = ROW_W'(i);
        end
        RMODE_COMMITTED: begin
          port.rr_en[i] = st.row_en[i] & st.row_committed[i];
          port.rr_addr[i] = st.row_addr[i];
        end
        RMODE_ACTIVE: begin
          port.rr_en[i] = st.row_en[i];
          port.rr_addr[i] = st.row_addr[i];
        end
        default: ;
      endcase
    for (int j = 0; j < int'(e.spare_cols); j++)
      case (mode)
        RMODE_COL_MAP: begin
          port.rc_en[j] = 1'b1;
          port.rc_bit[j] = BIT_W'(j);
        end
        RMODE_COMMITTED: begin
          port.rc_en[j] = st.col_en[j] & st.col_committed[j];
          port.rc_bit[j] = st.col_bit[j];
        end
        RMODE_ACTIVE: begin
          port.rc_en[j] = st.col_en[j];
          port.rc_bit[j] = st.col_bit[j];
        end
        default: ;
      endcase
    return port;
  endfunction

  // FIXED MEMORY MIXES
  // Constant functions, so a testbench can also use them for top-level parameters.
  typedef enum {
    MIX_A,
    MIX_B,
    MIX_C
  } tj_mix_e;

  function automatic type_entry_t mix_type(int addr_bits, int width, int col_bits, int weight);
    type_entry_t e = '0;
    e.addr_bits = 4'(addr_bits);
    e.width = 8'(width);
    e.col_bits = 3'(col_bits);
    e.latency = 2'd1;
    e.weight = 8'(weight);
    return e;
  endfunction

  function automatic type_entry_t [TYPES-1:0] mix_types(tj_mix_e mix);
    type_entry_t [TYPES-1:0] t = '0;
    case (mix)
      MIX_A: begin
        t[0] = mix_type(8, 32, 2, 20);  // A
        t[1] = mix_type(8, 32, 2, 30);  // B
      end
      MIX_B: begin
        t[0] = mix_type(8, 16, 2, 1);  // S
        t[1] = mix_type(10, 16, 2, 1);  // L
      end
      default: begin
        t[0] = mix_type(10, 32, 2, 10);  // X
        t[1] = mix_type(9, 64, 3, 15);  // Y
        t[2] = mix_type(11, 16, 4, 8);  // Z
      end
    endcase
    return t;
  endfunction

  function automatic int mix_clusters(tj_mix_e mix);
    return mix == MIX_C ? 4 : 2;
  endfunction

  function automatic int mix_mems(tj_mix_e mix);
    case (mix)
      MIX_A: return 4;
      MIX_B: return 16;
      default: return 8;
    endcase
  endfunction

  function automatic int mix_budget(tj_mix_e mix);
    case (mix)
      MIX_A: return 100;
      MIX_B: return 5;
      default: return 60;
    endcase
  endfunction

  // Each cluster's types as hex digits, memory 0 rightmost.
  function automatic bit [127:0] mix_layout(tj_mix_e mix, int cluster);
    case (mix)
      MIX_A: return cluster == 0 ? 128'h0000 : 128'h1111;
      MIX_B: return cluster == 0 ? 128'h0000_0000_0000_0000 : 128'h0000_0000_0000_1111;
      default:
      case (cluster)
        0: return 128'h0000_0000;
        1: return 128'h2222_1111;
        2: return 128'h2222_2222;
        default: return 128'h2222_1100;
      endcase
    endcase
  endfunction

  // Cluster 1 of MIX_B holds sixteen memories because every cluster has the same count, and
  // only its four L memories are enabled.
  function automatic bit [MAX_MEMS-1:0] mix_enable(tj_mix_e mix, int cluster);
    if (mix == MIX_B && cluster == 1) return 32'h0000_000F;
    return 32'((64'd1 << mix_mems(mix)) - 1);
  endfunction

  function automatic int mix_type_of(tj_mix_e mix, int cluster, int mem);
    bit [127:0] layout = mix_layout(mix, cluster);
    return int'(layout[mem*TYPE_W+:TYPE_W]);
  endfunction

  function automatic logic [MAX_CLUSTERS*MAX_MEMS*TYPE_W-1:0] mix_type_map(tj_mix_e mix);
    logic [MAX_CLUSTERS*MAX_MEMS*TYPE_W-1:0] map = '0;
    for (int c = 0; c < mix_clusters(mix); c++)
      for (int m = 0; m < mix_mems(mix); m++) map[(c*MAX_MEMS+m)*TYPE_W+:TYPE_W] = TYPE_W'(mix_type_of(mix, c, m));
    return map;
  endfunction

  // MARCH C- PROGRAM
  // Elements 0 to 5 with background 0: up W0, up R0 W1, up R1 W0, down R0 W1, down R1 W0, up R0.
  function automatic march_elem_t march_element(bit down, int count, march_op_e first, march_op_e second = OP_R0);
    march_elem_t elem = '0;
    elem.down = down;
    elem.op_count = 3'(count);
    elem.ops[0] = first;
    if (count > 1) elem.ops[1] = second;
    return elem;
  endfunction

  function automatic march_elem_t [ELEMENTS-1:0] march_c_minus();
    march_elem_t [ELEMENTS-1:0] elements = '0;
    elements[0] = march_element(1'b0, 1, OP_W0);
    elements[1] = march_element(1'b0, 2, OP_R0, OP_W1);
    elements[2] = march_element(1'b0, 2, OP_R1, OP_W0);
    elements[3] = march_element(1'b1, 2, OP_R0, OP_W1);
    elements[4] = march_element(1'b1, 2, OP_R1, OP_W0);
    elements[5] = march_element(1'b0, 1, OP_R0);
    return elements;
  endfunction

  function automatic section_t section_range(int first, int last);
    section_t sec;
    sec.first = ELEM_W'(first);
    sec.last = ELEM_W'(last);
    return sec;
  endfunction

`include "tj_fault.svh"
`include "tj_bira_model.svh"
`include "tj_march_model.svh"
`include "tj_fuse_model.svh"
`include "tj_model.svh"
`include "tj_diag_model.svh"
`include "tj_chain_model.svh"

endpackage
