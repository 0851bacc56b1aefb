// Assertions on the march engine's section handshake and operation stream.
module tj_march_chk
  import tj_pkg::*;
#(
    parameter int FIRST_OP_DELAY = 4
) (
    input logic                       clk,
    input logic                       rst_n,
    input march_elem_t [ELEMENTS-1:0] elem,
    input section_t    [         2:0] sections,
    input logic                       start,
    input section_e                   section,
    input logic                       row_map,
    // Only the geometry fields of the entry are checked.
    /* verilator lint_off UNUSEDSIGNAL */
    input type_entry_t                entry,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                       abort,
    input logic                       hold,
    input logic                       busy,
    input logic                       done,
    input logic                       op_valid,
    input logic                       op_write,
    input logic                       op_compare,
    input logic        [  ADDR_W-1:0] op_addr,
    input logic                       walk_end,
    input logic                       next_valid,
    input logic                       fetch_more
);

  // EXPECTED SLOT PATTERN
  // Every element takes a known number of cycles (operations times addresses, or the pause count), so the
  // cycles of a section are tracked here by length alone, independent of the address walk.
  typedef enum logic [2:0] {
    TRACK_IDLE,
    TRACK_LEAD,
    TRACK_RUN,
    TRACK_TAIL,
    TRACK_ABORT
  } track_e;

  track_e                   track_q;
  int unsigned              lead_left_q;
  int unsigned              cycles_left_q;
  logic        [ELEM_W-1:0] element_q;
  logic        [ELEM_W-1:0] last_q;
  int unsigned              rows_q;
  int unsigned              cols_q;
  logic        [       3:0] addr_bits_q;
  logic                     row_map_q;
  logic        [       2:0] col_bits_q;
  logic                     col_high_q;
  logic                     entering_q;
  section_t                 chosen;
  march_elem_t              running;
  logic                     start_accept;
  logic                     hold_q;  // hold of the walk cycle behind the outputs

  assign start_accept = start & ~busy;
  assign chosen = sections[section];
  assign running = elem[element_q];

  // One port row per physical spare row in a spare-row map pass
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic int unsigned rows_of(type_entry_t geometry, logic spare_map);
    logic [2:0] spare_row_count;
    spare_row_count = geometry.spare_rows >> geometry.row_seg_bits;
    if (spare_map) begin
      return int'(spare_row_count);
    end
    return 1 << (geometry.addr_bits - 4'(geometry.col_bits));
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Port row of an operation address, for the spare-row map range
  function automatic int unsigned port_row_of(logic [ADDR_W-1:0] address);
    int unsigned row_bits;
    row_bits = int'(addr_bits_q) - int'(col_bits_q);
    if (col_high_q) begin
      return int'(address) & ((1 << row_bits) - 1);
    end
    return int'(address) >> col_bits_q;
  endfunction

  function automatic int unsigned cycles_of(march_elem_t element, int unsigned rows, int unsigned cols);
    if (element.pause) begin
      return int'(pause_cycles_of(element));
    end
    return int'(element.op_count) * rows * cols;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_q <= 1'b0;
    end else begin
      hold_q <= hold;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      track_q    <= TRACK_IDLE;
      entering_q <= 1'b0;
    end else begin
      entering_q <= 1'b0;
      if (start_accept) begin
        track_q     <= TRACK_LEAD;
        lead_left_q <= FIRST_OP_DELAY - 1;
        element_q   <= chosen.first;
        last_q      <= chosen.last;
        cols_q      <= 1 << entry.col_bits;
        rows_q      <= rows_of(entry, row_map);
        addr_bits_q <= entry.addr_bits;
        row_map_q   <= row_map;
        col_bits_q  <= entry.col_bits;
        col_high_q  <= entry.col_high;
      end else if (abort && busy) begin
        track_q <= TRACK_ABORT;
      end else begin
        unique case (track_q)
          TRACK_LEAD: begin
            if (lead_left_q == 1) begin
              track_q       <= TRACK_RUN;
              entering_q    <= 1'b1;
              cycles_left_q <= cycles_of(elem[element_q], rows_q, cols_q);
            end else begin
              lead_left_q <= lead_left_q - 1;
            end
          end
          // a held cycle of a march element issues nothing and counts nothing
          TRACK_RUN: begin
            if (!hold_q || running.pause) begin
              if (cycles_left_q > 1) begin
                cycles_left_q <= cycles_left_q - 1;
              end else if (element_q == last_q) begin
                track_q <= TRACK_TAIL;
              end else begin
                element_q     <= element_q + ELEM_W'(1);
                entering_q    <= 1'b1;
                cycles_left_q <= cycles_of(elem[element_q+ELEM_W'(1)], rows_q, cols_q);
              end
            end
          end
          default: track_q <= TRACK_IDLE;
        endcase
      end
    end
  end

  // ENVIRONMENT
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !busy);
  a_section_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_accept |-> section inside {SEC_SPARE, SEC_ARRAY, SEC_VERIFY});
  a_row_map_rows :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_accept && row_map |-> entry.spare_rows != 3'd0 && entry.spare_rows <= 3'(MAX_SPARE_ROWS)
      && entry.row_seg_bits <= 2'(MAX_ROW_SEG_BITS) && (entry.spare_rows >> entry.row_seg_bits) != 3'd0);
  a_section_order :
  assert property (@(posedge clk) disable iff (!rst_n) start_accept |-> chosen.first <= chosen.last);
  a_pause_legal :
  assert property (@(posedge clk) disable iff (!rst_n) entering_q && running.pause |-> pause_cycles_of(running) != '0);
  a_march_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      entering_q && !running.pause |-> running.op_count != 3'd0 && running.op_count <= 3'(MAX_OPS)
      && running.reserved == '0);

  // HANDSHAKE
  a_busy_rise :
  assert property (@(posedge clk) disable iff (!rst_n) start_accept |=> busy);
  a_busy_fall :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(busy) && $past(rst_n) |-> done);
  a_done_idle :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> !busy);
  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) done |=> !done);
  a_done_expected :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> track_q == TRACK_TAIL || track_q == TRACK_ABORT);

  // OPERATION STREAM
  a_op_busy :
  assert property (@(posedge clk) disable iff (!rst_n) op_valid |-> busy);
  a_op_kind :
  assert property (@(posedge clk) disable iff (!rst_n) !(op_write && op_compare));
  a_op_one_kind :
  assert property (@(posedge clk) disable iff (!rst_n) op_valid |-> op_write || op_compare);
  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) !op_valid |-> !op_write && !op_compare);
  a_op_range :
  assert property (@(posedge clk) disable iff (!rst_n) op_valid |-> (32'(op_addr) >> addr_bits_q) == 0);
  a_row_map_range :
  assert property (@(posedge clk) disable iff (!rst_n) op_valid && row_map_q |-> port_row_of(op_addr) < rows_q);
  a_lead_idle :
  assert property (@(posedge clk) disable iff (!rst_n) track_q == TRACK_LEAD |-> !op_valid && !done);
  a_no_gap :
  assert property (@(posedge clk) disable iff (!rst_n) track_q == TRACK_RUN && !running.pause && !hold_q |-> op_valid);
  a_hold_gap :
  assert property (@(posedge clk) disable iff (!rst_n) track_q == TRACK_RUN && !running.pause && hold_q |-> !op_valid);
  a_pause_exact :
  assert property (@(posedge clk) disable iff (!rst_n) track_q == TRACK_RUN && running.pause |-> !op_valid);
  a_tail_done :
  assert property (@(posedge clk) disable iff (!rst_n) track_q == TRACK_TAIL |-> done && !op_valid);
  a_abort_stop :
  assert property (@(posedge clk) disable iff (!rst_n) track_q == TRACK_ABORT |-> done && !op_valid);

  // PREFETCH
  a_next_ready :
  assert property (@(posedge clk) disable iff (!rst_n) walk_end |-> next_valid || !fetch_more);

endmodule

bind tj_march tj_march_chk u_march_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .elem      (elem_i),
    .sections  (section_i),
    .start     (ctl.start),
    .section   (ctl.section),
    .row_map   (ctl.row_map),
    .entry     (ctl.entry),
    .abort     (ctl.abort),
    .hold      (ctl.hold),
    .busy      (ctl.busy),
    .done      (ctl.done),
    .op_valid  (ctl.op_valid),
    .op_write  (ctl.op_write),
    .op_compare(ctl.op_compare),
    .op_addr   (ctl.op_addr),
    .walk_end  (walk_end),
    .next_valid(next_valid_q),
    .fetch_more(fetch_more_q)
);
