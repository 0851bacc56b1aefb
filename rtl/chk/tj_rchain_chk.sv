// Bound assertions of the repair chain controller.
module tj_rchain_chk
  import tj_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic                     req,
    input logic                     busy,
    input logic                     ack,
    input logic                     open,
    input logic                     len_restart,
    input logic                     boot_sel_i,
    input logic                     chain_en_o,
    input logic                     mg_valid_o,
    input mg_op_e                   mg_op_o,
    input logic   [   MARKER_W-1:0] window_q,
    input logic   [CHAIN_LEN_W-1:0] load_len_q
);

  // SHIFTS OF ONE LOAD
  logic [CHAIN_LEN_W:0] shifts_q;
  logic [CHAIN_LEN_W:0] load_limit;

  assign load_limit = (CHAIN_LEN_W + 1)'(load_len_q) + (CHAIN_LEN_W + 1)'(MARKER_W);

  always_ff @(posedge clk) begin
    if (!rst_n || len_restart) begin
      shifts_q <= '0;
    end else if (chain_en_o && !boot_sel_i) begin
      shifts_q <= shifts_q + 1'b1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) shifts_q <= load_limit);

  // The update follows a marker seen exactly after the computed length.
  assert property (@(posedge clk) disable iff (!rst_n) mg_valid_o && mg_op_o == MG_UPDATE |-> $past(
      window_q == CHAIN_MARKER
  ) && shifts_q == load_limit);

  assert property (@(posedge clk) disable iff (!rst_n)
      mg_valid_o |-> mg_op_o inside {MG_CAPTURE_ALL, MG_CAPTURE_NEW, MG_UPDATE});

  // HANDSHAKE
  assert property (@(posedge clk) disable iff (!rst_n) req |-> !busy);
  assert property (@(posedge clk) disable iff (!rst_n) ack |=> !ack);
  assert property (@(posedge clk) disable iff (!rst_n) ack |-> $past(busy));
  assert property (@(posedge clk) disable iff (!rst_n) chain_en_o && !boot_sel_i |-> busy);
  assert property (@(posedge clk) disable iff (!rst_n) open && !busy |-> shifts_q >= (CHAIN_LEN_W + 1)'(MARKER_W));

endmodule

bind tj_rchain tj_rchain_chk u_rchain_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .req        (access.req),
    .busy       (access.busy),
    .ack        (access.ack),
    .open       (access.open),
    .len_restart(len_restart),
    .boot_sel_i (boot_sel_i),
    .chain_en_o (chain_en_o),
    .mg_valid_o (mg_valid_o),
    .mg_op_o    (mg_op_o),
    .window_q   (window_q),
    .load_len_q (load_len_q)
);
