// Shared sizes, fields and bus types of the BISR subsystem.
package tj_pkg;

  // SYSTEM SIZES
  localparam int MAX_CLUSTERS = 32;
  localparam int MAX_MEMS = 32;  // memories per cluster
  localparam int CLUSTER_W = 5;
  localparam int MEM_IDX_W = 5;
  localparam int MEM_NUM_W = CLUSTER_W + MEM_IDX_W;  // {cluster, index}
  localparam int LANES = 4;
  localparam int LANE_W = 2;
  localparam int TYPES = 16;
  localparam int TYPE_W = 4;

  // MEMORY GEOMETRY LIMITS
  localparam int ADDR_W = 13;  // up to 8,192 words
  localparam int ROW_W = 11;  // up to 2,048 rows
  localparam int COLSEL_W = 4;  // column mux up to 16
  localparam int DATA_W = 144;
  localparam int BIT_W = 8;  // data bit index
  localparam int TILE_W = 32;
  localparam int MAX_SPARE_ROWS = 4;
  localparam int MAX_SPARE_COLS = 2;
  localparam int SPARES = MAX_SPARE_ROWS + MAX_SPARE_COLS;
  localparam int LAT_W = 2;
  localparam int MIN_ADDR_BITS = 8;
  localparam int MAX_ADDR_BITS = 13;
  localparam int MIN_WIDTH = 8;
  localparam int MAX_LATENCY = 3;

  // REPAIR CHAIN
  localparam int ROW_ENTRY_MAX = 1 + ROW_W;  // enable and row address
  localparam int COL_ENTRY_W = 1 + BIT_W;  // enable and bit index
  localparam int SEG_MAX = MAX_SPARE_ROWS * ROW_ENTRY_MAX + MAX_SPARE_COLS * COL_ENTRY_W;
  localparam int SEG_LEN_W = 7;
  localparam int CHAIN_MAX = MAX_MEMS * SEG_MAX;
  localparam int CHAIN_LEN_W = 12;
  localparam int MARKER_W = 16;
  localparam logic [MARKER_W-1:0] CHAIN_MARKER = 16'hC3A5;

  // POWER
  localparam int WEIGHT_W = 8;
  localparam int POWER_W = 16;

  // MARCH PROGRAM
  localparam int ELEMENTS = 32;
  localparam int ELEM_W = 5;
  localparam int BACKGROUNDS = 8;
  localparam int BG_W = 3;
  localparam int MAX_OPS = 6;
  localparam int PAUSE_W = 24;

  // RESPONSE TIMING
  // A test operation on the command port in cycle t is on the memory port in
  // t+1, and its failing word is on the collar's response port in t+2+latency.
  localparam int CMD_TO_MEM = 1;
  localparam int RESP_FIXED = 2;
  localparam int STATE_LAT = 2;  // read-state command to response port
  localparam int LANE_MUX_LAT = 1;

  // APB
  localparam int APB_ADDR_W = 16;
  localparam int APB_DATA_W = 32;

  // TYPE TABLE ENTRY
  typedef struct packed {
    logic [WEIGHT_W-1:0] weight;
    logic [ROW_W-1:0]    row_key;
    logic                col_high;  // column-select bits above the row bits
    logic [1:0]          spare_cols;
    logic [2:0]          spare_rows;
    logic [LAT_W-1:0]    latency;
    logic [2:0]          col_bits;  // log2 of the column mux
    logic [7:0]          width;
    logic [3:0]          addr_bits;  // log2 of the word count
  } type_entry_t;

  localparam int TYPE_ENTRY_W = $bits(type_entry_t);

  function automatic logic [3:0] row_bits_of(type_entry_t entry);
    return entry.addr_bits - 4'(entry.col_bits);
  endfunction

  function automatic logic [SEG_LEN_W-1:0] seg_len_of(type_entry_t entry);
    logic [SEG_LEN_W-1:0] row_entry;
    row_entry = SEG_LEN_W'(row_bits_of(entry)) + SEG_LEN_W'(1);
    return SEG_LEN_W'(entry.spare_rows) * row_entry + SEG_LEN_W'(entry.spare_cols) * SEG_LEN_W'(COL_ENTRY_W);
  endfunction

  function automatic logic type_entry_valid(type_entry_t entry);
    logic ok;
    ok = entry.addr_bits >= 4'(MIN_ADDR_BITS) && entry.addr_bits <= 4'(MAX_ADDR_BITS);
    ok &= entry.width >= 8'(MIN_WIDTH) && entry.width <= 8'(DATA_W);
    ok &= entry.col_bits >= 3'd2 && entry.col_bits <= 3'd4;
    ok &= entry.latency != 2'd0;
    ok &= entry.spare_rows <= 3'(MAX_SPARE_ROWS);
    ok &= entry.spare_cols <= 2'(MAX_SPARE_COLS);
    return ok;
  endfunction

  // MARCH ELEMENTS
  typedef enum logic [1:0] {
    OP_R0 = 2'd0,  // read, expect background
    OP_R1 = 2'd1,  // read, expect inverse
    OP_W0 = 2'd2,  // write background
    OP_W1 = 2'd3   // write inverse
  } march_op_e;

  typedef struct packed {
    logic                          pause;
    logic [30:20]                  reserved;
    logic [MAX_OPS-1:0][1:0]       ops;  // op 0 in bits 9:8
    logic [2:0]                    op_count;
    logic [BG_W-1:0]               background;
    logic                          fast_col;
    logic                          down;
  } march_elem_t;

  function automatic logic [PAUSE_W-1:0] pause_cycles_of(march_elem_t elem);
    return {elem.reserved[23:20], elem.ops, elem.op_count, elem.background, elem.fast_col, elem.down};
  endfunction

  typedef struct packed {
    logic invert_odd_col;
    logic invert_odd_row;
    logic [TILE_W-1:0] tile;
  } background_t;

  typedef struct packed {
    logic [ELEM_W-1:0] last;
    logic [ELEM_W-1:0] first;
  } section_t;

  typedef enum logic [1:0] {
    SEC_SPARE  = 2'd0,
    SEC_ARRAY  = 2'd1,
    SEC_VERIFY = 2'd2
  } section_e;

  // REPAIR PORT MODES
  typedef enum logic [2:0] {
    RMODE_OFF       = 3'd0,
    RMODE_ROW_MAP   = 3'd1,  // spare row i replaces port row i
    RMODE_COL_MAP   = 3'd2,  // spare column j replaces data bit j
    RMODE_COMMITTED = 3'd3,
    RMODE_ACTIVE    = 3'd4
  } rmode_e;

  // COLLAR MANAGEMENT COMMANDS
  typedef enum logic [2:0] {
    MG_NONE        = 3'd0,
    MG_READ        = 3'd1,  // return repair state on the response bus
    MG_WRITE       = 3'd2,  // write one spare of the active register
    MG_CAPTURE_ALL = 3'd3,  // active to shadow
    MG_CAPTURE_NEW = 3'd4,  // active to shadow, committed spares cleared
    MG_UPDATE      = 3'd5,  // shadow to active, committed flags set
    MG_COMMIT      = 3'd6,  // committed flag set on every enabled spare
    MG_CLEAR_NEW   = 3'd7   // clear every uncommitted spare
  } mg_op_e;

  // REPAIR STATE
  typedef struct packed {
    logic [MAX_SPARE_COLS-1:0]                 col_committed;
    logic [MAX_SPARE_ROWS-1:0]                 row_committed;
    logic [MAX_SPARE_COLS-1:0]                 col_en;
    logic [MAX_SPARE_COLS-1:0][BIT_W-1:0]      col_bit;
    logic [MAX_SPARE_ROWS-1:0]                 row_en;
    logic [MAX_SPARE_ROWS-1:0][ROW_W-1:0]      row_addr;
  } repair_state_t;

  localparam int REPAIR_STATE_W = $bits(repair_state_t);

  // COMMAND BUS
  typedef struct packed {
    // test operation
    logic                                  op_valid;
    logic                                  op_write;
    logic                                  op_compare;
    logic [ADDR_W-1:0]                     op_addr;
    logic [TILE_W-1:0]                     op_tile;
    // group
    logic [LANES-1:0]                      lane_valid;
    logic [LANES-1:0][MEM_IDX_W-1:0]       lane_mem;
    rmode_e                                rmode;
    // management
    mg_op_e                                mg_op;
    logic                                  mg_all;
    logic [MEM_IDX_W-1:0]                  mg_mem;
    logic                                  mg_col;
    logic [1:0]                            mg_spare;
    logic                                  mg_en;
    logic [ROW_W-1:0]                      mg_addr;
  } cmd_t;

  localparam int CMD_W = $bits(cmd_t);

  // RESPONSE BUS
  typedef struct packed {
    logic              fail;
    logic              state;  // vec holds repair_state_t
    logic [ADDR_W-1:0] addr;
    logic [DATA_W-1:0] vec;
  } resp_t;

  localparam int RESP_W = $bits(resp_t);

  // CHAIN ACCESS COMMANDS
  typedef enum logic [2:0] {
    CHAIN_OPEN_ALL = 3'd0,  // capture whole active state, shift the marker in
    CHAIN_OPEN_NEW = 3'd1,  // capture new spares only, shift the marker in
    CHAIN_OPEN     = 3'd2,  // no capture, shift the marker in
    CHAIN_SHIFT    = 3'd3,  // shift up to 32 data bits
    CHAIN_UPDATE   = 3'd4,  // check the marker, then update every collar
    CHAIN_CLOSE    = 3'd5   // abandon without update
  } chain_cmd_e;

  // RUN CONTROL
  typedef struct packed {
    logic diag;
    logic verify;
    logic repair;
    logic array;
    logic spare;
  } phase_sel_t;

  typedef enum logic [2:0] {
    VERDICT_NOT_TESTED   = 3'd0,
    VERDICT_PASS         = 3'd1,
    VERDICT_REPAIRED     = 3'd2,
    VERDICT_UNREPAIRABLE = 3'd3,
    VERDICT_VERIFY_FAIL  = 3'd4,
    VERDICT_SKIPPED      = 3'd5,
    VERDICT_ABORTED      = 3'd6,
    VERDICT_REPAIRABLE   = 3'd7   // analysis only, soft repair not selected
  } verdict_e;

  // per-memory result as kept by the cluster and read over APB
  typedef struct packed {
    logic [MAX_SPARE_COLS-1:0] bad_cols;
    logic [MAX_SPARE_ROWS-1:0] bad_rows;
    logic [MAX_SPARE_COLS-1:0] new_cols;
    logic [MAX_SPARE_ROWS-1:0] new_rows;
    logic [2:0]                retries;
    verdict_e                  verdict;
  } mem_result_t;

  localparam int RESULT_W = $bits(mem_result_t);

  // error codes in ERR_STATUS
  typedef enum logic [3:0] {
    ERR_NONE       = 4'd0,
    ERR_BUSY       = 4'd1,  // command while a run, boot or fuse operation is busy
    ERR_CONFIG     = 4'd2,  // invalid type entry or march program at run start
    ERR_CHAIN      = 4'd3,  // chain integrity failure
    ERR_FUSE_FULL  = 4'd4,
    ERR_FUSE_BIT   = 4'd5,
    ERR_FUSE_CRC   = 4'd6,
    ERR_NOT_BUILT  = 4'd7
  } error_e;

endpackage
