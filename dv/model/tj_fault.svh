// CELL ADDRESSING
// Cells are named where they sit, not by the port address that reaches them:
//   MAIN       physical row, column-mux position, data bit
//   SPARE_ROW  physical spare row, column-mux position, data bit
//   SPARE_COL  spare index, physical row, column-mux position
// The physical row is the row field XOR the row key, in a spare-row map pass as well. Fields a
// kind does not use are zero in its key. Stored data is laid out the same way: main word at
// physical row * mux + column, spare row word at [physical spare row][column], spare column bit
// at [spare][physical row * mux + column]. Without row segments a physical spare row is the
// spare row element of the same index.

// ROW SEGMENTS
// Position of physical spare row element / S that supplies column col when the element replaces
// the line of col.
function automatic int slot_position_of(type_entry_t e, int element, int col);
  int positions = seg_positions(e);
  return (element % seg_count(e)) * positions + col % positions;
endfunction

// element that owns a position of a physical spare row
function automatic int element_at(type_entry_t e, int spare_row, int position);
  return spare_row * seg_count(e) + position / seg_positions(e);
endfunction

function automatic bit remapped(type_entry_t e, int element, int line);
  return line % seg_count(e) != element % seg_count(e);
endfunction

function automatic longint cell_key(tj_cell_where_e where, int spare, int row, int col, int b);
  longint key;
  key = longint'(where) << 40;
  case (where)
    MAIN: key |= (longint'(row) << 16) | (longint'(col) << 8) | longint'(b);
    SPARE_ROW: key |= (longint'(spare) << 32) | (longint'(col) << 8) | longint'(b);
    default: key |= (longint'(spare) << 32) | (longint'(row) << 16) | (longint'(col) << 8);
  endcase
  return key;
endfunction

function automatic string cell_name(tj_cell_where_e where, int spare, int row, int col, int b);
  case (where)
    MAIN: return $sformatf("main row %0d col %0d bit %0d", row, col, b);
    SPARE_ROW: return $sformatf("spare row %0d col %0d bit %0d", spare, col, b);
    default: return $sformatf("spare column %0d row %0d col %0d", spare, row, col);
  endcase
endfunction

// Which cell supplies bit b of column col of port row port_row: spare index (the element for a
// spare row), or -1 for the main cell.
function automatic void supplier_of(type_entry_t e, int port_row, int col, int b, tj_rport_t port,
                                    output tj_cell_where_e where, output int spare);
  int line = word_line_of(e, port_row, col);
  where = MAIN;
  spare = -1;
  for (int j = int'(e.spare_cols) - 1; j >= 0; j--)
    if (port.rc_en[j] && int'(port.rc_bit[j]) == b) begin
      where = SPARE_COL;
      spare = j;
      return;
    end
  for (int i = int'(e.spare_rows) - 1; i >= 0; i--)
    if (port.rr_en[i] && int'(port.rr_addr[i]) == line) begin
      where = SPARE_ROW;
      spare = i;
      return;
    end
endfunction

// ONE FAULT
class tj_fault;
  tj_fault_kind_e kind;
  tj_cell_where_e where;
  int row;  // physical row, MAIN and SPARE_COL
  int col;  // column-mux position
  int bit_index;  // data bit, MAIN and SPARE_ROW
  int spare;  // physical spare row for SPARE_ROW, spare index for SPARE_COL
  bit only_when_mapped;
  int mapped_to;  // line or bit index of the spare that holds the cell
  bit only_when_remapped;  // SPARE_ROW, while its element serves another slot's positions

  function new(tj_fault_kind_e kind = STUCK0, tj_cell_where_e where = MAIN, int row = 0, int col = 0,
               int bit_index = 0, int spare = 0);
    this.kind = kind;
    this.where = where;
    this.row = where == SPARE_ROW ? 0 : row;
    this.col = col;
    this.bit_index = where == SPARE_COL ? 0 : bit_index;
    this.spare = where == MAIN ? 0 : spare;
  endfunction

  function bit value();
    return kind == STUCK1;
  endfunction

  function longint key();
    return cell_key(where, spare, row, col, bit_index);
  endfunction

  // The mapping conditions only apply to spare cells. A spare row cell belongs to the one
  // element whose slot holds its position.
  function bit present(type_entry_t e, tj_rport_t port);
    int element;
    if (where == MAIN || !(only_when_mapped || only_when_remapped)) return 1'b1;
    if (where == SPARE_COL) return !only_when_mapped || port.rc_en[spare] && int'(port.rc_bit[spare]) == mapped_to;

    element = element_at(e, spare, col);
    if (element >= MAX_SPARE_ROWS || !port.rr_en[element]) return 1'b0;
    if (only_when_mapped && int'(port.rr_addr[element]) != mapped_to) return 1'b0;
    return !only_when_remapped || remapped(e, element, int'(port.rr_addr[element]));
  endfunction

  function string describe();
    string text = $sformatf("%s %s", kind.name(), cell_name(where, spare, row, col, bit_index));
    if (only_when_mapped && where != MAIN) text = {text, $sformatf(" when mapped to %0d", mapped_to)};
    if (only_when_remapped && where == SPARE_ROW) text = {text, " when remapped"};
    return text;
  endfunction
endclass

// FAULT MAP OF ONE MEMORY
// Faults are stuck-at cells. Where several faults name one cell, the latest present one wins.
// Whole rows, columns, clusters and row segments are expanded into cells when they are added. A
// cluster is a rectangle of physical rows by bit lines, with bit line b * mux + col, which is the
// usual interleaving of the column mux. A row segment defect follows the physical row instead,
// where the bits of one column position sit together.
class tj_fault_map;
  tj_fault faults[$];
  protected int by_word[longint][$];  // word-level cell key to positions in faults
  protected int indexed;  // faults covered by by_word

  function void clear();
    faults.delete();
    by_word.delete();
    indexed = 0;
  endfunction

  function int size();
    return faults.size();
  endfunction

  // Spare-column cells are indexed per cell, the others per word (bit field zero).
  protected function longint word_key(tj_fault f);
    if (f.where == SPARE_COL) return f.key();
    return cell_key(f.where, f.spare, f.row, f.col, 0);
  endfunction

  function void add(tj_fault f);
    faults.push_back(f);
  endfunction

  // Faults pushed straight into the queue are picked up here. Fields of a fault must not change
  // once it has been evaluated.
  protected function void update_index();
    for (; indexed < faults.size(); indexed++) by_word[word_key(faults[indexed])].push_back(indexed);
  endfunction

  // CELLS
  function tj_fault add_cell(tj_fault_kind_e kind, int row, int col, int b);
    tj_fault f = new(kind, MAIN, row, col, b);
    add(f);
    return f;
  endfunction

  function tj_fault add_spare_row_cell(tj_fault_kind_e kind, int spare, int col, int b, bit only_when_mapped = 0,
                                       int mapped_to = 0, bit only_when_remapped = 0);
    tj_fault f = new(kind, SPARE_ROW, 0, col, b, spare);
    f.only_when_mapped = only_when_mapped;
    f.mapped_to = mapped_to;
    f.only_when_remapped = only_when_remapped;
    add(f);
    return f;
  endfunction

  function tj_fault add_spare_col_cell(tj_fault_kind_e kind, int spare, int row, int col, bit only_when_mapped = 0,
                                       int mapped_to = 0);
    tj_fault f = new(kind, SPARE_COL, row, col, 0, spare);
    f.only_when_mapped = only_when_mapped;
    f.mapped_to = mapped_to;
    add(f);
    return f;
  endfunction

  // PATTERNS
  function void add_row(type_entry_t e, tj_fault_kind_e kind, int row);
    for (int c = 0; c < mux_count(e); c++)
      for (int b = 0; b < int'(e.width); b++) void'(add_cell(kind, row, c, b));
  endfunction

  function void add_column(type_entry_t e, tj_fault_kind_e kind, int col, int b);
    for (int r = 0; r < row_count(e); r++) void'(add_cell(kind, r, col, b));
  endfunction

  function void add_cluster(type_entry_t e, tj_fault_kind_e kind, int row, int bit_line, int rows, int bit_lines);
    int mux = mux_count(e);
    for (int r = row; r < row + rows && r < row_count(e); r++)
      for (int x = bit_line; x < bit_line + bit_lines && x < mux * int'(e.width); x++)
        void'(add_cell(kind, r, x % mux, x / mux));
  endfunction

  // Run of cols adjacent column positions of one physical row from first_col, with bits
  // first_bit to first_bit + bits - 1 of each position.
  function void add_row_segment(type_entry_t e, tj_fault_kind_e kind, int row, int first_col, int cols,
                                int first_bit = 0, int bits = DATA_W);
    for (int c = first_col; c < first_col + cols && c < mux_count(e); c++)
      for (int b = first_bit; b < first_bit + bits && b < int'(e.width); b++) void'(add_cell(kind, row, c, b));
  endfunction

  // Every cell of one spare row element, which is its slot of its physical spare row.
  function void add_spare_row(type_entry_t e, tj_fault_kind_e kind, int element, bit only_when_mapped = 0,
                              int mapped_to = 0, bit only_when_remapped = 0);
    int positions = seg_positions(e);
    int first = slot_position_of(e, element, 0);
    for (int c = first; c < first + positions; c++)
      for (int b = 0; b < int'(e.width); b++)
        void'(add_spare_row_cell(kind, element / seg_count(e), c, b, only_when_mapped, mapped_to,
                                 only_when_remapped));
  endfunction

  // An element that reads correctly in its own slot but is stuck on bit b when it replaces a line
  // of another row segment, as a faulty remapped column select would be.
  function void add_remapped_element(type_entry_t e, tj_fault_kind_e kind, int element, int b);
    int first = slot_position_of(e, element, 0);
    for (int c = first; c < first + seg_positions(e); c++)
      void'(add_spare_row_cell(kind, element / seg_count(e), c, b, 0, 0, 1));
  endfunction

  function void add_spare_col(type_entry_t e, tj_fault_kind_e kind, int spare, bit only_when_mapped = 0,
                              int mapped_to = 0);
    for (int r = 0; r < row_count(e); r++)
      for (int c = 0; c < mux_count(e); c++) void'(add_spare_col_cell(kind, spare, r, c, only_when_mapped, mapped_to));
  endfunction

  // EVALUATION
  // Stuck bits of the word at one location: MAIN (row, col), SPARE_ROW (physical spare row,
  // position), or the single cell of SPARE_COL (spare, row, col) in bit 0.
  function void location(type_entry_t e, tj_cell_where_e where, int spare, int row, int col, tj_rport_t port,
                         output bit [DATA_W-1:0] mask, output bit [DATA_W-1:0] value);
    longint key = cell_key(where, spare, where == SPARE_ROW ? 0 : row, col, 0);
    mask = '0;
    value = '0;
    if (indexed != faults.size()) update_index();
    if (!by_word.exists(key)) return;
    foreach (by_word[key][n]) begin
      tj_fault f = faults[by_word[key][n]];
      if (f.present(e, port)) begin
        mask[f.bit_index] = 1'b1;
        value[f.bit_index] = f.value();
      end
    end
  endfunction

  // Stuck bits of a whole word as read through the repair port.
  function void word(type_entry_t e, int port_row, int phys_row, int col, tj_rport_t port,
                     output bit [DATA_W-1:0] mask, output bit [DATA_W-1:0] value);
    int line = word_line_of(e, port_row, col);
    int row_spare = -1;
    bit [DATA_W-1:0] cell_mask, cell_value;

    for (int i = int'(e.spare_rows) - 1; i >= 0 && row_spare < 0; i--)
      if (port.rr_en[i] && int'(port.rr_addr[i]) == line) row_spare = i;
    if (row_spare >= 0)
      location(e, SPARE_ROW, row_spare / seg_count(e), 0, slot_position_of(e, row_spare, col), port, mask, value);
    else location(e, MAIN, 0, phys_row, col, port, mask, value);

    for (int j = 0; j < int'(e.spare_cols); j++) begin
      int b = int'(port.rc_bit[j]);
      if (!port.rc_en[j] || b >= int'(e.width)) continue;
      if (j + 1 < int'(e.spare_cols) && port.rc_en[j+1] && int'(port.rc_bit[j+1]) == b) continue;
      location(e, SPARE_COL, j, phys_row, col, port, cell_mask, cell_value);
      mask[b] = cell_mask[0];
      value[b] = cell_value[0];
    end
  endfunction

  // Value read from the cell that supplies bit b, given that cell's stored value.
  function bit cell_value(type_entry_t e, int port_addr, int b, bit stored, bit [3:0] rr_en, bit [3:0][10:0] rr_addr,
                          bit [1:0] rc_en, bit [1:0][7:0] rc_bit, output bit supplied_by_fault);
    tj_rport_t port;
    int port_row = port_row_of(e, port_addr);
    bit [DATA_W-1:0] mask, value;

    port.rr_en = rr_en;
    port.rr_addr = rr_addr;
    port.rc_en = rc_en;
    port.rc_bit = rc_bit;
    word(e, port_row, phys_row_of(e, port_row), col_of(e, port_addr), port, mask, value);
    supplied_by_fault = mask[b];
    return mask[b] ? value[b] : stored;
  endfunction

  function void print(string prefix = "");
    foreach (faults[n]) $display("%s%s", prefix, faults[n].describe());
  endfunction
endclass

// BEHAVIORAL MEMORY CELLS
// Writes go only to the cell that supplies each bit. Cells start at zero, so predictions
// hold for any program that writes an address before it reads it.
class tj_mem_store;
  type_entry_t entry;
  tj_fault_map faults;
  int rows;
  int mux;
  bit [DATA_W-1:0] width_mask;
  bit [DATA_W-1:0] main_cells[];  // physical row * mux + column
  bit [DATA_W-1:0] row_cells[MAX_SPARE_ROWS][16];  // physical spare row, column
  bit col_cells[MAX_SPARE_COLS][];  // physical row * mux + column

  function new(type_entry_t entry, tj_fault_map faults = null);
    this.entry = entry;
    this.faults = faults;
    rows = row_count(entry);
    mux = mux_count(entry);
    width_mask = width_mask_of(entry);
    main_cells = new[rows * mux];
    foreach (col_cells[j]) col_cells[j] = new[rows * mux];
    foreach (row_cells[i, c]) row_cells[i][c] = '0;
  endfunction

  protected function void suppliers(int port_row, int col, tj_rport_t port, output int row_spare,
                                    output int col_spare[MAX_SPARE_COLS]);
    int line = word_line_of(entry, port_row, col);
    row_spare = -1;
    for (int i = int'(entry.spare_rows) - 1; i >= 0 && row_spare < 0; i--)
      if (port.rr_en[i] && int'(port.rr_addr[i]) == line) row_spare = i;
    foreach (col_spare[j]) col_spare[j] = -1;
    for (int j = 0; j < int'(entry.spare_cols); j++)
      if (port.rc_en[j] && int'(port.rc_bit[j]) < int'(entry.width)) begin
        bit higher = j + 1 < int'(entry.spare_cols) && port.rc_en[j+1] && port.rc_bit[j+1] == port.rc_bit[j];
        if (!higher) col_spare[j] = int'(port.rc_bit[j]);
      end
  endfunction

  function void write(int addr, bit [DATA_W-1:0] data, tj_rport_t port);
    int port_row = port_row_of(entry, addr);
    int col = col_of(entry, addr);
    int index = phys_row_of(entry, port_row) * mux + col;
    int row_spare, spare_row, position;
    int col_spare[MAX_SPARE_COLS];
    bit [DATA_W-1:0] keep = ~width_mask;

    suppliers(port_row, col, port, row_spare, col_spare);
    foreach (col_spare[j])
      if (col_spare[j] >= 0) begin
        col_cells[j][index] = data[col_spare[j]];
        keep[col_spare[j]] = 1'b1;
      end
    if (row_spare >= 0) begin
      spare_row = row_spare / seg_count(entry);
      position = slot_position_of(entry, row_spare, col);
      row_cells[spare_row][position] = (row_cells[spare_row][position] & keep) | (data & ~keep);
    end else begin
      main_cells[index] = (main_cells[index] & keep) | (data & ~keep);
    end
  endfunction

  function bit [DATA_W-1:0] read(int addr, tj_rport_t port);
    int port_row = port_row_of(entry, addr);
    int col = col_of(entry, addr);
    int phys_row = phys_row_of(entry, port_row);
    int index = phys_row * mux + col;
    int row_spare;
    int col_spare[MAX_SPARE_COLS];
    bit [DATA_W-1:0] data, mask, value;

    suppliers(port_row, col, port, row_spare, col_spare);
    if (row_spare >= 0) data = row_cells[row_spare/seg_count(entry)][slot_position_of(entry, row_spare, col)];
    else data = main_cells[index];
    foreach (col_spare[j]) if (col_spare[j] >= 0) data[col_spare[j]] = col_cells[j][index];
    if (faults != null) begin
      faults.word(entry, port_row, phys_row, col, port, mask, value);
      data = (data & ~mask) | (value & mask);
    end
    return data & width_mask;
  endfunction
endclass
