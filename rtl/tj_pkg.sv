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
  localparam int MAX_ROW_SEG_BITS = 2;  // up to four row segments per spare row
  localparam int SPARES = MAX_SPARE_ROWS + MAX_SPARE_COLS;
  localparam int LAT_W = 2;
  localparam int MIN_ADDR_BITS = 8;
  localparam int MAX_ADDR_BITS = 13;
  localparam int MIN_WIDTH = 8;
  localparam int MAX_LATENCY = 3;

  // REPAIR CHAIN
  localparam int ROW_ENTRY_MAX = 1 + ROW_W;  // enable and the widest line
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

  // register write under byte strobes
  function automatic logic [APB_DATA_W-1:0] merge_bytes(logic [APB_DATA_W-1:0] old_value,
                                                        logic [APB_DATA_W-1:0] new_value, logic [3:0] strobe);
    logic [APB_DATA_W-1:0] merged;
    for (int b = 0; b < 4; b++) begin
      merged[8*b+:8] = strobe[b] ? new_value[8*b+:8] : old_value[8*b+:8];
    end
    return merged;
  endfunction

  // TYPE TABLE ENTRY
  typedef struct packed {
    logic [1:0]          row_seg_bits;  // log2 of the row segments of a spare row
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

  // DEFAULT TYPES
  // cluster 0: types 0, 0, 2, 2; cluster 1: type 1
  localparam logic [MAX_CLUSTERS*MAX_MEMS*TYPE_W-1:0] DEFAULT_TYPE_MAP = {
    {(MAX_CLUSTERS * MAX_MEMS * TYPE_W - 144) {1'b0}}, 16'h1111, 112'h0, 16'h2200
  };

  localparam type_entry_t [TYPES-1:0] DEFAULT_TYPE_RESET = '{
      0: '{
          row_seg_bits: 2'd0,
          weight: 8'd10,
          row_key: 11'h000,
          col_high: 1'b0,
          spare_cols: 2'd1,
          spare_rows: 3'd2,
          latency: 2'd1,
          col_bits: 3'd2,
          width: 8'd32,
          addr_bits: 4'd8
      },
      1: '{
          row_seg_bits: 2'd0,
          weight: 8'd8,
          row_key: 11'h015,
          col_high: 1'b0,
          spare_cols: 2'd2,
          spare_rows: 3'd4,
          latency: 2'd2,
          col_bits: 3'd3,
          width: 8'd16,
          addr_bits: 4'd10
      },
      2: '{
          row_seg_bits: 2'd0,
          weight: 8'd12,
          row_key: 11'h005,
          col_high: 1'b1,
          spare_cols: 2'd0,
          spare_rows: 3'd1,
          latency: 2'd3,
          col_bits: 3'd2,
          width: 8'd72,
          addr_bits: 4'd9
      },
      default: '0
  };

  function automatic logic [3:0] row_bits_of(type_entry_t entry);
    return entry.addr_bits - 4'(entry.col_bits);
  endfunction

  // A line is a port row followed by its row segment bits, at most ROW_W bits
  // for a legal entry.
  function automatic logic [3:0] line_bits_of(type_entry_t entry);
    return row_bits_of(entry) + 4'(entry.row_seg_bits);
  endfunction

  // Chain entry of one spare row element: enable and line
  function automatic logic [3:0] row_entry_w_of(type_entry_t entry);
    return line_bits_of(entry) + 4'd1;
  endfunction

  // A memory with no spares keeps a one-bit pad segment, so every collar's
  // chain output is a flop.
  function automatic logic [SEG_LEN_W-1:0] seg_len_of(type_entry_t entry);
    logic [SEG_LEN_W-1:0] length;
    length = SEG_LEN_W'(entry.spare_rows) * SEG_LEN_W'(row_entry_w_of(entry)) +
        SEG_LEN_W'(entry.spare_cols) * SEG_LEN_W'(COL_ENTRY_W);
    return length == '0 ? SEG_LEN_W'(1) : length;
  endfunction

  // Width-generic helpers, called as tj_pkg::vec_ops#(N)::name(...)
  virtual class vec_ops #(
      parameter int N = MAX_MEMS
  );
    // Lowest set bit isolated and then encoded, with no priority chain
    static function automatic logic [MEM_IDX_W-1:0] first_set(logic [N-1:0] vec);
      logic [N-1:0] lowest;
      logic [MEM_IDX_W-1:0] index;
      lowest = vec & (~vec + 1'b1);
      index  = '0;
      for (int m = 0; m < N; m++) begin
        index = index | (lowest[m] ? MEM_IDX_W'(m) : '0);
      end
      return index;
    endfunction
  endclass

  function automatic logic type_entry_valid(type_entry_t entry);
    logic ok;
    ok = entry.addr_bits >= 4'(MIN_ADDR_BITS) && entry.addr_bits <= 4'(MAX_ADDR_BITS);
    ok &= entry.width >= 8'(MIN_WIDTH) && entry.width <= 8'(DATA_W);
    ok &= entry.col_bits >= 3'd2 && entry.col_bits <= 3'd4;
    ok &= entry.latency != 2'd0;
    ok &= entry.spare_rows <= 3'(MAX_SPARE_ROWS);
    ok &= entry.spare_cols <= 2'(MAX_SPARE_COLS);

    // every row segment at least four column positions, whole spare rows only
    ok &= entry.row_seg_bits <= 2'(MAX_ROW_SEG_BITS);
    ok &= entry.row_seg_bits == 2'd0 || 3'(entry.row_seg_bits) <= entry.col_bits - 3'd2;
    ok &= (entry.spare_rows & ~(3'd7 << entry.row_seg_bits)) == 3'd0;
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
    RMODE_ROW_MAP   = 3'd1,  // spare row element i takes line i
    RMODE_COL_MAP   = 3'd2,  // spare column j replaces data bit j
    RMODE_COMMITTED = 3'd3,
    RMODE_ACTIVE    = 3'd4
  } rmode_e;

  // COLLAR MANAGEMENT COMMANDS
  typedef enum logic [3:0] {
    MG_NONE         = 4'd0,
    MG_READ         = 4'd1,  // return repair state on the response bus
    MG_WRITE        = 4'd2,  // write one spare of the active register
    MG_CAPTURE_ALL  = 4'd3,  // active to shadow
    MG_CAPTURE_NEW  = 4'd4,  // active to shadow, committed spares cleared
    MG_UPDATE       = 4'd5,  // shadow to active, committed flags set
    MG_COMMIT       = 4'd6,  // committed flag set on every enabled spare
    MG_CLEAR_NEW    = 4'd7,  // clear every uncommitted spare
    MG_CLEAR_SHADOW = 4'd8   // shadow cleared, pad bit included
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
    ERR_NOT_BUILT  = 4'd7,
    ERR_LINK       = 4'd8   // request to a cluster whose link is not ready, or a link fault
  } error_e;

  // HUB-CLUSTER LINK
  // One beat per cycle and direction, no backpressure. A message is one or
  // more beats in consecutive cycles. Its first beat has first = 1 and the
  // opcode in data[38:34]. Payload bits [33:0] ride in the first beat and
  // payload bits [34+39(k-1) +: 39] in beat k.
  localparam int LINK_W = 40;
  localparam int LINK_DATA_W = LINK_W - 1;
  localparam int LINK_OP_W = 5;
  localparam int LINK_HEAD_W = LINK_DATA_W - LINK_OP_W;  // payload bits in the first beat
  localparam int LINK_BODY_W = LINK_DATA_W;  // payload bits in every later beat
  localparam int LINK_MAX_BEATS = 5;
  localparam int LINK_PAYLOAD_W = LINK_HEAD_W + (LINK_MAX_BEATS - 1) * LINK_BODY_W;
  localparam int LINK_STAGES_MAX = 4;
  localparam int EPOCH_W = 8;

  // hub link port timing, in clk cycles
  localparam int LINK_DRAIN = 32;  // after reset, upstream beats dropped before the first SYNC
  localparam int LINK_RETRY = 64;  // SYNC repeated with a new epoch when no READY came back
  localparam int LINK_HELLO = 16;  // period of HELLO from a cluster waiting for SYNC
  localparam int LINK_ANSWER = 20;  // most cycles from a DN_SYNC at a cluster's port to its UP_READY
  localparam int LINK_ABORT_MAX = 128;  // most cycles from a DN_ABORT at a cluster's port to the group's UP_DONE
  localparam int LINK_WAIT_MAX = 4400;  // longest wait of a live cluster's answer, an OPEN_ALL of 2,112 bits
  localparam int LINK_TIMEOUT = 8192;  // an answer owed this long takes the link down

  typedef struct packed {
    logic                   first;
    logic [LINK_DATA_W-1:0] data;
  } link_beat_t;

  typedef enum logic [LINK_OP_W-1:0] {
    DN_SYNC     = 5'd1,   // 1 beat
    DN_ELEM     = 5'd2,   // 2 beats, program element
    DN_BG       = 5'd3,   // 2 beats, background
    DN_SECTIONS = 5'd4,   // 1 beat, three section ranges
    DN_LAUNCH   = 5'd5,   // 2 beats
    DN_ABORT    = 5'd6,   // 1 beat
    DN_CLEAR    = 5'd7,   // 1 beat, every result to NOT_TESTED
    DN_MARK     = 5'd8,   // 1 beat, verdict without a group
    DN_RESULT   = 5'd9,   // 1 beat, result read request
    DN_CHAIN    = 5'd10,  // 1 beat, chain command
    DN_RELEASE  = 5'd11   // 1 beat, repair-done to the collars
  } down_op_e;

  typedef enum logic [LINK_OP_W-1:0] {
    UP_HELLO  = 5'd17,  // 1 beat, out of reset and waiting for SYNC
    UP_READY  = 5'd18,  // 1 beat, answer to SYNC
    UP_DONE   = 5'd19,  // 1 beat, group completion
    UP_RESULT = 5'd20,  // 1 beat, answer to DN_RESULT
    UP_CHAIN  = 5'd21,  // 1 beat, answer to DN_CHAIN
    UP_DIAG   = 5'd22,  // 5 beats, one failing word
    UP_FAULT  = 5'd23   // 1 beat, unexpected or malformed downstream message
  } up_op_e;

  // Chain commands on the link. The cluster answers every one with UP_CHAIN.
  typedef enum logic [2:0] {
    LCH_OPEN_ALL = 3'd0,  // clear, length check, MG_CAPTURE_ALL, count shifts from zero
    LCH_OPEN_NEW = 3'd1,  // clear, length check, MG_CAPTURE_NEW, count shifts from zero
    LCH_OPEN     = 3'd2,  // clear, length check, no capture, count shifts from zero
    LCH_UPDATE   = 3'd3,  // check the out-stream, MG_UPDATE if it passes, close
    LCH_CLOSE    = 3'd4,  // close without update
    LCH_COMMIT   = 3'd5,  // MG_COMMIT to every collar
    LCH_OPEN_PACED = 3'd6  // clear, no capture, shifts must come exactly two cycles apart
  } link_chain_e;

  // downstream payloads
  typedef struct packed {
    logic [EPOCH_W-1:0] epoch;
  } dn_sync_t;

  typedef struct packed {
    march_elem_t       elem;
    logic [ELEM_W-1:0] index;
  } dn_elem_t;

  typedef struct packed {
    background_t     bg;
    logic [BG_W-1:0] index;
  } dn_bg_t;

  typedef struct packed {
    section_t [2:0] section;  // indexed by section_e
  } dn_sections_t;

  typedef struct packed {
    type_entry_t                     entry;
    phase_sel_t                      phases;
    logic [LANES-1:0][MEM_IDX_W-1:0] lane_mem;
    logic [LANES-1:0]                lane_valid;
  } dn_launch_t;

  typedef struct packed {
    verdict_e          verdict;
    logic [MEM_IDX_W-1:0] mem;
  } dn_mark_t;

  typedef struct packed {
    logic [MEM_IDX_W-1:0] mem;
  } dn_result_t;

  typedef struct packed {
    logic [CHAIN_LEN_W-1:0] length;  // data bits behind the marker, for the OPEN commands
    link_chain_e            cmd;
  } dn_chain_t;

  // upstream payloads
  typedef struct packed {
    logic [EPOCH_W-1:0] epoch;
  } up_ready_t;

  typedef struct packed {
    verdict_e [LANES-1:0] verdict;
  } up_done_t;

  typedef struct packed {
    mem_result_t          result;
    logic [MEM_IDX_W-1:0] mem;
  } up_result_t;

  typedef struct packed {
    logic        marker_ok;  // result of the UPDATE check, or of the length check of a capturing OPEN
    logic        refused;  // command not taken (no chain open, or a group running)
    link_chain_e cmd;
  } up_chain_t;

  typedef struct packed {
    logic [DATA_W-1:0]    vec;
    logic [ADDR_W-1:0]    addr;
    section_e             phase;
    logic [MEM_IDX_W-1:0] mem;
  } up_diag_t;

  typedef struct packed {
    logic [2:0]           reason;  // see link_fault_e
    logic [LINK_OP_W-1:0] op;
  } up_fault_t;

  typedef enum logic [2:0] {
    FAULT_OPCODE    = 3'd1,  // opcode not defined in this direction
    FAULT_SHORT     = 3'd2,  // message cut off by a new first beat
    FAULT_ORPHAN    = 3'd3,  // later beat with no message open
    FAULT_UNEXPECTED = 3'd4  // message the cluster's state does not take
  } link_fault_e;

  // status of one cluster, kept by its hub link port
  typedef struct packed {
    logic [1:0] zero;
    logic [5:0] finished;  // memories with a verdict since the last clear
    logic       any_other;  // a memory SKIPPED or ABORTED
    logic       any_verify_fail;
    logic       any_unrepairable;
    logic       any_repaired;
    logic       chain_error;  // last UPDATE did not find its marker
    logic       fault;  // unexpected message or lost link since reset
    logic       running;  // a group is launched and not done
    logic       ready;  // link up
  } net_status_t;

  localparam int NET_STATUS_W = $bits(net_status_t);

  localparam int DN_LAUNCH_W = $bits(dn_launch_t);
  localparam int UP_DIAG_W = $bits(up_diag_t);

  function automatic int link_beats(int payload_bits);
    return payload_bits <= LINK_HEAD_W ? 1 : 1 + (payload_bits - LINK_HEAD_W + LINK_BODY_W - 1) / LINK_BODY_W;
  endfunction

endpackage
