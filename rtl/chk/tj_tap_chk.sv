// Assertions on the TAP state machine, the instruction register and tdo.
module tj_tap_chk (
    input logic       tck,
    input logic       trst_n,
    input logic       tms,
    input logic       tdo,
    input logic       tdo_en,
    input logic [3:0] state_q,
    input logic [3:0] ir_q
);

  localparam logic [3:0] TEST_LOGIC_RESET = 4'h0;
  localparam logic [3:0] SHIFT_DR = 4'h4;
  localparam logic [3:0] SHIFT_IR = 4'hB;
  localparam logic [3:0] IR_IDCODE = 4'h1;

  // RESET SEEN
  // reset_seen stays set from TRST until the next rising edge, so a property
  // that spans an asynchronous reset between two edges is not judged.
  logic tdo_at_rise;
  logic reset_seen;
  logic tck_off;

  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      tdo_at_rise <= 1'b0;
      reset_seen  <= 1'b1;
    end else begin
      tdo_at_rise <= tdo;
      reset_seen  <= 1'b0;
    end
  end

  assign tck_off = !trst_n || reset_seen;

  // TMS HISTORY
  // Five rising edges with tms high reach Test-Logic-Reset from any state.
  logic [4:0] tms_high;

  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      tms_high <= '0;
    end else begin
      tms_high <= {tms_high[3:0], tms};
    end
  end

  a_five_tms_reset :
  assert property (@(posedge tck) disable iff (tck_off) tms_high == '1 |-> state_q == TEST_LOGIC_RESET)
  else $error("tj_tap_chk: five TMS highs did not reach Test-Logic-Reset");

  a_reset_selects_idcode :
  assert property (@(posedge tck) disable iff (tck_off) state_q == TEST_LOGIC_RESET |=> ir_q == IR_IDCODE)
  else $error("tj_tap_chk: Test-Logic-Reset left an instruction other than IDCODE");

  // TDO
  // tdo_en follows the state from the falling edge, so it matches at every rising edge.
  a_tdo_en_in_shift :
  assert property (@(posedge tck) disable iff (tck_off) tdo_en == (state_q == SHIFT_DR || state_q == SHIFT_IR))
  else $error("tj_tap_chk: tdo_en does not match the shift states");

  a_tdo_quiet :
  assert property (@(posedge tck) disable iff (tck_off) !tdo_en |-> !tdo)
  else $error("tj_tap_chk: tdo moves while not driven");

  // tdo must hold from each rising edge to the next falling edge
  a_tdo_on_falling_edge :
  assert property (@(negedge tck) disable iff (tck_off) tdo == tdo_at_rise)
  else $error("tj_tap_chk: tdo changed while tck was high");

endmodule

bind tj_tap tj_tap_chk u_tap_chk (
    .tck    (tck),
    .trst_n (trst_n),
    .tms    (tms),
    .tdo    (tdo),
    .tdo_en (tdo_en),
    .state_q(state_q),
    .ir_q   (ir_q)
);
