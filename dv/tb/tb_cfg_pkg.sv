package tb_cfg_pkg;
  import tj_pkg::*;

  localparam int MAP_W = MAX_CLUSTERS * MAX_MEMS * TYPE_W;

  // BUILD
  // The default build has the TAP, the fuse controller and loader, and the diagnosis log.
`ifdef TB_BUILD_FULL
  localparam bit HAS_OPTIONS = 1;
  localparam string BUILD = "full";
`else
  localparam bit HAS_OPTIONS = 0;
  localparam string BUILD = "min";
`endif

  function automatic type_entry_t entry(int addr_bits, int width, int col_bits, int latency, int rows,
                                        int cols, bit col_high, int key, int weight, int row_seg_bits = 0);
    type_entry_t e;
    e = '0;
    e.addr_bits = 4'(addr_bits);
    e.width = 8'(width);
    e.col_bits = 3'(col_bits);
    e.latency = 2'(latency);
    e.spare_rows = 3'(rows);
    e.spare_cols = 2'(cols);
    e.col_high = col_high;
    e.row_key = 11'(key);
    e.weight = 8'(weight);
    e.row_seg_bits = 2'(row_seg_bits);
    return e;
  endfunction

`ifdef TB_CONFIG_MIX_A
  localparam string CONFIG = "mix_a";
  localparam tj_dv_pkg::tj_mix_e MIX = tj_dv_pkg::MIX_A;
`elsif TB_CONFIG_MIX_B
  localparam string CONFIG = "mix_b";
  localparam tj_dv_pkg::tj_mix_e MIX = tj_dv_pkg::MIX_B;
`elsif TB_CONFIG_MIX_C
  localparam string CONFIG = "mix_c";
  localparam tj_dv_pkg::tj_mix_e MIX = tj_dv_pkg::MIX_C;
`endif

  // CONFIGURATIONS
  // Each cluster's memory types are hex digits with memory 0 rightmost. The three mixes take
  // their shapes from the reference model.
`ifdef TB_CONFIG_MIX
  localparam int N_CLUSTERS = tj_dv_pkg::mix_clusters(MIX);
  localparam int N_MEMS = tj_dv_pkg::mix_mems(MIX);
  localparam bit IS_MIX = 1;
  function automatic logic [127:0] layout(int cluster);
    return tj_dv_pkg::mix_layout(MIX, cluster);
  endfunction
  function automatic type_entry_t [TYPES-1:0] type_reset();
    return tj_dv_pkg::mix_types(MIX);
  endfunction
