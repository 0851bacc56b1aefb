// MARCH ENGINE PREDICTION
class tj_march_model;

  function bit [TILE_W-1:0] tile_at(background_t bg, int row, int col);
    bit flip = (bg.invert_odd_row & row[0]) ^ (bg.invert_odd_col & col[0]);
    return bg.tile ^ {TILE_W{flip}};
  endfunction

  // Physical rows walked by a pass: port rows 0 to Rs/S - 1 in a row-map pass, otherwise every
  // row. Physical spare row p then replaces port row p with every element in its own slot.
  function int walk_rows(type_entry_t e, bit row_map);
    return row_map ? spare_row_count(e) : row_count(e);
  endfunction

  function int op_count_of(march_elem_t elem);
    return int'(elem.op_count) > MAX_OPS ? MAX_OPS : int'(elem.op_count);
  endfunction

  // Cycles of one element.
  function longint element_cycles(type_entry_t e, march_elem_t elem, bit row_map);
    if (elem.pause) return longint'(pause_cycles_of(elem));
    return longint'(walk_rows(e, row_map)) * mux_count(e) * op_count_of(elem);
  endfunction

  // Cycles of a section from its first cycle to its last, pauses included.
  function longint section_cycles(type_entry_t e, march_elem_t elem[32], section_t sec, bit row_map);
    longint total = 0;
    if (sec.first > sec.last) return 0;
    for (int k = int'(sec.first); k <= int'(sec.last); k++) total += element_cycles(e, elem[k], row_map);
    return total;
  endfunction

  // One entry per cycle of the section, from its first cycle.
  function void predict(type_entry_t e, march_elem_t elem[32], background_t bg[8], section_t sec, bit row_map,
                        ref tj_op_t ops[$]);
    ops.delete();
    if (sec.first > sec.last) return;
    for (int k = int'(sec.first); k <= int'(sec.last); k++) element(e, elem[k], bg, row_map, ops);
  endfunction

  function void element(type_entry_t e, march_elem_t elem, background_t bg[8], bit row_map, ref tj_op_t ops[$]);
    tj_op_t idle = '{default: 0};
    int rows = walk_rows(e, row_map);
    int mux = mux_count(e);
    int count = rows * mux;
    int ops_per_address = op_count_of(elem);
    background_t background = bg[elem.background];

    // pause
    if (elem.pause) begin
      for (longint n = 0; n < longint'(pause_cycles_of(elem)); n++) ops.push_back(idle);
      return;
    end

    // addresses in walk order, reversed for down
    for (int step = 0; step < count; step++) begin
      int index = elem.down ? count - 1 - step : step;
      int row = elem.fast_col ? index / mux : index % rows;
      int col = elem.fast_col ? index % mux : index / rows;
      int port_row = row_map ? row : (row ^ int'(e.row_key)) & row_mask(e);
      int addr = port_addr_of(e, port_row, col);
      bit [TILE_W-1:0] tile = tile_at(background, row, col);

      for (int n = 0; n < ops_per_address; n++) begin
        tj_op_t op;
        march_op_e code = march_op_e'(elem.ops[n]);
        op.valid = 1;
        op.write = code == OP_W0 || code == OP_W1;
        op.compare = !op.write;
        op.addr = addr;
        op.tile = (code == OP_R1 || code == OP_W1) ? ~tile : tile;
        ops.push_back(op);
      end
    end
  endfunction
endclass
