// Bound assertions of the repair chain controller.
module tj_rchain_chk
  import tj_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic                          cmd_valid_i,
    input link_chain_e                   cmd_i,
    input logic                          refuse_i,
    input logic                          close_i,
    input logic                          answer_valid_o,
    input up_chain_t                     answer_o,
    input logic                          idle_o,
    input logic                          open_o,
    input logic                          chain_en_o,
    input logic                          chain_si_o,
    input logic                          chain_so_i,
    input logic                          out_valid_o,
    input logic                          out_data_o,
    input logic                          mg_valid_o,
    input mg_op_e                        mg_op_o,
    input logic        [CHAIN_LEN_W-1:0] length_q
);

  localparam int COUNT_W = CHAIN_LEN_W + 1;

  // INDEPENDENT SHIFT COUNT AND OUT-STREAM WINDOW
  // Counts restart at every OPEN and again where a length check ends (the
  // capture, or the answer of a plain OPEN), so afterwards they see the
  // link's shifts only.
  logic open_command;
  logic capture_sent;
  logic check_end;
  logic checking_q;  // the open is OPEN_ALL, OPEN_NEW or OPEN
  logic capturing_q;  // the open is OPEN_ALL or OPEN_NEW
  logic checked_q;
  logic paced_q;  // the open is OPEN_PACED
  logic pace_ok_q;  // every shift up to L+16 came two cycles after the last
  logic [1:0] en_past_q;
  logic cleared_q;
  logic probing;
  logic probing_q;
  logic [COUNT_W-1:0] shifts_q;
  logic [MARKER_W-1:0] last_out_q;
  logic ones_q;  // a 1 left the chain below L
  logic probe_ok_q;
  logic [COUNT_W-1:0] expected;
  logic stream_ok;

  assign open_command = cmd_valid_i && !refuse_i &&
      cmd_i inside {LCH_OPEN_ALL, LCH_OPEN_NEW, LCH_OPEN, LCH_OPEN_PACED};
  assign capture_sent = mg_valid_o && mg_op_o inside {MG_CAPTURE_ALL, MG_CAPTURE_NEW};
  assign probing = checking_q && !checked_q;
  assign check_end = capture_sent || (probing && answer_valid_o && !answer_o.refused && answer_o.cmd == LCH_OPEN);
  assign expected = COUNT_W'(length_q) + COUNT_W'(MARKER_W);
  assign stream_ok = !ones_q && last_out_q == CHAIN_MARKER && shifts_q == expected;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      checking_q  <= 1'b0;
      capturing_q <= 1'b0;
      checked_q   <= 1'b0;
      paced_q     <= 1'b0;
      cleared_q   <= 1'b0;
      probe_ok_q  <= 1'b0;
      probing_q   <= 1'b0;
    end else begin
      probing_q <= probing && chain_en_o;
      if (open_command) begin
        checking_q  <= cmd_i != LCH_OPEN_PACED;
        capturing_q <= cmd_i inside {LCH_OPEN_ALL, LCH_OPEN_NEW};
        checked_q   <= 1'b0;
        paced_q     <= cmd_i == LCH_OPEN_PACED;
        cleared_q   <= 1'b0;
      end else begin
        if (check_end) begin
          checked_q  <= 1'b1;
          probe_ok_q <= stream_ok;
        end
        if (mg_valid_o && mg_op_o == MG_CLEAR_SHADOW) begin
          cleared_q <= 1'b1;
        end
      end
      if (close_i) begin
        checking_q <= 1'b0;
      end
    end
  end

  // Pace of an OPEN_PACED load, taken from the enable alone
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      en_past_q <= '0;
      pace_ok_q <= 1'b0;
    end else begin
      en_past_q <= {en_past_q[0], chain_en_o};
      if (open_command) begin
        pace_ok_q <= 1'b1;
      end else if (chain_en_o && shifts_q != '0 && shifts_q < expected && !en_past_q[1]) begin
        pace_ok_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || open_command || check_end) begin
      shifts_q   <= '0;
      last_out_q <= '0;
      ones_q     <= 1'b0;
    end else if (chain_en_o) begin
      if (shifts_q != '1) begin
        shifts_q <= shifts_q + 1'b1;
      end
      last_out_q <= {chain_so_i, last_out_q[MARKER_W-1:1]};
      if (chain_so_i && shifts_q < COUNT_W'(length_q)) begin
        ones_q <= 1'b1;
      end
    end
  end

  // UPDATE RULE
  // The link's stream must bring the marker out after exactly L+16 shifts.
  // Without a capture the L bits before it must be zeros. After a length
  // check its result must have passed, and an OPEN_PACED load must have kept
  // its pace. These are the two ways a collar whose enable is stuck at 1 is
  // caught, so no load escapes both.
  update_checked :
  assert property (@(posedge clk) disable iff (!rst_n) mg_valid_o && mg_op_o == MG_UPDATE |->
      last_out_q == CHAIN_MARKER && shifts_q == expected && (capturing_q || !ones_q) &&
      (paced_q ? pace_ok_q : checked_q && probe_ok_q));

  update_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
      answer_valid_o && answer_o.cmd == LCH_UPDATE && !answer_o.refused && answer_o.marker_ok |->
      paced_q ? pace_ok_q : checked_q && probe_ok_q);

  // LENGTH CHECK
  // Every OPEN clears the shadows before its answer. Every OPEN but
  // OPEN_PACED shifts the marker and then zeros, L+16 bits in all, exactly two
  // cycles apart, and its answer carries the result.
  open_cleared :
  assert property (@(posedge clk) disable iff (!rst_n)
      answer_valid_o && !answer_o.refused &&
      answer_o.cmd inside {LCH_OPEN_ALL, LCH_OPEN_NEW, LCH_OPEN, LCH_OPEN_PACED} |-> cleared_q);

  probe_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      probing && chain_en_o && shifts_q != '0 |-> en_past_q[1]);

  probe_stream :
  assert property (@(posedge clk) disable iff (!rst_n) probing && chain_en_o |->
      chain_si_o == (shifts_q < COUNT_W'(MARKER_W) && CHAIN_MARKER[shifts_q[3:0]]));

  probe_after_clear :
  assert property (@(posedge clk) disable iff (!rst_n) probing && chain_en_o |-> cleared_q);

  probe_length :
  assert property (@(posedge clk) disable iff (!rst_n) check_end |-> shifts_q == expected && cleared_q);

  open_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
      answer_valid_o && !answer_o.refused && answer_o.cmd inside {LCH_OPEN_ALL, LCH_OPEN_NEW} |->
      checked_q && answer_o.marker_ok == probe_ok_q);

  plain_open_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
      answer_valid_o && !answer_o.refused && answer_o.cmd == LCH_OPEN |-> probing && answer_o.marker_ok == stream_ok);

  paced_open_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
      answer_valid_o && !answer_o.refused && answer_o.cmd == LCH_OPEN_PACED |-> answer_o.marker_ok);

  assert property (@(posedge clk) disable iff (!rst_n)
      mg_valid_o |-> mg_op_o inside {MG_CAPTURE_ALL, MG_CAPTURE_NEW, MG_UPDATE, MG_COMMIT, MG_CLEAR_SHADOW});

  // Every link shift that leaves the chain goes upstream in the next cycle,
  // and a length check shift never does. The registered enable is used
  // because a reset in the middle of a length check clears both.
  assert property (@(posedge clk) disable iff (!rst_n) out_valid_o == (en_past_q[0] && !probing_q));
  assert property (@(posedge clk) disable iff (!rst_n) out_valid_o |-> out_data_o == $past(chain_so_i));

  // No shift meets a management command on its way to the collars.
  assert property (@(posedge clk) disable iff (!rst_n) mg_valid_o |-> !chain_en_o);
  assert property (@(posedge clk) disable iff (!rst_n) mg_valid_o |=> !chain_en_o);
  assert property (@(posedge clk) disable iff (!rst_n) mg_valid_o |=> ##1 !chain_en_o);

  // PACING
  // A collar whose enable is stuck at 1 shifts alone in the idle cycle after
  // every shift, which breaks the stream check.
  shift_paced :
  assert property (@(posedge clk) disable iff (!rst_n) chain_en_o |=> !chain_en_o);

  // COMMANDS AND ANSWERS
  logic outstanding_q;

  always_ff @(posedge clk) begin
    if (!rst_n || close_i) begin
      outstanding_q <= 1'b0;
    end else if (cmd_valid_i) begin
      outstanding_q <= 1'b1;
    end else if (answer_valid_o) begin
      outstanding_q <= 1'b0;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) cmd_valid_i |-> idle_o && !outstanding_q);
  assert property (@(posedge clk) disable iff (!rst_n) answer_valid_o |-> outstanding_q);
  assert property (@(posedge clk) disable iff (!rst_n) answer_valid_o |=> !answer_valid_o);
  assert property (@(posedge clk) disable iff (!rst_n) close_i |=> idle_o && !open_o);

endmodule

bind tj_rchain tj_rchain_chk u_rchain_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .cmd_valid_i   (cmd_valid_i),
    .cmd_i         (cmd_i),
    .refuse_i      (refuse_i),
    .close_i       (close_i),
    .answer_valid_o(answer_valid_o),
    .answer_o      (answer_o),
    .idle_o        (idle_o),
    .open_o        (open_o),
    .chain_en_o    (chain_en_o),
    .chain_si_o    (chain_si_o),
    .chain_so_i    (chain_so_i),
    .out_valid_o   (out_valid_o),
    .out_data_o    (out_data_o),
    .mg_valid_o    (mg_valid_o),
    .mg_op_o       (mg_op_o),
    .length_q      (length_q)
);
