// Repair chain of one cluster: shifts from the link, length check and marker check.
module tj_rchain
  import tj_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    // chain commands from the link
    input  logic                          cmd_valid_i,
    input  link_chain_e                   cmd_i,
    input  logic        [CHAIN_LEN_W-1:0] length_i,
    input  logic                          refuse_i,        // a group runs
    input  logic                          close_i,         // link restart, close without update
    output logic                          answer_valid_o,
    output up_chain_t                     answer_o,
    output logic                          idle_o,
    output logic                          open_o,
    // chain stream
    input  logic                          shift_i,
    input  logic                          shift_data_i,
    output logic                          out_valid_o,
    output logic                          out_data_o,
    // management command to every collar
    output logic                          mg_valid_o,
    output mg_op_e                        mg_op_o,
    // chain pins
    output logic                          chain_en_o,
    output logic                          chain_si_o,
    input  logic                          chain_so_i
);

  localparam int COUNT_W = CHAIN_LEN_W + 1;
  localparam logic [COUNT_W-1:0] COUNT_MAX = '1;

  // A management command sent in cycle t is on cmd_o in t+1 and has taken
  // effect in the collars at the end of t+2. The next step waits that long,
  // so no shift can meet a clear, capture or update.
  localparam int MG_GAP = 2;

  typedef enum logic [2:0] {
    RC_IDLE,
    RC_MG,      // management command on its way, answer when it has taken effect
    RC_CLEAR,   // shadow clear on its way ahead of the length check
    RC_PROBE,   // length check shifts, marker first and then zeros
    RC_SETTLE,  // last length check bit counted, capture sent
    RC_DRAIN,   // shifts already taken still reach the marker window
    RC_CHECK
  } rchain_state_e;

  rchain_state_e state_q;
  logic open_q;
  logic [CHAIN_LEN_W-1:0] length_q;
  logic [COUNT_W-1:0] count_q;
  logic [MARKER_W-1:0] window_q;
  logic watch_q;  // out-stream bits below L must be zero
  logic clean_q;  // no 1 below L yet, or the length check passed
  logic paced_q;  // LCH_OPEN_PACED load, every shift two cycles after the last
  logic en_last_q;
  logic [COUNT_W-1:0] sent_q;  // length check shifts made
  logic [1:0] gap_q;
  link_chain_e cmd_q;
  logic marker_ok_q;
  logic answer_valid_q;
  up_chain_t answer_q;
  logic mg_valid_q;
  mg_op_e mg_op_q;

  // COUNT AND MARKER WINDOW
  logic marker_found;
  logic [COUNT_W-1:0] expected;
  logic open_cmd;
  logic probe_done;

  assign expected = COUNT_W'(length_q) + COUNT_W'(MARKER_W);
  assign marker_found = count_q == expected && window_q == CHAIN_MARKER;
  assign open_cmd = cmd_valid_i && !refuse_i && cmd_i inside {LCH_OPEN_ALL, LCH_OPEN_NEW, LCH_OPEN, LCH_OPEN_PACED};
  assign probe_done = sent_q == expected;

  // SHIFTS
  // Shifts are a cycle apart, so a collar whose enable is stuck at 1 also
  // shifts alone and moves the marker. Length check shifts stay inside.
  logic shift_take;
  logic probe_shift;
  logic probe_bit;
  logic chain_en_q;
  logic chain_si_q;
  logic probe_q;
  logic out_valid_q;
  logic out_data_q;

  assign shift_take  = shift_i && state_q == RC_IDLE && !cmd_valid_i;
  assign probe_shift = state_q == RC_PROBE && !probe_done && !close_i && !chain_en_q;
  assign probe_bit   = sent_q < COUNT_W'(MARKER_W) && CHAIN_MARKER[sent_q[3:0]];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chain_en_q  <= 1'b0;
      chain_si_q  <= 1'b0;
      probe_q     <= 1'b0;
      out_valid_q <= 1'b0;
      out_data_q  <= 1'b0;
    end else begin
      chain_en_q  <= shift_take || probe_shift;
      chain_si_q  <= shift_take ? shift_data_i : probe_shift && probe_bit;
      probe_q     <= probe_shift;
      out_valid_q <= chain_en_q && !probe_q;
      out_data_q  <= chain_en_q && !probe_q && chain_so_i;
    end
  end

  // Length check shifts are counted like link shifts, with the result kept in
  // clean_q. A link shift in the cycle after another fails the load, and so
  // does a pause in a paced load, in which a collar whose enable is stuck at
  // 1 could lose marker bits. After the check only a plain OPEN keeps the
  // zero watch, because captured contents leave below L.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_q   <= '0;
      window_q  <= '0;
      watch_q   <= 1'b0;
      clean_q   <= 1'b0;
      paced_q   <= 1'b0;
      en_last_q <= 1'b0;
    end else begin
      en_last_q <= chain_en_q;
      if (open_cmd) begin
        count_q  <= '0;
        window_q <= '0;
        watch_q  <= 1'b1;
        clean_q  <= 1'b1;
        paced_q  <= cmd_i == LCH_OPEN_PACED;
      end else if (state_q == RC_SETTLE) begin
        count_q  <= '0;
        window_q <= '0;
        watch_q  <= cmd_q == LCH_OPEN;
        clean_q  <= clean_q && marker_found;
      end else if (chain_en_q) begin
        if (count_q != COUNT_MAX) begin
          count_q <= count_q + COUNT_W'(1);
        end
        window_q <= {chain_so_i, window_q[MARKER_W-1:1]};
        if ((watch_q && chain_so_i && count_q < COUNT_W'(length_q)) || out_valid_q) begin
          clean_q <= 1'b0;
        end
      end else if (paced_q && !en_last_q && count_q != '0 && count_q < expected) begin
        clean_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sent_q <= '0;
    end else if (state_q != RC_PROBE) begin
      sent_q <= '0;
    end else if (probe_shift) begin
      sent_q <= sent_q + COUNT_W'(1);
    end
  end

  // COMMANDS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= RC_IDLE;
      open_q <= 1'b0;
      length_q <= '0;
      gap_q <= '0;
      cmd_q <= LCH_OPEN;
      marker_ok_q <= 1'b0;
      answer_valid_q <= 1'b0;
      answer_q <= '0;
      mg_valid_q <= 1'b0;
      mg_op_q <= MG_NONE;
    end else begin
      answer_valid_q <= 1'b0;
      mg_valid_q <= 1'b0;
      mg_op_q <= MG_NONE;

      case (state_q)
        RC_IDLE: begin
          if (cmd_valid_i) begin
            cmd_q <= cmd_i;
            marker_ok_q <= 1'b0;
            answer_q <= '{cmd: cmd_i, refused: 1'b1, marker_ok: 1'b0};
            if (refuse_i) begin
              answer_valid_q <= 1'b1;
            end else begin
              case (cmd_i)
                LCH_OPEN_ALL, LCH_OPEN_NEW, LCH_OPEN: begin
                  open_q <= 1'b1;
                  length_q <= length_i;
                  mg_valid_q <= 1'b1;
                  mg_op_q <= MG_CLEAR_SHADOW;
                  gap_q <= 2'(MG_GAP);
                  state_q <= RC_CLEAR;
                end
                LCH_OPEN_PACED: begin
                  open_q <= 1'b1;
                  length_q <= length_i;
                  marker_ok_q <= 1'b1;
                  mg_valid_q <= 1'b1;
                  mg_op_q <= MG_CLEAR_SHADOW;
                  gap_q <= 2'(MG_GAP);
                  state_q <= RC_MG;
                end
                LCH_UPDATE: begin
                  if (open_q) begin
                    state_q <= RC_DRAIN;
                  end else begin
                    answer_valid_q <= 1'b1;
                  end
                end
                LCH_CLOSE: begin
                  if (open_q) begin
                    open_q <= 1'b0;
                    answer_q.refused <= 1'b0;
                  end
                  answer_valid_q <= 1'b1;
                end
                LCH_COMMIT: begin
                  mg_valid_q <= 1'b1;
                  mg_op_q <= MG_COMMIT;
                  gap_q <= 2'(MG_GAP);
                  state_q <= RC_MG;
                end
                default: answer_valid_q <= 1'b1;
              endcase
            end
          end
        end

        RC_CLEAR: begin
          gap_q <= gap_q - 2'd1;
          if (gap_q == '0) begin
            state_q <= RC_PROBE;
          end
        end

        RC_PROBE: begin
          if (probe_done) begin
            state_q <= RC_SETTLE;
          end
        end

        // A failed length check still opens the chain, but clean_q stays low
        // until the next OPEN, so the UPDATE cannot pass.
        RC_SETTLE: begin
          marker_ok_q <= clean_q && marker_found;
          if (cmd_q != LCH_OPEN) begin
            mg_valid_q <= 1'b1;
            mg_op_q <= cmd_q == LCH_OPEN_ALL ? MG_CAPTURE_ALL : MG_CAPTURE_NEW;
          end
          gap_q   <= 2'(MG_GAP);
          state_q <= RC_MG;
        end

        RC_DRAIN: state_q <= RC_CHECK;

        // The old contents have left the chain and the marker must follow them exactly.
        RC_CHECK: begin
          open_q <= 1'b0;
          if (marker_found && clean_q) begin
            marker_ok_q <= 1'b1;
            mg_valid_q <= 1'b1;
            mg_op_q <= MG_UPDATE;
            gap_q <= 2'(MG_GAP);
            state_q <= RC_MG;
          end else begin
            answer_q <= '{cmd: cmd_q, refused: 1'b0, marker_ok: 1'b0};
            answer_valid_q <= 1'b1;
            state_q <= RC_IDLE;
          end
        end

        RC_MG: begin
          gap_q <= gap_q - 2'd1;
          if (gap_q == '0) begin
            answer_q <= '{cmd: cmd_q, refused: 1'b0, marker_ok: marker_ok_q};
            answer_valid_q <= 1'b1;
            state_q <= RC_IDLE;
          end
        end

        default: state_q <= RC_IDLE;
      endcase

      // A restart of the link abandons every command. A management command
      // already sent still reaches the collars.
      if (close_i) begin
        state_q <= RC_IDLE;
        open_q <= 1'b0;
        answer_valid_q <= 1'b0;
      end
    end
  end

  // OUTPUTS
  assign answer_valid_o = answer_valid_q;
  assign answer_o = answer_q;
  assign idle_o = state_q == RC_IDLE;
  assign open_o = open_q;
  assign out_valid_o = out_valid_q;
  assign out_data_o = out_data_q;
  assign mg_valid_o = mg_valid_q;
  assign mg_op_o = mg_op_q;
  assign chain_en_o = chain_en_q;
  assign chain_si_o = chain_si_q;

endmodule