`elsif TB_CONFIG_FULL
  // Cluster c holds the same 32 memories rotated by c places, so every chain has one length
  // while the types of one slot differ between clusters.
  localparam string CONFIG = "fullsize";
  localparam bit IS_MIX = 0;
  localparam tj_dv_pkg::tj_mix_e MIX = tj_dv_pkg::MIX_A;
  localparam int N_CLUSTERS = 32;
  localparam int N_MEMS = 32;
  function automatic logic [127:0] layout(int cluster);
    logic [127:0] base = 128'h1054_3210_5432_1054_3210_5432_1054_3210;
    int places = cluster % N_MEMS;
    if (places == 0) return base;
    return (base >> (TYPE_W * places)) | (base << (TYPE_W * (N_MEMS - places)));
  endfunction
  function automatic type_entry_t [TYPES-1:0] type_reset();
    type_entry_t [TYPES-1:0] t = '0;
    t[0] = entry(8, 8, 2, 1, 2, 1, 0, 'h15, 2);
    t[1] = entry(8, 16, 2, 2, 4, 2, 0, 'h2a, 3);
    t[2] = entry(8, 32, 2, 3, 1, 2, 0, 'h00, 2);
    t[3] = entry(8, 16, 2, 2, 0, 0, 0, 'h00, 1);  // no spares
    t[4] = entry(8, 24, 2, 3, 4, 0, 1, 'h3f, 2);
    t[5] = entry(8, 33, 2, 1, 3, 2, 0, 'h05, 3);
    return t;
  endfunction
`elsif TB_CONFIG_SEG
  // Every cluster mixes types with row segments and type 5, which has none.
  localparam string CONFIG = "seg";
  localparam bit IS_MIX = 0;
  localparam tj_dv_pkg::tj_mix_e MIX = tj_dv_pkg::MIX_A;
  localparam int N_CLUSTERS = 2;
  localparam int N_MEMS = 4;
  function automatic logic [127:0] layout(int cluster);
    case (cluster)
      0: return 128'h2150;
      default: return 128'h0543;
    endcase
  endfunction
  function automatic type_entry_t [TYPES-1:0] type_reset();
    type_entry_t [TYPES-1:0] t = '0;
    t[0] = entry(8, 16, 3, 1, 4, 2, 0, 'h00, 10, 1);  // two physical spare rows
    t[1] = entry(9, 24, 4, 2, 4, 1, 0, 'h0b, 12, 2);  // one physical spare row
    t[2] = entry(9, 32, 3, 3, 4, 2, 1, 'h15, 15, 1);
    t[3] = entry(8, 8, 4, 1, 4, 2, 1, 'h06, 8, 2);
    t[4] = entry(8, 40, 3, 2, 2, 0, 0, 'h1a, 12, 1);
    t[5] = entry(8, 16, 2, 2, 2, 1, 0, 'h05, 10);
    return t;
  endfunction
`elsif TB_CONFIG_WIDE
  localparam string CONFIG = "wide";
  localparam bit IS_MIX = 0;
  localparam tj_dv_pkg::tj_mix_e MIX = tj_dv_pkg::MIX_A;
  localparam int N_CLUSTERS = 32;
  localparam int N_MEMS = 2;
  function automatic logic [127:0] layout(int cluster);
    case (cluster % 8)
      0: return 128'h00;
      1: return 128'h21;
      2: return 128'h43;
      3: return 128'h11;
      4: return 128'h02;
      5: return 128'h34;
      6: return 128'h22;
      default: return 128'h10;
    endcase
  endfunction
  function automatic type_entry_t [TYPES-1:0] type_reset();
    type_entry_t [TYPES-1:0] t = '0;
    t[0] = entry(8, 16, 2, 1, 2, 1, 0, 'h15, 5);
    t[1] = entry(8, 16, 2, 2, 4, 2, 1, 'h2a, 8);
    t[2] = entry(8, 16, 2, 3, 1, 2, 0, 'h00, 6);
    t[3] = entry(8, 16, 2, 2, 0, 0, 0, 'h00, 3);  // no spares
    t[4] = entry(8, 24, 2, 3, 3, 1, 0, 'h05, 10);
    return t;
  endfunction
`else
  localparam string CONFIG = "small";
  localparam bit IS_MIX = 0;
  localparam tj_dv_pkg::tj_mix_e MIX = tj_dv_pkg::MIX_A;
  localparam int N_CLUSTERS = 2;
  localparam int N_MEMS = 7;
  function automatic logic [127:0] layout(int cluster);
    case (cluster)
      0: return 128'h00_3_1100;
      default: return 128'h6_5555_42;
    endcase
  endfunction
  function automatic type_entry_t [TYPES-1:0] type_reset();
    type_entry_t [TYPES-1:0] t = '0;
    t[0] = entry(8, 8, 2, 1, 2, 1, 0, 'h15, 10);
    t[1] = entry(9, 144, 3, 2, 4, 2, 1, 'h2a, 20);
    t[2] = entry(10, 40, 4, 3, 1, 2, 0, 'h00, 15);
    t[3] = entry(8, 16, 2, 2, 0, 0, 0, 'h00, 5);  // no spares
    t[4] = entry(9, 72, 3, 3, 4, 0, 1, 'h3f, 12);
    t[5] = entry(8, 33, 2, 1, 3, 2, 0, 'h05, 8);
    t[6] = entry(13, 144, 4, 3, 4, 2, 0, 'h1a5, 40);  // march fill target
    return t;
  endfunction
`endif

  localparam type_entry_t [TYPES-1:0] TYPE_RESET = type_reset();

  function automatic int type_of(int cluster, int mem);
    logic [127:0] digits = layout(cluster);
    return int'(digits[mem*TYPE_W+:TYPE_W]);
  endfunction

  function automatic logic [MAP_W-1:0] type_map();
    logic [MAP_W-1:0] map = '0;
    for (int c = 0; c < N_CLUSTERS; c++)
      for (int m = 0; m < N_MEMS; m++) map[(c*MAX_MEMS+m)*TYPE_W+:TYPE_W] = TYPE_W'(type_of(c, m));
    return map;
  endfunction

  localparam logic [MAP_W-1:0] TYPE_MAP = type_map();

endpackage
