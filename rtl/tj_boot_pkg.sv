// Fuse pass layout and staging sizes of the power-on loader.
package tj_boot_pkg;
  import tj_pkg::*;

  // FUSE STORE
  localparam int FUSE_BITS = 4096;
  localparam int FUSE_WORD_W = 32;
  localparam int FUSE_WORDS = FUSE_BITS / FUSE_WORD_W;
  localparam int FUSE_WORD_AW = 7;
  localparam int FUSE_BYTES = FUSE_BITS / 8;
  localparam int BYTE_AW = 10;  // byte address, FUSE_BYTES included
  localparam int WORD_BYTES = FUSE_WORD_W / 8;

  // PASS LAYOUT
  // Header, record and CRC sizes are whole bytes, so every pass field starts on
  // a byte boundary and the loader works a byte at a time.
  localparam int PASSES = 4;
  localparam int PASS_CNT_W = 3;
  localparam int COUNT_W = 10;
  localparam int HEADER_BYTES = 4;
  localparam int RECORD_BYTES = 3;
  localparam int CRC_BYTES = 2;
  localparam int RECORD_W = 8 * RECORD_BYTES;
  localparam int REC_BYTES_W = 12;  // record bytes of one pass, up to 3 x 1,023
  localparam logic [15:0] CRC_INIT = 16'hFFFF;
  localparam logic [15:0] CRC_POLY = 16'h1021;

  typedef struct packed {
    logic [ROW_W-1:0]     addr;     // line, or bit index in [7:0]
    logic [1:0]           spare;
    logic                 col;
    logic [CLUSTER_W-1:0] cluster;
    logic [MEM_IDX_W-1:0] mem;
  } fuse_record_t;

  localparam int SEG_POS_W = SEG_LEN_W;

  // STAGING
  localparam int WINDOW_BYTES = 8;  // per stream, a partial record and one word
  localparam int WINDOW_CNT_W = 4;
  localparam int STORE_DEPTH = 80;  // merged records waiting for their cluster
  localparam int STORE_AW = 7;
  localparam int STORE_CNT_W = 7;
  // The load starts with room left for the records that arrive during the
  // marker, at one fuse word every five cycles, so the reads do not stall.
  localparam int START_ROOM = 9;
  localparam int ARMED = 2;  // records waiting in each cluster
  localparam int DISPATCH = 4;  // records moved from the store per cycle
  localparam int DISPATCH_W = 3;
  localparam int SLOT_W = 6;  // slot index, MAX_MEMS included
  localparam int OFFSET_W = CHAIN_LEN_W;  // bit offset in a cluster's data stream
  localparam int KEY_W = OFFSET_W + CLUSTER_W;

  // FIELDS
  // Rows 0 to 3 and columns 4 and 5, so the number follows the chain order.
  localparam int FIELD_W = 3;
  localparam logic [FIELD_W-1:0] FIELD_COL = 3'd4;
  localparam logic [FIELD_W-1:0] FIELD_PAD = 3'd7;
  localparam int FIELD_BIT_W = 4;

  typedef struct packed {
    logic [CLUSTER_W-1:0] cluster;
    logic [MEM_IDX_W-1:0] mem;
    logic                 col;
    logic [1:0]           spare;
  } spare_name_t;

  typedef struct packed {
    logic [MEM_IDX_W-1:0] mem;
    logic [FIELD_W-1:0]   field;
    logic [ROW_W-1:0]     value;  // line, or bit index in [7:0]
  } armed_t;

  typedef struct packed {
    logic [SEG_POS_W-1:0] col_base;   // position of column field 0
    logic [4:0]           row_entry;  // enable and line bits
    logic [2:0]           rows;
    logic [1:0]           cols;
  } geometry_t;

  function automatic logic [FIELD_W-1:0] field_of(logic col, logic [1:0] spare);
    return col ? FIELD_COL | FIELD_W'(spare[0]) : FIELD_W'(spare);
  endfunction

  // CRC-16/CCITT over one byte, bit 0 first
  function automatic logic [15:0] crc_byte(logic [15:0] crc, logic [7:0] data);
    logic [15:0] next;
    next = crc;
    for (int i = 0; i < 8; i++) begin
      next = {next[14:0], 1'b0} ^ ((next[15] ^ data[i]) ? CRC_POLY : 16'h0000);
    end
    return next;
  endfunction

  function automatic logic [COUNT_W-1:0] majority_count(logic [3*COUNT_W-1:0] copies);
    logic [COUNT_W-1:0] a;
    logic [COUNT_W-1:0] b;
    logic [COUNT_W-1:0] c;
    a = copies[COUNT_W-1:0];
    b = copies[2*COUNT_W-1:COUNT_W];
    c = copies[3*COUNT_W-1:2*COUNT_W];
    return (a & b) | (a & c) | (b & c);
  endfunction

  function automatic logic [REC_BYTES_W-1:0] record_bytes_of(logic [COUNT_W-1:0] count);
    return REC_BYTES_W'(count) + (REC_BYTES_W'(count) << 1);
  endfunction

endpackage
