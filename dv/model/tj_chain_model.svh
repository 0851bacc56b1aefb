// REPAIR CHAIN OF ONE CLUSTER
// The chain as it is wired, which can differ from the type table: cells[0] takes the bit
// from chain_si_o and the last cell drives chain_so_i. Collar m holds its segment with bit 0
// nearest chain_so_i. Cells that belong to no collar stand for shadow flops the type table does
// not know about, so MG_CLEAR_SHADOW clears them like any other.
class tj_chain_model;
  localparam bit [15:0] MARKER = 16'hC3A5;
  localparam int MARKER_W = 16;

  int length;  // L, the sum of the type table's segment lengths
  type_entry_t collar_entry[$];  // geometry each collar is built with, collar 0 first
  bit cells[$];
  int owner[$];  // collar of each cell, -1 for a cell outside every collar
  int segment_bit[$];  // bit of the owner's segment
  int stuck_at = -1;  // cell whose input is held at stuck_value, cells.size() for chain_so_i
  bit stuck_value;
  int enable_held = -1;  // collar whose chain_en_i is held at enable_value
  bit enable_value;

  // WIRING
  function void build(type_entry_t collars[$], int length);
    this.length = length;
    collar_entry = collars;
    cells.delete();
    owner.delete();
    segment_bit.delete();
    stuck_at = -1;
    enable_held = -1;
    foreach (collars[m]) begin
      int bits = int'(seg_len_of(collars[m]));
      for (int b = bits - 1; b >= 0; b--) begin
        cells.push_back(1'b0);
        owner.push_back(m);
        segment_bit.push_back(b);
      end
    end
  endfunction

  // First cell after collar m, toward chain_so_i.
  protected function int after_collar(int m);
    int last = -1;
    foreach (owner[k]) if (owner[k] == m) last = k;
    return last + 1;
  endfunction

  function void add_cells(int after, int count);
    int at = after_collar(after);
    repeat (count) begin
      cells.insert(at, 1'b0);
      owner.insert(at, -1);
      segment_bit.insert(at, 0);
    end
  endfunction

  function void bypass(int m);
    for (int k = cells.size() - 1; k >= 0; k--)
      if (owner[k] == m) begin
        cells.delete(k);
        owner.delete(k);
        segment_bit.delete(k);
      end
  endfunction

  function void stick(int after, bit value);
    stuck_at = after_collar(after);
    stuck_value = value;
  endfunction

  function void hold_enable(int m, bit value);
    enable_held = m;
    enable_value = value;
  endfunction

  function int wired_length();
    return cells.size();
  endfunction

  function tj_chain_model copy();
    tj_chain_model other = new();
    other.length = length;
    other.collar_entry = collar_entry;
    other.cells = cells;
    other.owner = owner;
    other.segment_bit = segment_bit;
    other.stuck_at = stuck_at;
    other.stuck_value = stuck_value;
    other.enable_held = enable_held;
    other.enable_value = enable_value;
    return other;
  endfunction

  // SHADOW COMMANDS
  function void clear_shadow();
    foreach (cells[k]) cells[k] = 1'b0;
  endfunction

  function void capture(repair_state_t states[$], bit new_only);
    foreach (cells[k]) begin
      bit seg[$];
      int m = owner[k];
      if (m < 0) continue;
      tj_model::chain_segment(collar_entry[m], new_only ? state_new_only(states[m]) : states[m], seg);
      cells[k] = seg[segment_bit[k]];
    end
  endfunction

  // What MG_UPDATE copies into the active register of collar m, committed flags included.
  function repair_state_t collar_state(int m);
    type_entry_t e = collar_entry[m];
    bit seg[$];
    repair_state_t st = '0;
    int k = 0;
    repeat (int'(seg_len_of(e))) seg.push_back(1'b0);
    foreach (cells[c]) if (owner[c] == m) seg[segment_bit[c]] = cells[c];
    for (int i = 0; i < int'(e.spare_rows); i++) begin
      st.row_en[i] = seg[k++];
      for (int b = 0; b < int'(line_bits_of(e)); b++) st.row_addr[i][b] = seg[k++];
    end
    for (int j = 0; j < int'(e.spare_cols); j++) begin
      st.col_en[j] = seg[k++];
      for (int b = 0; b < BIT_W; b++) st.col_bit[j][b] = seg[k++];
    end
    st.row_committed = st.row_en;
    st.col_committed = st.col_en;
    return state_clean(e, st);
  endfunction

  // SHIFTS
  // Shifts come back to back here. A collar whose enable is held at 1 then moves with the
  // others, and one held at 0 keeps its bits and drives its bit 0 for ever.
  function bit shift(bit in);
    int last = cells.size() - 1;
    bit out = stuck_at == cells.size() ? stuck_value : cells[last];
    bit frozen = enable_held >= 0 && !enable_value;
    for (int k = last; k >= 1; k--)
      if (!(frozen && owner[k] == enable_held)) cells[k] = stuck_at == k ? stuck_value : cells[k-1];
    if (cells.size() != 0 && !(frozen && owner[0] == enable_held)) cells[0] = stuck_at == 0 ? stuck_value : in;
    return out;
  endfunction

  // Marker first, LSB first, then the data bits; the bits that leave come back in order.
  function void shift_load(bit data[$], ref bit out[$]);
    out.delete();
    for (int b = 0; b < MARKER_W; b++) out.push_back(shift(MARKER[b]));
    foreach (data[k]) out.push_back(shift(data[k]));
  endfunction

  // MARKER AND LENGTH CHECK
  // Exactly L+16 bits out, bits L to L+15 the marker and, after a clear with nothing captured,
  // bits 0 to L-1 all zero.
  static function bit stream_ok(bit out[$], int length, bit cleared = 1);
    if (out.size() != length + MARKER_W) return 0;
    if (cleared) for (int k = 0; k < length; k++) if (out[k]) return 0;
    for (int b = 0; b < MARKER_W; b++) if (out[length+b] != MARKER[b]) return 0;
    return 1;
  endfunction

  // A collar with its shift enable held fails every check, whatever the stream shows. Held at
  // 1 it passes the stream rules while the shifts come back to back, and the cluster must still
  // refuse it.
  function bit load_ok(bit out[$], bit cleared = 1);
    return stream_ok(out, length, cleared) && enable_held < 0;
  endfunction

  // The cluster's own check before a capture: clear, then L+16 shifts of the marker and zeros.
  function bit length_check();
    bit zeros[$];
    bit out[$];
    for (int k = 0; k < length; k++) zeros.push_back(1'b0);
    clear_shadow();
    shift_load(zeros, out);
    return load_ok(out);
  endfunction

  // OPEN kinds of the link (LCH_OPEN, LCH_OPEN_ALL, LCH_OPEN_NEW, LCH_OPEN_PACED). The result is
  // the marker_ok bit of the answer. Only OPEN_PACED skips the length check, and its pace is not
  // modelled here.
  function bit open(link_chain_e command, repair_state_t states[$]);
    bit ok = 1;
    if (command == LCH_OPEN_PACED) begin
      clear_shadow();
      return 1;
    end
    ok = length_check();
    if (command != LCH_OPEN) capture(states, command == LCH_OPEN_NEW);
    return ok;
  endfunction
endclass
