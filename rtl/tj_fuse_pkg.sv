// Sizes and fields of the fuse store and its pass format.
package tj_fuse_pkg;
  import tj_pkg::*;

  // ARRAY
  localparam int FUSE_BITS = 4096;
  localparam int FUSE_ADDR_W = 13;  // bit address, 4,096 included
  localparam int FUSE_WORD_W = 32;
  localparam int FUSE_WADDR_W = 7;
  localparam int FUSE_BADDR_W = 12;  // pin address of one bit
  localparam int FUSE_READ_LATENCY = 4;
  localparam int MAX_PASSES = 4;
  localparam int PASS_CNT_W = 3;

  // PASS FORMAT
  localparam int HEADER_W = 32;
  localparam int RECORD_W = 24;
  localparam int CRC_W = 16;
  localparam int COUNT_W = 10;  // one copy of the record count
  localparam int PASS_FIXED_W = HEADER_W + CRC_W;
  localparam logic [CRC_W-1:0] CRC_POLY = 16'h1021;
  localparam logic [CRC_W-1:0] CRC_INIT = 16'hFFFF;

  // PROGRAMMING
  localparam int PULSE_W = 16;
  localparam int PULSE_RESET = 100;
  localparam int REC_TOTAL_W = 13;  // records a count pass can find, 6,144 at most
  localparam int ERR_COUNT_W = 16;

  typedef struct packed {
    logic [ROW_W-1:0]     addr;     // line, or the bit index in the low byte
    logic [1:0]           spare;
    logic                 col;
    logic [CLUSTER_W-1:0] cluster;
    logic [MEM_IDX_W-1:0] mem;
  } fuse_record_t;

  function automatic logic [CRC_W-1:0] crc_step(logic [CRC_W-1:0] crc, logic data);
    return {crc[CRC_W-2:0], 1'b0} ^ (crc[CRC_W-1] ^ data ? CRC_POLY : '0);
  endfunction

  // Bitwise majority of the three count copies.
  function automatic logic [COUNT_W-1:0] header_count(logic [3*COUNT_W-1:0] copies);
    logic [COUNT_W-1:0] first;
    logic [COUNT_W-1:0] second;
    logic [COUNT_W-1:0] third;
    first  = copies[0+:COUNT_W];
    second = copies[COUNT_W+:COUNT_W];
    third  = copies[2*COUNT_W+:COUNT_W];
    return (first & second) | (first & third) | (second & third);
  endfunction

endpackage
