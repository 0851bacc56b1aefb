// Bit writer of a fuse pass: pulses, verify reads, word compares and the CRC.
module tj_fuse_write
  import tj_fuse_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    // control
    input  logic                   clear_i,           // one cycle at the start of a pass
    input  logic                   start_i,           // one cycle: program header, records and CRC
    input  logic [FUSE_ADDR_W-1:0] start_addr_i,      // first bit of the pass
    input  logic [    COUNT_W-1:0] count_i,           // records
    output logic                   header_done_o,     // one cycle: header programmed and read back
    output logic                   header_ok_o,       // with header_done_o: the intended count by majority
    output logic                   done_o,            // one cycle: the pass is programmed or stopped
    output logic                   mismatch_o,        // the second read-out gave another record count
    // records
    input  logic [   RECORD_W-1:0] rec_i,
    input  logic                   rec_valid_i,
    output logic                   rec_ready_o,
    input  logic                   rec_end_i,         // no further record will come
    input  logic                   chain_ok_i,        // with rec_end_i: every marker found
    // results
    output logic                   bit_error_o,       // one cycle: a refused bit, or bad bits in a compared word
    output logic [           11:0] err_addr_o,
    output logic                   err_addr_valid_o,
    output logic [ERR_COUNT_W-1:0] err_count_o,
    // fuse port
    output logic                   rd_req_o,
    output logic [            6:0] rd_addr_o,
    input  logic                   rd_ack_i,
    input  logic [           31:0] rd_data_i,
    output logic                   pgm_req_o,
    output logic [           11:0] pgm_addr_o,
    input  logic                   pgm_done_i
);

  localparam int LEFT_W = 6;

  typedef enum logic [4:0] {
    W_IDLE,
    W_BIT,
    W_PULSE,
    W_VERIFY,
    W_CMP_READ,
    W_CMP_WAIT,
    W_CMP_COUNT,
    W_CMP_ADD,
    W_NEXT,
    W_HDR_READ0,
    W_HDR_WAIT0,
    W_HDR_READ1,
    W_HDR_WAIT1,
    W_HDR_EVAL,
    W_RECORD,
    W_END,
    W_DONE
  } write_state_e;

  typedef enum logic [1:0] {
    PH_HEADER,
    PH_RECORDS,
    PH_CRC
  } phase_e;

  function automatic logic [5:0] ones_of(logic [31:0] bits);
    logic [5:0] total;
    total = '0;
    for (int i = 0; i < 32; i++) begin
      total += 6'(bits[i]);
    end
    return total;
  endfunction

  function automatic logic [4:0] lowest_of(logic [31:0] bits);
    logic [4:0] index;
    index = '0;
    for (int i = 31; i >= 0; i--) begin
      if (bits[i]) begin
        index = 5'(i);
      end
    end
    return index;
  endfunction

  write_state_e                    state_q;
  phase_e                          phase_q;
  logic         [ FUSE_ADDR_W-1:0] addr_q;  // bit being written
  logic         [FUSE_BADDR_W-1:0] start_q;
  logic         [     COUNT_W-1:0] count_q;
  logic         [     COUNT_W-1:0] taken_q;  // records started
  logic         [            31:0] item_q;  // rest of the header, record or CRC, next bit at 0
  logic         [      LEFT_W-1:0] left_q;
  logic                            item_end_q;  // the compared word closed an item
  logic         [       CRC_W-1:0] crc_q;
  logic                            mismatch_q;
  logic                            stop_q;  // header check failed
  logic         [            31:0] word_data_q;  // intended bits of the open word
  logic         [            31:0] word_mask_q;  // bits of the pass in the open word
  logic         [            31:0] word_err_q;  // refused bits of the open word, already counted
  logic         [             6:0] cmp_word_q;
  logic         [            31:0] errors_q;
  logic         [             5:0] error_ones_q;
  logic         [            31:0] header_low_q;
  logic         [            31:0] header_high_q;
  logic                            header_done_q;
  logic                            header_ok_q;
  logic                            done_q;
  logic                            bit_error_q;
  logic         [            11:0] err_addr_q;
  logic                            err_addr_valid_q;
  logic         [ ERR_COUNT_W-1:0] err_count_q;

  logic                            current_bit;
  logic         [             4:0] bit_pos;
  logic                            item_last;
  logic                            word_last;
  logic                            step;  // the current bit is finished
  logic         [   3*COUNT_W-1:0] header_read;
  logic         [     COUNT_W-1:0] header_read_count;
  logic         [       CRC_W-1:0] crc_final;
  logic         [   ERR_COUNT_W:0] err_count_sum;

  assign current_bit = item_q[0];
  assign bit_pos = addr_q[4:0];
  assign item_last = left_q == LEFT_W'(1);
  assign word_last = bit_pos == 5'd31 || (phase_q == PH_CRC && item_last);
  assign step = (state_q == W_BIT && !current_bit) || (state_q == W_VERIFY && rd_ack_i);

  // Header as read back, by bitwise majority of its three copies.
  assign header_read = (3 * COUNT_W)'({header_high_q, header_low_q} >> start_q[4:0]);
  assign header_read_count = header_count(header_read);

  // A pass whose chains changed or lost their marker gets the complement, so it
  // can never be valid.
  assign crc_final = chain_ok_i && !mismatch_q ? crc_q : ~crc_q;
  assign err_count_sum = (ERR_COUNT_W + 1)'(err_count_q) + (ERR_COUNT_W + 1)'(error_ones_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q          <= W_IDLE;
      phase_q          <= PH_HEADER;
      addr_q           <= '0;
      start_q          <= '0;
      count_q          <= '0;
      taken_q          <= '0;
      item_q           <= '0;
      left_q           <= '0;
      item_end_q       <= 1'b0;
      crc_q            <= CRC_INIT;
      mismatch_q       <= 1'b0;
      stop_q           <= 1'b0;
      word_data_q      <= '0;
      word_mask_q      <= '0;
      word_err_q       <= '0;
      cmp_word_q       <= '0;
      errors_q         <= '0;
      error_ones_q     <= '0;
      header_low_q     <= '0;
      header_high_q    <= '0;
      header_done_q    <= 1'b0;
      header_ok_q      <= 1'b0;
      done_q           <= 1'b0;
      bit_error_q      <= 1'b0;
      err_addr_q       <= '0;
      err_addr_valid_q <= 1'b0;
      err_count_q      <= '0;
    end else begin
      header_done_q <= 1'b0;
      done_q        <= 1'b0;
      bit_error_q   <= 1'b0;

      if (clear_i) begin
        mismatch_q       <= 1'b0;
        err_addr_q       <= '0;
        err_addr_valid_q <= 1'b0;
        err_count_q      <= '0;
      end

      // the bit enters the open word and the CRC
      if (state_q == W_BIT) begin
        word_data_q[bit_pos] <= current_bit;
        word_mask_q[bit_pos] <= 1'b1;
        if (phase_q != PH_CRC) begin
          crc_q <= crc_step(crc_q, current_bit);
        end
      end

      // next bit, or the compare of a finished word
      if (step) begin
        item_q     <= item_q >> 1;
        left_q     <= left_q - 1'b1;
        addr_q     <= addr_q + 1'b1;
        cmp_word_q <= addr_q[11:5];
        item_end_q <= item_last;
        state_q    <= word_last ? W_CMP_READ : item_last ? W_NEXT : W_BIT;
      end

      unique case (state_q)
        W_IDLE: begin
          if (start_i) begin
            state_q     <= W_BIT;
            phase_q     <= PH_HEADER;
            addr_q      <= start_addr_i;
            start_q     <= start_addr_i[FUSE_BADDR_W-1:0];
            count_q     <= count_i;
            taken_q     <= '0;
            item_q      <= {2'b00, count_i, count_i, count_i};
            left_q      <= LEFT_W'(HEADER_W);
            crc_q       <= CRC_INIT;
            stop_q      <= 1'b0;
            word_data_q <= '0;
            word_mask_q <= '0;
            word_err_q  <= '0;
          end
        end

        W_BIT: begin
          if (current_bit) begin
            state_q <= W_PULSE;
          end
        end

        W_PULSE: begin
          if (pgm_done_i) begin
            state_q <= W_VERIFY;
          end
        end

        // A refused bit is reported at once. The word compare skips it later.
        W_VERIFY: begin
          if (rd_ack_i && !rd_data_i[bit_pos]) begin
            word_err_q[bit_pos] <= 1'b1;
            bit_error_q         <= 1'b1;
            err_count_q         <= err_count_q == '1 ? '1 : err_count_q + 1'b1;
            if (!err_addr_valid_q) begin
              err_addr_q       <= addr_q[FUSE_BADDR_W-1:0];
              err_addr_valid_q <= 1'b1;
            end
          end
        end

        W_CMP_READ: begin
          state_q <= W_CMP_WAIT;
        end

        W_CMP_WAIT: begin
          if (rd_ack_i) begin
            errors_q <= (rd_data_i ^ word_data_q) & word_mask_q & ~word_err_q;
            state_q  <= W_CMP_COUNT;
          end
        end

        // The count of bad bits is added one cycle later, to keep the
        // population count and the adder in separate cycles.
        W_CMP_COUNT: begin
          error_ones_q <= ones_of(errors_q);
          state_q      <= W_CMP_ADD;
          if (errors_q != '0) begin
            bit_error_q <= 1'b1;
            if (!err_addr_valid_q) begin
              err_addr_q       <= {cmp_word_q, lowest_of(errors_q)};
              err_addr_valid_q <= 1'b1;
            end
          end
          word_data_q <= '0;
          word_mask_q <= '0;
          word_err_q  <= '0;
        end

        W_CMP_ADD: begin
          err_count_q <= err_count_sum[ERR_COUNT_W] ? '1 : err_count_sum[ERR_COUNT_W-1:0];
          state_q     <= stop_q ? W_DONE : item_end_q ? W_NEXT : W_BIT;
        end

        W_NEXT: begin
          unique case (phase_q)
            PH_HEADER: state_q <= W_HDR_READ0;
            PH_RECORDS: state_q <= taken_q == count_q ? W_END : W_RECORD;
            default: state_q <= W_DONE;
          endcase
        end

        // HEADER READ-BACK
        W_HDR_READ0: begin
          state_q <= W_HDR_WAIT0;
        end

        W_HDR_WAIT0: begin
          if (rd_ack_i) begin
            header_low_q  <= rd_data_i;
            header_high_q <= '0;
            state_q       <= start_q[4:0] == '0 ? W_HDR_EVAL : W_HDR_READ1;
          end
        end

        W_HDR_READ1: begin
          state_q <= W_HDR_WAIT1;
        end

        W_HDR_WAIT1: begin
          if (rd_ack_i) begin
            header_high_q <= rd_data_i;
            state_q       <= W_HDR_EVAL;
          end
        end

        W_HDR_EVAL: begin
          header_done_q <= 1'b1;
          header_ok_q   <= header_read_count == count_q;
          if (header_read_count == count_q) begin
            phase_q <= PH_RECORDS;
            state_q <= W_NEXT;
          end else begin
            stop_q     <= 1'b1;
            cmp_word_q <= addr_q[11:5];
            state_q    <= word_mask_q != '0 ? W_CMP_READ : W_DONE;
          end
        end

        // RECORDS AND CRC
        W_RECORD: begin
          if (rec_valid_i || rec_end_i) begin
            item_q  <= 32'(rec_valid_i ? rec_i : '0);
            left_q  <= LEFT_W'(RECORD_W);
            taken_q <= taken_q + 1'b1;
            state_q <= W_BIT;
            if (!rec_valid_i) begin
              mismatch_q <= 1'b1;
            end
          end
        end

        W_END: begin
          if (rec_valid_i) begin
            mismatch_q <= 1'b1;
          end else if (rec_end_i) begin
            item_q  <= 32'(crc_final);
            left_q  <= LEFT_W'(CRC_W);
            phase_q <= PH_CRC;
            state_q <= W_BIT;
          end
        end

        W_DONE: begin
          done_q  <= 1'b1;
          state_q <= W_IDLE;
        end

        default: begin
        end
      endcase
    end
  end

  // FUSE PORT
  assign pgm_req_o  = state_q == W_BIT && current_bit;
  assign pgm_addr_o = addr_q[11:0];

  always_comb begin
    rd_req_o  = 1'b0;
    rd_addr_o = addr_q[11:5];
    unique case (state_q)
      W_PULSE: begin
        rd_req_o = pgm_done_i;
      end
      W_CMP_READ: begin
        rd_req_o  = 1'b1;
        rd_addr_o = cmp_word_q;
      end
      W_HDR_READ0: begin
        rd_req_o  = 1'b1;
        rd_addr_o = start_q[11:5];
      end
      W_HDR_READ1: begin
        rd_req_o  = 1'b1;
        rd_addr_o = start_q[11:5] + 1'b1;
      end
      default: begin
      end
    endcase
  end

  // OUTPUTS
  assign header_done_o    = header_done_q;
  assign header_ok_o      = header_ok_q;
  assign done_o           = done_q;
  assign mismatch_o       = mismatch_q;
  assign rec_ready_o      = state_q == W_RECORD || state_q == W_END;
  assign bit_error_o      = bit_error_q;
  assign err_addr_o       = err_addr_q;
  assign err_addr_valid_o = err_addr_valid_q;
  assign err_count_o      = err_count_q;

endmodule
