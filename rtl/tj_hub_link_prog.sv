// Program copy of one cluster: which elements, backgrounds and ranges still have to be sent.
module tj_hub_link_prog
  import tj_pkg::*;
  import tj_hub_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
           tj_prog_if.march                    prog,
    input  logic                               mark_all_i,      // one cycle, the link has just become ready
    // next item to send
    output logic                               item_valid_o,
    output down_op_e                           item_op_o,
    output logic            [DN_PAYLOAD_W-1:0] item_payload_o,
    output logic                               item_two_o,
    input  logic                               item_taken_i,    // one cycle, the item leaves
    output logic                               clean_o          // every change has been sent
);

  logic [   ELEMENTS-1:0] elem_dirty_q;
  logic [BACKGROUNDS-1:0] bg_dirty_q;
  logic                   sections_dirty_q;

  // PICK
  // Section ranges first, then backgrounds, then elements, lowest index first.
  logic [     ELEM_W-1:0] elem_pick;
  logic [       BG_W-1:0] bg_pick;

  always_comb begin
    elem_pick = '0;
    for (int e = ELEMENTS - 1; e >= 0; e--) begin
      if (elem_dirty_q[e]) begin
        elem_pick = ELEM_W'(e);
      end
    end
    bg_pick = '0;
    for (int b = BACKGROUNDS - 1; b >= 0; b--) begin
      if (bg_dirty_q[b]) begin
        bg_pick = BG_W'(b);
      end
    end
  end

  dn_elem_t     elem_msg;
  dn_bg_t       bg_msg;
  dn_sections_t sections_msg;

  assign elem_msg     = '{elem: prog.elem[elem_pick], index: elem_pick};
  assign bg_msg       = '{bg: prog.bg[bg_pick], index: bg_pick};
  assign sections_msg = '{section: prog.section};

  always_comb begin
    item_valid_o   = 1'b1;
    item_two_o     = 1'b1;
    item_op_o      = DN_ELEM;
    item_payload_o = DN_PAYLOAD_W'(elem_msg);
    if (sections_dirty_q) begin
      item_two_o     = 1'b0;
      item_op_o      = DN_SECTIONS;
      item_payload_o = DN_PAYLOAD_W'(sections_msg);
    end else if (bg_dirty_q != '0) begin
      item_op_o      = DN_BG;
      item_payload_o = DN_PAYLOAD_W'(bg_msg);
    end else if (elem_dirty_q == '0) begin
      item_valid_o = 1'b0;
    end
  end

  assign clean_o = !sections_dirty_q && bg_dirty_q == '0 && elem_dirty_q == '0;

  // DIRTY FLAGS
  // A write in the cycle its item leaves keeps the flag set, so the new value
  // follows.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      elem_dirty_q     <= '0;
      bg_dirty_q       <= '0;
      sections_dirty_q <= 1'b0;
    end else begin
      if (item_taken_i) begin
        if (sections_dirty_q) begin
          sections_dirty_q <= 1'b0;
        end else if (bg_dirty_q != '0) begin
          bg_dirty_q[bg_pick] <= 1'b0;
        end else begin
          elem_dirty_q[elem_pick] <= 1'b0;
        end
      end

      if (prog.wr_elem) begin
        elem_dirty_q[prog.wr_index] <= 1'b1;
      end
      if (prog.wr_bg) begin
        bg_dirty_q[prog.wr_index[BG_W-1:0]] <= 1'b1;
      end
      if (prog.wr_sections) begin
        sections_dirty_q <= 1'b1;
      end
      if (mark_all_i) begin
        elem_dirty_q     <= '1;
        bg_dirty_q       <= '1;
        sections_dirty_q <= 1'b1;
      end
    end
  end

endmodule
