// Microcoded march engine that turns one program section into a gap-free operation stream.
module tj_march
  import tj_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input march_elem_t [ELEMENTS-1:0] elem_i,
    input background_t [BACKGROUNDS-1:0] bg_i,
    input section_t [2:0] section_i,
    tj_march_if.march ctl
);

  // Setup, fetch, walk and output register put the first operation four cycles after a start.

  // ELEMENT AS HELD BETWEEN FETCH AND WALK
  typedef struct packed {
    logic                    pause;
    logic [MAX_OPS-1:0][1:0] ops;
    logic [2:0]              op_count;
    logic                    op_single;
    logic                    down;
    logic                    fast_col;
    background_t             background;
  } walk_element_t;

  typedef struct packed {
    walk_element_t      walk;
    logic [PAUSE_W-1:0] pause_cycles;
    logic               pause_single;  // exactly one idle cycle
  } element_t;

  // SECTION CONTROL
  logic                         start_accept;
  logic                         abort_accept;
  logic                         busy_q;
  logic                         done_q;
  logic                         row_map_q;
  type_entry_t                  entry_q;
  section_t                     selected_section;
  logic          [  ELEM_W-1:0] fetch_index_q;
  logic          [  ELEM_W-1:0] last_index_q;
  logic                         fetch_more_q;

  // SECTION GEOMETRY
  logic          [         3:0] row_bits;
  logic          [   ROW_W-1:0] row_mask;
  logic          [   ROW_W-1:0] row_max;
  logic          [         2:0] spare_row_count;  // physical spare rows, Rs/S
  logic          [COLSEL_W-1:0] col_max;
  logic          [         3:0] row_bits_q;
  logic          [         2:0] col_bits_q;
  logic                         col_high_q;
  logic          [   ROW_W-1:0] row_key_q;  // zero in a spare-row map pass
  logic          [   ROW_W-1:0] row_max_q;
  logic          [   ROW_W-1:0] row_second_last_q;  // row before the last of an up walk
  logic                         row_single_q;
  logic          [COLSEL_W-1:0] col_max_q;
  logic          [COLSEL_W-1:0] col_second_last_q;
  logic                         col_single_q;

  // FETCH STAGE
  march_elem_t                  fetch_element;
  background_t                  fetch_background;
  logic          [         2:0] fetch_op_count;
  logic          [ PAUSE_W-1:0] fetch_pause_cycles;
  element_t                     fetch_decoded;
  logic                         fetch;
  element_t                     next_q;
  logic                         next_valid_q;

  // WALK STAGE
  walk_element_t                current_q;
  logic                         walk_valid_q;
  logic                         walk_end;
  logic                         walk_take;
  logic                         finish_q;
  logic                         march_step;
  logic                         address_step;
  logic          [         2:0] op_index_q;
  logic                         op_last_q;
  logic          [ PAUSE_W-1:0] pause_left_q;
  logic                         pause_last_q;
  logic          [   ROW_W-1:0] row_q;
  logic                         row_last_q;
  logic                         row_advance;
  logic          [   ROW_W-1:0] row_start;
  logic          [   ROW_W-1:0] row_step;
  logic          [   ROW_W-1:0] row_second_last;
  logic          [COLSEL_W-1:0] col_q;
  logic                         col_last_q;
  logic                         col_advance;
  logic          [COLSEL_W-1:0] col_start;
  logic          [COLSEL_W-1:0] col_step;
  logic          [COLSEL_W-1:0] col_second_last;

  // OUTPUT STAGE
  march_op_e                    op;
  logic                         issue;
  logic                         invert;
  logic          [   ROW_W-1:0] port_row;
  logic          [  ADDR_W-1:0] address;
  logic                         op_valid_q;
  logic                         op_write_q;
  logic                         op_compare_q;
  logic          [  ADDR_W-1:0] op_addr_q;
  logic          [  TILE_W-1:0] op_tile_q;

  // START AND ABORT
  assign start_accept = ctl.start & ~busy_q;
  assign abort_accept = ctl.abort & busy_q;

  always_comb begin
    case (ctl.section)
      SEC_SPARE: selected_section = section_i[SEC_SPARE];
      SEC_ARRAY: selected_section = section_i[SEC_ARRAY];
      default:   selected_section = section_i[SEC_VERIFY];
    endcase
  end

  always_ff @(posedge clk) begin
    if (start_accept) begin
      row_map_q <= ctl.row_map;
      entry_q   <= ctl.entry;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      done_q <= 1'b0;
    end else begin
      done_q <= finish_q | abort_accept;
      if (start_accept) begin
        busy_q <= 1'b1;
      end else if (finish_q || abort_accept) begin
        busy_q <= 1'b0;
      end
    end
  end

  // GEOMETRY
  // A spare-row map pass walks one port row per physical spare row. The cluster never starts one on a
  // type without spare rows. Should one come, it walks row 0 only.
  assign row_bits = row_bits_of(entry_q);
  assign row_mask = ROW_W'((32'd1 << row_bits) - 32'd1);
  assign col_max = COLSEL_W'((32'd1 << entry_q.col_bits) - 32'd1);

  assign spare_row_count = entry_q.spare_rows >> entry_q.row_seg_bits;

  always_comb begin
    row_max = row_mask;
    if (row_map_q) begin
      row_max = (spare_row_count == 3'd0) ? '0 : ROW_W'(spare_row_count - 3'd1);
    end
  end

  always_ff @(posedge clk) begin
    row_bits_q   <= row_bits;
    col_bits_q   <= entry_q.col_bits;
    col_high_q   <= entry_q.col_high;
    row_key_q    <= row_map_q ? '0 : entry_q.row_key & row_mask;
    row_max_q    <= row_max;
    row_second_last_q <= row_max - ROW_W'(1);
    row_single_q <= row_max == '0;
    col_max_q    <= col_max;
    col_second_last_q <= col_max - COLSEL_W'(1);
    col_single_q <= col_max == '0;
  end

  // ELEMENT FETCH
  // Op counts outside 1..6 and a pause count of zero are rejected at run start. They are clamped here so
  // the walk always ends.
  assign fetch_element = elem_i[fetch_index_q];
  assign fetch_background = bg_i[fetch_element.background];
  assign fetch_pause_cycles = pause_cycles_of(fetch_element);

  always_comb begin
    fetch_op_count = fetch_element.op_count;
    if (fetch_element.op_count == 3'd0) begin
      fetch_op_count = 3'd1;
    end else if (fetch_element.op_count > 3'(MAX_OPS)) begin
      fetch_op_count = 3'(MAX_OPS);
    end
  end

  always_comb begin
    fetch_decoded.walk.pause      = fetch_element.pause;
    fetch_decoded.walk.ops        = fetch_element.ops;
    fetch_decoded.walk.op_count   = fetch_op_count;
    fetch_decoded.walk.op_single  = fetch_op_count == 3'd1;
    fetch_decoded.walk.down       = fetch_element.down;
    fetch_decoded.walk.fast_col   = fetch_element.fast_col;
    fetch_decoded.walk.background = fetch_background;
    fetch_decoded.pause_cycles    = fetch_pause_cycles;
    fetch_decoded.pause_single    = fetch_pause_cycles <= PAUSE_W'(1);
  end

  assign fetch = fetch_more_q & (~next_valid_q | walk_take);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetch_index_q <= '0;
      last_index_q  <= '0;
      fetch_more_q  <= 1'b0;
      next_valid_q  <= 1'b0;
    end else if (start_accept) begin
      fetch_index_q <= selected_section.first;
      last_index_q  <= selected_section.last;
      fetch_more_q  <= 1'b1;
      next_valid_q  <= 1'b0;
    end else if (abort_accept) begin
      fetch_more_q <= 1'b0;
      next_valid_q <= 1'b0;
    end else begin
      if (fetch) begin
        fetch_index_q <= fetch_index_q + ELEM_W'(1);
        fetch_more_q  <= fetch_index_q != last_index_q;
      end
      next_valid_q <= fetch | (next_valid_q & ~walk_take);
    end
  end

  always_ff @(posedge clk) begin
    if (fetch) begin
      next_q <= fetch_decoded;
    end
  end

  // ELEMENT HANDOVER
  // The next element waits fully decoded, so its first operation follows the last one of the current
  // element in the next cycle whatever the change of direction, order or background.
  assign walk_end  = walk_valid_q & (current_q.pause ? pause_last_q : op_last_q & row_last_q & col_last_q & ~ctl.hold);
  assign walk_take = next_valid_q & (~walk_valid_q | walk_end);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk_valid_q <= 1'b0;
      finish_q     <= 1'b0;
    end else if (start_accept || abort_accept) begin
      walk_valid_q <= 1'b0;
      finish_q     <= 1'b0;
    end else begin
      walk_valid_q <= walk_take | (walk_valid_q & ~walk_end);
      finish_q     <= walk_end & ~next_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (walk_take) begin
      current_q <= next_q.walk;
    end
  end

  // OPERATION AND PAUSE COUNTERS
  assign march_step   = walk_valid_q & ~current_q.pause & ~ctl.hold;
  assign address_step = march_step & op_last_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      op_index_q   <= '0;
      op_last_q    <= 1'b0;
      pause_left_q <= '0;
      pause_last_q <= 1'b0;
    end else if (walk_take) begin
      op_index_q   <= '0;
      op_last_q    <= next_q.walk.op_single;
      pause_left_q <= next_q.pause_cycles;
      pause_last_q <= next_q.pause_single;
    end else begin
      if (march_step) begin
        if (op_last_q) begin
          op_index_q <= '0;
          op_last_q  <= current_q.op_single;
        end else begin
          op_index_q <= op_index_q + 3'd1;
          op_last_q  <= op_index_q + 3'd2 == current_q.op_count;
        end
      end
      if (walk_valid_q && current_q.pause) begin
        pause_left_q <= pause_left_q - PAUSE_W'(1);
        pause_last_q <= pause_left_q == PAUSE_W'(2);
      end
    end
  end

  // ADDRESS COUNTERS
  // Each counter keeps a flag for sitting on its final value, and the flag for the following value is
  // compared against the last value but one, so no increment feeds a compare in the same cycle.
  assign row_advance = current_q.fast_col ? address_step & col_last_q : address_step;
  assign col_advance = current_q.fast_col ? address_step : address_step & row_last_q;

  assign row_start = current_q.down ? row_max_q : '0;
  assign row_step = current_q.down ? row_q - ROW_W'(1) : row_q + ROW_W'(1);
  assign row_second_last = current_q.down ? ROW_W'(1) : row_second_last_q;
  assign col_start = current_q.down ? col_max_q : '0;
  assign col_step = current_q.down ? col_q - COLSEL_W'(1) : col_q + COLSEL_W'(1);
  assign col_second_last = current_q.down ? COLSEL_W'(1) : col_second_last_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row_q      <= '0;
      row_last_q <= 1'b0;
      col_q      <= '0;
      col_last_q <= 1'b0;
    end else if (walk_take) begin
      row_q      <= next_q.walk.down ? row_max_q : '0;
      row_last_q <= row_single_q;
      col_q      <= next_q.walk.down ? col_max_q : '0;
      col_last_q <= col_single_q;
    end else begin
      if (row_advance) begin
        row_q      <= row_last_q ? row_start : row_step;
        row_last_q <= row_last_q ? row_single_q : row_q == row_second_last;
      end
      if (col_advance) begin
        col_q      <= col_last_q ? col_start : col_step;
        col_last_q <= col_last_q ? col_single_q : col_q == col_second_last;
      end
    end
  end

  // SCRAMBLE AND DATA
  assign op = march_op_e'(current_q.ops[op_index_q]);
  assign issue = march_step & ~abort_accept;
  assign invert = (current_q.background.invert_odd_row & row_q[0]) ^ (current_q.background.invert_odd_col & col_q[0]) ^
      (op == OP_R1 || op == OP_W1);
  assign port_row = row_q ^ row_key_q;

  always_comb begin
    if (col_high_q) begin
      address = (ADDR_W'(col_q) << row_bits_q) | ADDR_W'(port_row);
    end else begin
      address = (ADDR_W'(port_row) << col_bits_q) | ADDR_W'(col_q);
    end
  end

  // OUTPUT REGISTERS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      op_valid_q   <= 1'b0;
      op_write_q   <= 1'b0;
      op_compare_q <= 1'b0;
      op_addr_q    <= '0;
      op_tile_q    <= '0;
    end else begin
      op_valid_q   <= issue;
      op_write_q   <= issue & (op == OP_W0 || op == OP_W1);
      op_compare_q <= issue & (op == OP_R0 || op == OP_R1);
      if (issue) begin
        op_addr_q <= address;
        op_tile_q <= current_q.background.tile ^ {TILE_W{invert}};
      end
    end
  end

  assign ctl.busy       = busy_q;
  assign ctl.done       = done_q;
  assign ctl.op_valid   = op_valid_q;
  assign ctl.op_write   = op_write_q;
  assign ctl.op_compare = op_compare_q;
  assign ctl.op_addr    = op_addr_q;
  assign ctl.op_tile    = op_tile_q;

endmodule
