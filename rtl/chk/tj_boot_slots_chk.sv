// Bound assertions of the loader's slot buffers and shift sequence.
module tj_boot_slots_chk
  import tj_pkg::*;
  import tj_boot_pkg::*;
#(
    parameter int N_CLUSTERS = 2,
    parameter int N_MEMS = 4,
    parameter int FIELD_W = ROW_ENTRY_MAX,
    parameter int HOLD = 4
) (
    input logic                                         clk,
    input logic                                         rst_n,
    input logic                                         sel_valid_q,
    input logic                                         dec_valid_q,
    input logic                                         put_valid_q,
    input logic                                         put_apply,
    input logic [         SEG_POS_W-1:0]                put_at_q,
    input logic [         SEG_POS_W-1:0]                put_rem_q,
    input logic [           FIELD_W-1:0]                put_mask_q,
    input logic                                         slot_begin,
    input logic [            SLOT_W-1:0]                fill_q,
    input logic                                         go_i,
    input logic [        N_CLUSTERS-1:0][SEG_POS_W-1:0] rem_q,
    input logic [$clog2(MARKER_W+1)-1:0]                marker_q,
    input logic [        N_CLUSTERS-1:0]                shift_o,
    input logic [              HOLD-1:0]                hold_valid_q,
    input logic [              HOLD-1:0]                hold_apply,
    input logic [              HOLD-1:0][SEG_POS_W-1:0] hold_at_q,
    input logic [              HOLD-1:0][SEG_POS_W-1:0] hold_rem_q
);

  localparam int WIDE_W = SEG_MAX + (1 << SEG_POS_W);

  logic [WIDE_W-1:0] wide_mask;

  assign wide_mask = WIDE_W'(put_mask_q) << put_at_q;

  // STAGING
  // A field is written inside its slot buffer and above the bits of the slot
  // still being shifted out.
  a_write_inside :
  assert property (@(posedge clk) disable iff (!rst_n) put_apply |-> wide_mask < (WIDE_W'(1) << SEG_MAX));

  a_write_above :
  assert property (@(posedge clk) disable iff (!rst_n) put_apply |-> put_at_q >= put_rem_q);

  for (genvar h = 0; h < HOLD; h++) begin : g_hold
    a_hold_above :
    assert property (@(posedge clk) disable iff (!rst_n) hold_apply[h] |-> hold_at_q[h] >= hold_rem_q[h]);
  end

  // A held record is written at the latest in the cycle its slot begins.
  a_hold_drained :
  assert property (@(posedge clk) disable iff (!rst_n) slot_begin |-> (hold_valid_q & ~hold_apply) == '0);

  a_fill_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(fill_q) <= N_MEMS);

  // SEQUENCE
  a_begin_drained :
  assert property (@(posedge clk) disable iff (!rst_n) slot_begin |-> !sel_valid_q && !dec_valid_q && !put_valid_q && go_i);

  a_marker_alone :
  assert property (@(posedge clk) disable iff (!rst_n) marker_q != '0 |-> rem_q == '0);

  // Every cluster has bits to shift when its slot begins, so no slot is empty.
  a_slot_starts :
  assert property (@(posedge clk) disable iff (!rst_n) slot_begin |=> rem_q != '0);

  a_shift_after_go :
  assert property (@(posedge clk) disable iff (!rst_n) shift_o != '0 |-> $past(go_i));

  a_shift_paced :
  assert property (@(posedge clk) disable iff (!rst_n) shift_o != '0 |=> shift_o == '0);

endmodule

bind tj_boot_slots tj_boot_slots_chk #(
    .N_CLUSTERS(N_CLUSTERS),
    .N_MEMS    (N_MEMS),
    .FIELD_W   (FIELD_W),
    .HOLD      (HOLD)
) u_boot_slots_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .sel_valid_q (sel_valid_q),
    .dec_valid_q (dec_valid_q),
    .put_valid_q (put_valid_q),
    .put_apply   (put_apply),
    .put_at_q    (put_at_q),
    .put_rem_q   (put_rem_q),
    .put_mask_q  (put_mask_q),
    .slot_begin  (slot_begin),
    .fill_q      (fill_q),
    .go_i        (go_i),
    .rem_q       (rem_q),
    .marker_q    (marker_q),
    .shift_o     (shift_o),
    .hold_valid_q(hold_valid_q),
    .hold_apply  (hold_apply),
    .hold_at_q   (hold_at_q),
    .hold_rem_q  (hold_rem_q)
);
