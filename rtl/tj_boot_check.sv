// Walk of the fuse passes with the CRC check of every pass.
module tj_boot_check
  import tj_pkg::*;
  import tj_boot_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 start_i,
    // fuse reads
    output logic                                 rd_req_o,
    output logic [FUSE_WORD_AW-1:0]              rd_addr_o,
    input  logic                                 rd_busy_i,
    input  logic                                 rd_ack_i,
    input  logic [ FUSE_WORD_W-1:0]              rd_data_i,
    // passes found
    output logic                                 done_o,
    output logic [      PASSES-1:0]              pass_valid_o,
    output logic [      PASSES-1:0][BYTE_AW-1:0] pass_start_o,  // byte address of the header
    output logic [      PASSES-1:0][COUNT_W-1:0] pass_count_o,
    output logic [  PASS_CNT_W-1:0]              found_o,
    output logic [  PASS_CNT_W-1:0]              bad_o,
    output logic                                 bad_pulse_o
);

  localparam int END_W = BYTE_AW + 3;

  typedef enum logic [2:0] {
    CK_IDLE,
    CK_HEADER,
    CK_COUNT,
    CK_FIT,
    CK_RECORDS,
    CK_CRC,
    CK_END
  } check_state_e;

  check_state_e state_q;

  // BYTE WINDOW
  logic [2*FUSE_WORD_W-1:0] window_q;
  logic [WINDOW_CNT_W-1:0] count_q;  // bytes held
  logic [FUSE_WORD_AW:0] word_q;  // next word to read
  logic pending_q;
  logic walking;
  logic take;
  logic [7:0] data;
  logic [WINDOW_CNT_W-1:0] kept;
  logic [2*FUSE_WORD_W-1:0] arriving;

  assign walking = state_q inside {CK_HEADER, CK_COUNT, CK_FIT, CK_RECORDS, CK_CRC};
  assign rd_req_o = walking && !pending_q && !rd_busy_i && int'(word_q) < FUSE_WORDS
      && count_q <= WINDOW_CNT_W'(WORD_BYTES);
  assign rd_addr_o = word_q[FUSE_WORD_AW-1:0];
  assign take = count_q != '0 && state_q inside {CK_HEADER, CK_RECORDS, CK_CRC};
  assign data = window_q[7:0];
  assign kept = count_q - WINDOW_CNT_W'(take);
  assign arriving = (2 * FUSE_WORD_W)'(rd_data_i) << (8 * kept);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window_q  <= '0;
      count_q   <= '0;
      word_q    <= '0;
      pending_q <= 1'b0;
    end else begin
      if (rd_req_o) begin
        pending_q <= 1'b1;
        word_q <= word_q + 1'b1;
      end else if (rd_ack_i) begin
        pending_q <= 1'b0;
      end

      if (start_i) begin
        window_q <= '0;
        count_q  <= '0;
        word_q   <= '0;
      end else if (rd_ack_i && pending_q) begin
        window_q <= (take ? window_q >> 8 : window_q) | arriving;
        count_q  <= kept + WINDOW_CNT_W'(WORD_BYTES);
      end else if (take) begin
        window_q <= window_q >> 8;
        count_q  <= kept;
      end
    end
  end

  // PASS WALK
  logic [31:0] header_q;
  logic [1:0] field_q;  // byte of the header or CRC
  logic [15:0] crc_q;
  logic [7:0] crc_low_q;
  logic [REC_BYTES_W-1:0] left_q;  // record bytes still to come
  logic [BYTE_AW-1:0] pos_q;  // address of the byte in data
  logic [BYTE_AW-1:0] start_q;
  logic [PASS_CNT_W-1:0] found_q;
  logic [PASS_CNT_W-1:0] bad_q;
  logic bad_pulse_q;
  logic [PASSES-1:0] pass_valid_q;
  logic [PASSES-1:0][BYTE_AW-1:0] pass_start_q;
  logic [PASSES-1:0][COUNT_W-1:0] pass_count_q;

  logic [COUNT_W-1:0] rec_count_q;  // record count by majority
  logic [REC_BYTES_W-1:0] rec_bytes_q;
  logic [END_W-1:0] pass_end;
  logic pass_fits;
  logic crc_good;
  logic [BYTE_AW-1:0] next_start;
  logic last_pass;
  logic [1:0] slot;

  assign pass_end = END_W'(start_q) + END_W'(HEADER_BYTES + CRC_BYTES) + END_W'(rec_bytes_q);
  assign pass_fits = pass_end <= END_W'(FUSE_BYTES);
  assign crc_good = {data, crc_low_q} == crc_q;
  assign next_start = pos_q + 1'b1;
  assign last_pass = found_q == PASS_CNT_W'(PASSES - 1)
      || (END_W)'(next_start) + END_W'(HEADER_BYTES) > END_W'(FUSE_BYTES);
  assign slot = found_q[1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= CK_IDLE;
      header_q <= '0;
      field_q <= '0;
      crc_q <= CRC_INIT;
      crc_low_q <= '0;
      rec_count_q <= '0;
      rec_bytes_q <= '0;
      left_q <= '0;
      pos_q <= '0;
      start_q <= '0;
      found_q <= '0;
      bad_q <= '0;
      bad_pulse_q <= 1'b0;
      pass_valid_q <= '0;
      pass_start_q <= '0;
      pass_count_q <= '0;
    end else begin
      bad_pulse_q <= 1'b0;
      if (take) begin
        pos_q <= pos_q + 1'b1;
      end

      case (state_q)
        CK_IDLE: begin
          if (start_i) begin
            header_q <= '0;
            field_q <= '0;
            crc_q <= CRC_INIT;
            pos_q <= '0;
            start_q <= '0;
            found_q <= '0;
            bad_q <= '0;
            pass_valid_q <= '0;
            pass_start_q <= '0;
            pass_count_q <= '0;
            state_q <= CK_HEADER;
          end
        end

        CK_HEADER: begin
          if (take) begin
            header_q <= {data, header_q[31:8]};
            crc_q <= crc_byte(crc_q, data);
            field_q <= field_q + 1'b1;
            if (field_q == 2'(HEADER_BYTES - 1)) begin
              state_q <= CK_COUNT;
            end
          end
        end

        // An all-zero header ends the list.
        CK_COUNT: begin
          rec_count_q <= majority_count(header_q[3*COUNT_W-1:0]);
          rec_bytes_q <= record_bytes_of(majority_count(header_q[3*COUNT_W-1:0]));
          state_q <= header_q == '0 ? CK_END : CK_FIT;
        end

        // A count that runs past the array leaves nothing to walk behind it,
        // so the walk ends there too.
        CK_FIT: begin
          if (!pass_fits) begin
            pass_start_q[slot] <= start_q;
            pass_count_q[slot] <= rec_count_q;
            found_q <= found_q + 1'b1;
            bad_q <= bad_q + 1'b1;
            bad_pulse_q <= 1'b1;
            state_q <= CK_END;
          end else begin
            left_q  <= rec_bytes_q;
            field_q <= '0;
            state_q <= rec_count_q == '0 ? CK_CRC : CK_RECORDS;
          end
        end

        CK_RECORDS: begin
          if (take) begin
            crc_q  <= crc_byte(crc_q, data);
            left_q <= left_q - 1'b1;
            if (left_q == REC_BYTES_W'(1)) begin
              state_q <= CK_CRC;
            end
          end
        end

        CK_CRC: begin
          if (take) begin
            field_q <= field_q + 1'b1;
            if (field_q == '0) begin
              crc_low_q <= data;
            end else begin
              pass_valid_q[slot] <= crc_good;
              pass_start_q[slot] <= start_q;
              pass_count_q[slot] <= rec_count_q;
              found_q <= found_q + 1'b1;
              if (!crc_good) begin
                bad_q <= bad_q + 1'b1;
                bad_pulse_q <= 1'b1;
              end
              header_q <= '0;
              field_q <= '0;
              crc_q <= CRC_INIT;
              start_q <= next_start;
              state_q <= last_pass ? CK_END : CK_HEADER;
            end
          end
        end

        CK_END: ;

        default: state_q <= CK_IDLE;
      endcase
    end
  end

  // OUTPUTS
  assign done_o = state_q == CK_END && !pending_q;
  assign pass_valid_o = pass_valid_q;
  assign pass_start_o = pass_start_q;
  assign pass_count_o = pass_count_q;
  assign found_o = found_q;
  assign bad_o = bad_q;
  assign bad_pulse_o = bad_pulse_q;

endmodule
