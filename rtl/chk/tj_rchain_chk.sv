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
    input logic                          idle_o,
    input logic                          open_o,
    input logic                          chain_en_o,
    input logic                          chain_so_i,
    input logic                          out_valid_o,
    input logic                          out_data_o,
    input logic                          mg_valid_o,
    input mg_op_e                        mg_op_o,
    input logic        [CHAIN_LEN_W-1:0] length_q
);

  // INDEPENDENT SHIFT COUNT AND OUT-STREAM WINDOW
  logic [CHAIN_LEN_W:0] shifts_q;
  logic [MARKER_W-1:0] last_out_q;
  logic open_command;

  assign open_command = cmd_valid_i && !refuse_i && cmd_i inside {LCH_OPEN_ALL, LCH_OPEN_NEW, LCH_OPEN};

  always_ff @(posedge clk) begin
    if (!rst_n || open_command) begin
      shifts_q <= '0;
    end else if (chain_en_o && shifts_q != '1) begin
      shifts_q <= shifts_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_out_q <= '0;
    end else if (out_valid_o) begin
      last_out_q <= {out_data_o, last_out_q[MARKER_W-1:1]};
    end
  end

  // The update follows exactly L+16 shifts whose last 16 bits out were the
  // marker. The out register lags the chain by one cycle and the update two
  // cycles behind the check, so both views have settled by then.
  assert property (@(posedge clk) disable iff (!rst_n) mg_valid_o && mg_op_o == MG_UPDATE |->
      last_out_q == CHAIN_MARKER && shifts_q == (CHAIN_LEN_W + 1)'(length_q) + (CHAIN_LEN_W + 1)'(MARKER_W));

  assert property (@(posedge clk) disable iff (!rst_n)
      mg_valid_o |-> mg_op_o inside {MG_CAPTURE_ALL, MG_CAPTURE_NEW, MG_UPDATE, MG_COMMIT});

  // Every bit that leaves the chain goes upstream in the next cycle.
  assert property (@(posedge clk) disable iff (!rst_n) out_valid_o == $past(chain_en_o));
  assert property (@(posedge clk) disable iff (!rst_n) out_valid_o |-> out_data_o == $past(chain_so_i));

  // No shift meets a management command on its way to the collars.
  assert property (@(posedge clk) disable iff (!rst_n) mg_valid_o |-> !chain_en_o);
  assert property (@(posedge clk) disable iff (!rst_n) mg_valid_o |=> !chain_en_o);
  assert property (@(posedge clk) disable iff (!rst_n) mg_valid_o |=> ##1 !chain_en_o);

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
    .idle_o        (idle_o),
    .open_o        (open_o),
    .chain_en_o    (chain_en_o),
    .chain_so_i    (chain_so_i),
    .out_valid_o   (out_valid_o),
    .out_data_o    (out_data_o),
    .mg_valid_o    (mg_valid_o),
    .mg_op_o       (mg_op_o),
    .length_q      (length_q)
);
