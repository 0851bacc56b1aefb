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
  // Counts restart at every OPEN and again at the capture that ends a length
  // check, so after a capture they see the link's shifts only.
  logic open_command;
  logic capture_sent;
  logic capturing_q;  // the open is OPEN_ALL or OPEN_NEW
  logic captured_q;
  logic cleared_q;
  logic probing;
  logic probing_q;
  logic [COUNT_W-1:0] shifts_q;
  logic [MARKER_W-1:0] last_out_q;
  logic ones_q;  // a 1 left the chain below L
  logic probe_ok_q;
  logic [COUNT_W-1:0] expected;
  logic stream_ok;

  assign open_command = cmd_valid_i && !refuse_i && cmd_i inside {LCH_OPEN_ALL, LCH_OPEN_NEW, LCH_OPEN};
  assign capture_sent = mg_valid_o && mg_op_o inside {MG_CAPTURE_ALL, MG_CAPTURE_NEW};
  assign probing = capturing_q && !captured_q;
  assign expected = COUNT_W'(length_q) + COUNT_W'(MARKER_W);
  assign stream_ok = !ones_q && last_out_q == CHAIN_MARKER && shifts_q == expected;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      capturing_q <= 1'b0;
      captured_q  <= 1'b0;
      cleared_q   <= 1'b0;
      probe_ok_q  <= 1'b0;
      probing_q   <= 1'b0;
    end else begin
      probing_q <= probing && chain_en_o;
      if (open_command) begin
        capturing_q <= cmd_i != LCH_OPEN;
        captured_q  <= 1'b0;
        cleared_q   <= 1'b0;
      end else begin
        if (capture_sent) begin
          captured_q <= 1'b1;
          probe_ok_q <= stream_ok;
        end
        if (mg_valid_o && mg_op_o == MG_CLEAR_SHADOW) begin
          cleared_q <= 1'b1;
        end
      end
      if (close_i) begin
        capturing_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || open_command || capture_sent) begin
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
  // After a plain OPEN the whole out-stream is checked: L zeros, then the
  // marker, after exactly L+16 shifts. After a capture the length check stands
  // in for the zeros, and the link's stream must bring the marker out after
  // exactly L+16 shifts.
  update_checked :
  assert property (@(posedge clk) disable iff (!rst_n) mg_valid_o && mg_op_o == MG_UPDATE |->
      last_out_q == CHAIN_MARKER && shifts_q == expected && (captured_q ? probe_ok_q : !ones_q));

  update_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
      answer_valid_o && answer_o.cmd == LCH_UPDATE && !answer_o.refused && answer_o.marker_ok |->
      !captured_q || probe_ok_q);

  // LENGTH CHECK
  // Every OPEN clears the shadows before its answer. A capturing OPEN shifts
  // the marker and then zeros, L+16 bits in all, before its capture, and its
  // answer carries the result.
  open_cleared :
  assert property (@(posedge clk) disable iff (!rst_n)
      answer_valid_o && !answer_o.refused && answer_o.cmd inside {LCH_OPEN_ALL, LCH_OPEN_NEW, LCH_OPEN} |->
      cleared_q);

  probe_stream :
  assert property (@(posedge clk) disable iff (!rst_n) probing && chain_en_o |->
      chain_si_o == (shifts_q < COUNT_W'(MARKER_W) && CHAIN_MARKER[shifts_q[3:0]]));

  probe_after_clear :
  assert property (@(posedge clk) disable iff (!rst_n) probing && chain_en_o |-> cleared_q);

  probe_length :
  assert property (@(posedge clk) disable iff (!rst_n) capture_sent |-> shifts_q == expected && cleared_q);

  open_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
      answer_valid_o && !answer_o.refused && answer_o.cmd inside {LCH_OPEN_ALL, LCH_OPEN_NEW} |->
      captured_q && answer_o.marker_ok == probe_ok_q);

  plain_open_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
      answer_valid_o && !answer_o.refused && answer_o.cmd == LCH_OPEN |-> answer_o.marker_ok);

  assert property (@(posedge clk) disable iff (!rst_n)
      mg_valid_o |-> mg_op_o inside {MG_CAPTURE_ALL, MG_CAPTURE_NEW, MG_UPDATE, MG_COMMIT, MG_CLEAR_SHADOW});

  // Every link shift that leaves the chain goes upstream in the next cycle,
  // and a length check shift never does.
  assert property (@(posedge clk) disable iff (!rst_n) out_valid_o == ($past(chain_en_o) && !probing_q));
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
