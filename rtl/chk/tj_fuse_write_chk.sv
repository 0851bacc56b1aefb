// Bound assertions of the fuse bit writer: every pulse lands on a 1 bit of the intended pass.
module tj_fuse_write_chk
  import tj_fuse_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    start_i,
    input logic [ FUSE_ADDR_W-1:0] start_addr_i,
    input logic [     COUNT_W-1:0] count_i,
    input logic                    idle,
    input logic                    record_wait,   // waiting for the next record
    input logic                    end_wait,      // every record taken, waiting for the read-out to end
    input logic [    RECORD_W-1:0] rec_i,
    input logic                    rec_valid_i,
    input logic                    rec_end_i,
    input logic                    chain_ok_i,
    input logic                    pgm_req_o,
    input logic [FUSE_BADDR_W-1:0] pgm_addr_o,
    input logic                    rd_req_o
);

  localparam int LEN_W = 6;

  // The intended pass is rebuilt here from the writer's inputs: the header from
  // the count, each record as it is taken, and the CRC over both.
  function automatic logic [CRC_W-1:0] crc_over(logic [CRC_W-1:0] crc, logic [HEADER_W-1:0] data, int length);
    logic [CRC_W-1:0] result;
    result = crc;
    for (int i = 0; i < HEADER_W; i++) begin
      if (i < length) begin
        result = crc_step(result, data[i]);
      end
    end
    return result;
  endfunction

  logic [   HEADER_W-1:0] item_q;
  logic [FUSE_ADDR_W-1:0] item_base_q;
  logic [      LEN_W-1:0] item_len_q;
  logic [FUSE_ADDR_W-1:0] next_base_q;
  logic [      CRC_W-1:0] crc_q;
  logic                   changed_q;  // the read-out gave another record count

  logic [   HEADER_W-1:0] header;
  logic [FUSE_ADDR_W-1:0] offset;
  logic                   take_record;
  logic                   take_crc;

  assign header = {2'b00, count_i, count_i, count_i};
  assign offset = FUSE_ADDR_W'(pgm_addr_o) - item_base_q;
  assign take_record = record_wait && (rec_valid_i || rec_end_i);
  assign take_crc = end_wait && !rec_valid_i && rec_end_i;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      item_q      <= '0;
      item_base_q <= '0;
      item_len_q  <= '0;
      next_base_q <= '0;
      crc_q       <= CRC_INIT;
      changed_q   <= 1'b0;
    end else begin
      if (start_i && idle) begin
        item_q      <= header;
        item_base_q <= start_addr_i;
        item_len_q  <= LEN_W'(HEADER_W);
        next_base_q <= start_addr_i + FUSE_ADDR_W'(HEADER_W);
        crc_q       <= crc_over(CRC_INIT, header, HEADER_W);
        changed_q   <= 1'b0;
      end
      if (take_record) begin
        item_q      <= rec_valid_i ? HEADER_W'(rec_i) : '0;
        item_base_q <= next_base_q;
        item_len_q  <= LEN_W'(RECORD_W);
        next_base_q <= next_base_q + FUSE_ADDR_W'(RECORD_W);
        crc_q       <= crc_over(crc_q, rec_valid_i ? HEADER_W'(rec_i) : '0, RECORD_W);
        if (!rec_valid_i) begin
          changed_q <= 1'b1;
        end
      end
      if (end_wait && rec_valid_i) begin
        changed_q <= 1'b1;
      end
      if (take_crc) begin
        item_q      <= {(HEADER_W - CRC_W)'(0), chain_ok_i && !changed_q ? crc_q : ~crc_q};
        item_base_q <= next_base_q;
        item_len_q  <= LEN_W'(CRC_W);
      end
    end
  end

  a_pulse_on_one :
  assert property (@(posedge clk) disable iff (!rst_n) pgm_req_o |-> offset < FUSE_ADDR_W'(item_len_q) &&
                   item_q[offset[4:0]])
  else $error("tj_fuse_write_chk: pulse on bit %0d, which the pass holds as 0", pgm_addr_o);

  a_read_or_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) !(pgm_req_o && rd_req_o))
  else $error("tj_fuse_write_chk: read and pulse requested together");

endmodule

bind tj_fuse_write tj_fuse_write_chk u_fuse_write_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .start_i     (start_i),
    .start_addr_i(start_addr_i),
    .count_i     (count_i),
    .idle        (state_q == W_IDLE),
    .record_wait (state_q == W_RECORD),
    .end_wait    (state_q == W_END),
    .rec_i       (rec_i),
    .rec_valid_i (rec_valid_i),
    .rec_end_i   (rec_end_i),
    .chain_ok_i  (chain_ok_i),
    .pgm_req_o   (pgm_req_o),
    .pgm_addr_o  (pgm_addr_o),
    .rd_req_o    (rd_req_o)
);
