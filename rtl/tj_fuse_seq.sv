// Program pass sequence: header walk, count read-out, refusal checks, programming and commit.
module tj_fuse_seq
  import tj_pkg::*;
  import tj_fuse_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      start_i,            // one cycle: PROGRAM accepted
    output logic                      busy_o,
    output logic                      armed_o,            // refusal checks passed, bits may be blown
    // status of the last pass
    output logic                      finished_o,
    output logic                      error_o,
    output logic                      refused_o,
    output logic                      commit_lost_o,      // a link was not ready in the commit window
    output logic   [  PASS_CNT_W-1:0] passes_o,
    output logic   [ REC_TOTAL_W-1:0] records_o,
    output logic   [ FUSE_ADDR_W-1:0] next_free_o,
    output logic                      err_valid_o,
    output error_e                    err_code_o,
    // walk reads
    output logic                      rd_req_o,
    output logic   [FUSE_WADDR_W-1:0] rd_addr_o,
    input  logic                      rd_ack_i,
    input  logic   [ FUSE_WORD_W-1:0] rd_data_i,
    // chain read-out
    output logic                      chain_open_o,
    output logic                      chain_deliver_o,
    output logic                      chain_commit_o,
    input  logic                      chain_done_i,
    input  logic                      chain_marker_ok_i,
    input  logic                      chain_link_lost_i,
    input  logic                      chain_watch_i,
    input  logic                      links_ready_i,      // every present cluster's link is ready
    input  logic   [ REC_TOTAL_W-1:0] chain_count_i,
    // writer
    output logic                      write_clear_o,
    output logic                      write_start_o,
    output logic   [ FUSE_ADDR_W-1:0] write_addr_o,
    output logic   [     COUNT_W-1:0] write_count_o,
    input  logic                      header_done_i,
    input  logic                      header_ok_i,
    input  logic                      write_done_i,
    input  logic                      write_mismatch_i,
    input  logic                      write_bit_errors_i  // the pass has refused or misread bits
);

  localparam int SUM_W = 18;  // 48 + 24n with n up to 6,144

  typedef enum logic [4:0] {
    Q_IDLE,
    Q_WALK_READ0,
    Q_WALK_WAIT0,
    Q_WALK_READ1,
    Q_WALK_WAIT1,
    Q_WALK_EVAL,
    Q_WALK_STEP,
    Q_WALK_DONE,
    Q_COUNT,
    Q_FIT,
    Q_CHECK,
    Q_HEADER,
    Q_STOP,
    Q_RECORDS,
    Q_COMMIT
  } seq_state_e;

  seq_state_e                   state_q;
  logic                         busy_q;
  logic                         armed_q;
  logic                         finished_q;
  logic                         error_q;
  logic                         refused_q;
  logic                         window_q;  // the count read-out has sent LCH_OPEN_NEW
  logic                         commit_lost_q;
  logic       [ PASS_CNT_W-1:0] passes_q;
  logic       [FUSE_ADDR_W-1:0] position_q;  // next header, then the start of the new pass
  logic       [FUSE_WORD_W-1:0] word_low_q;
  logic       [FUSE_WORD_W-1:0] word_high_q;
  logic                         header_zero_q;
  logic       [    COUNT_W-1:0] header_count_q;
  logic       [REC_TOTAL_W-1:0] records_q;
  logic       [      SUM_W-1:0] pass_end_q;
  logic                         err_valid_q;
  error_e                       err_code_q;

  logic       [   HEADER_W-1:0] header;
  logic       [      SUM_W-1:0] walk_end;
  logic                         header_room;
  logic                         watch;

  assign header = HEADER_W'({word_high_q, word_low_q} >> position_q[4:0]);
  assign walk_end = SUM_W'(position_q) + SUM_W'(PASS_FIXED_W) + SUM_W'(header_count_q) * SUM_W'(RECORD_W);
  assign header_room = 32'(position_q) + HEADER_W <= FUSE_BITS;

  // COMMIT WINDOW
  // From the count read-out's LCH_OPEN_NEW until every LCH_COMMIT is answered,
  // including the gaps between read-outs where the chain unit is idle. A link
  // restart in that time clears the cluster's collars, so its commit is lost.
  assign watch = state_q == Q_COMMIT ? chain_watch_i : state_q != Q_IDLE && (window_q || chain_watch_i);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q        <= Q_IDLE;
      busy_q         <= 1'b0;
      armed_q        <= 1'b0;
      finished_q     <= 1'b0;
      error_q        <= 1'b0;
      refused_q      <= 1'b0;
      window_q       <= 1'b0;
      commit_lost_q  <= 1'b0;
      passes_q       <= '0;
      position_q     <= '0;
      word_low_q     <= '0;
      word_high_q    <= '0;
      header_zero_q  <= 1'b0;
      header_count_q <= '0;
      records_q      <= '0;
      pass_end_q     <= '0;
      err_valid_q    <= 1'b0;
      err_code_q     <= ERR_NONE;
    end else begin
      err_valid_q <= 1'b0;

      if (watch) begin
        window_q <= 1'b1;
      end
      if (watch && !links_ready_i) begin
        commit_lost_q <= 1'b1;
      end

      unique case (state_q)
        Q_IDLE: begin
          if (start_i) begin
            state_q       <= Q_WALK_READ0;
            busy_q        <= 1'b1;
            finished_q    <= 1'b0;
            error_q       <= 1'b0;
            refused_q     <= 1'b0;
            window_q      <= 1'b0;
            commit_lost_q <= 1'b0;
            passes_q      <= '0;
            position_q    <= '0;
            records_q     <= '0;
          end
        end

        // HEADER WALK
        // The list ends at an all-zero header, after four passes, where no
        // header fits, or at a pass that runs past the array.
        Q_WALK_READ0: begin
          if (32'(passes_q) == MAX_PASSES || !header_room) begin
            state_q <= Q_WALK_DONE;
          end else begin
            state_q <= Q_WALK_WAIT0;
          end
        end

        Q_WALK_WAIT0: begin
          if (rd_ack_i) begin
            word_low_q  <= rd_data_i;
            word_high_q <= '0;
            state_q     <= position_q[4:0] == '0 ? Q_WALK_EVAL : Q_WALK_READ1;
          end
        end

        Q_WALK_READ1: begin
          state_q <= Q_WALK_WAIT1;
        end

        Q_WALK_WAIT1: begin
          if (rd_ack_i) begin
            word_high_q <= rd_data_i;
            state_q     <= Q_WALK_EVAL;
          end
        end

        Q_WALK_EVAL: begin
          header_zero_q  <= header == '0;
          header_count_q <= header_count(header[3*COUNT_W-1:0]);
          state_q        <= Q_WALK_STEP;
        end

        Q_WALK_STEP: begin
          if (header_zero_q) begin
            state_q <= Q_WALK_DONE;
          end else begin
            passes_q <= passes_q + 1'b1;
            if (walk_end > SUM_W'(FUSE_BITS)) begin
              position_q <= FUSE_ADDR_W'(FUSE_BITS);
              state_q    <= Q_WALK_DONE;
            end else begin
              position_q <= FUSE_ADDR_W'(walk_end);
              state_q    <= Q_WALK_READ0;
            end
          end
        end

        Q_WALK_DONE: begin
          if (32'(passes_q) == MAX_PASSES) begin
            state_q     <= Q_IDLE;
            busy_q      <= 1'b0;
            finished_q  <= 1'b1;
            error_q     <= 1'b1;
            refused_q   <= 1'b1;
            err_valid_q <= 1'b1;
            err_code_q  <= ERR_FUSE_FULL;
          end else begin
            state_q <= Q_COUNT;
          end
        end

        // COUNT READ-OUT
        Q_COUNT: begin
          if (chain_done_i) begin
            records_q <= chain_count_i;
            state_q   <= Q_FIT;
          end
        end

        Q_FIT: begin
          pass_end_q <= SUM_W'(position_q) + SUM_W'(PASS_FIXED_W) + SUM_W'(records_q) * SUM_W'(RECORD_W);
          state_q    <= Q_CHECK;
        end

        // REFUSAL CHECKS
        Q_CHECK: begin
          if (chain_link_lost_i || !chain_marker_ok_i) begin
            err_code_q <= chain_link_lost_i ? ERR_LINK : ERR_CHAIN;
          end else begin
            err_code_q <= ERR_FUSE_FULL;
          end
          if (chain_link_lost_i || !chain_marker_ok_i || (records_q != '0 && pass_end_q > SUM_W'(FUSE_BITS))) begin
            state_q     <= Q_IDLE;
            busy_q      <= 1'b0;
            finished_q  <= 1'b1;
            error_q     <= 1'b1;
            refused_q   <= 1'b1;
            err_valid_q <= 1'b1;
          end else if (records_q == '0) begin
            state_q    <= Q_IDLE;
            busy_q     <= 1'b0;
            finished_q <= 1'b1;
          end else begin
            state_q <= Q_HEADER;
            armed_q <= 1'b1;
          end
        end

        // PROGRAMMING
        Q_HEADER: begin
          if (header_done_i) begin
            if (header_ok_i) begin
              state_q <= Q_RECORDS;
            end else begin
              state_q     <= Q_STOP;
              err_valid_q <= 1'b1;
              err_code_q  <= ERR_FUSE_BIT;
            end
          end
        end

        Q_STOP: begin
          if (write_done_i) begin
            state_q    <= Q_IDLE;
            busy_q     <= 1'b0;
            armed_q    <= 1'b0;
            finished_q <= 1'b1;
            error_q    <= 1'b1;
          end
        end

        Q_RECORDS: begin
          if (write_done_i) begin
            armed_q <= 1'b0;
            if (chain_link_lost_i || !chain_marker_ok_i || write_mismatch_i || write_bit_errors_i) begin
              state_q    <= Q_IDLE;
              busy_q     <= 1'b0;
              finished_q <= 1'b1;
              error_q    <= 1'b1;
              if (chain_link_lost_i || !chain_marker_ok_i || write_mismatch_i) begin
                err_valid_q <= 1'b1;
                err_code_q  <= chain_link_lost_i ? ERR_LINK : ERR_CHAIN;
              end
            end else begin
              state_q <= Q_COMMIT;
            end
          end
        end

        Q_COMMIT: begin
          if (chain_done_i) begin
            state_q    <= Q_IDLE;
            busy_q     <= 1'b0;
            finished_q <= 1'b1;
            if (chain_link_lost_i || commit_lost_q) begin
              error_q     <= 1'b1;
              err_valid_q <= 1'b1;
              err_code_q  <= ERR_LINK;
            end
          end
        end

        default: state_q <= Q_IDLE;
      endcase
    end
  end

  // CONTROL PULSES
  assign rd_req_o = state_q == Q_WALK_READ0 ? 32'(passes_q) != MAX_PASSES && header_room : state_q == Q_WALK_READ1;
  assign rd_addr_o = position_q[11:5] + FUSE_WADDR_W'(state_q == Q_WALK_READ1);
  assign chain_open_o = (state_q == Q_WALK_DONE && 32'(passes_q) != MAX_PASSES) ||
      (state_q == Q_HEADER && header_done_i && header_ok_i);
  assign chain_deliver_o = state_q == Q_HEADER;
  assign chain_commit_o = state_q == Q_RECORDS && write_done_i && !(chain_link_lost_i || !chain_marker_ok_i ||
      write_mismatch_i || write_bit_errors_i);
  assign write_clear_o = state_q == Q_IDLE && start_i;
  assign write_start_o = state_q == Q_CHECK && !chain_link_lost_i && chain_marker_ok_i && records_q != '0 &&
      pass_end_q <= SUM_W'(FUSE_BITS);
  assign write_addr_o = position_q;
  assign write_count_o = COUNT_W'(records_q);

  // OUTPUTS
  assign busy_o = busy_q;
  assign armed_o = armed_q;
  assign finished_o = finished_q;
  assign error_o = error_q;
  assign refused_o = refused_q;
  assign commit_lost_o = commit_lost_q;
  assign passes_o = passes_q;
  assign records_o = records_q;
  assign next_free_o = position_q;
  assign err_valid_o = err_valid_q;
  assign err_code_o = err_code_q;

endmodule
