package tb_sram_pkg;
  import tj_pkg::*;

  typedef tj_dv_pkg::tj_rport_t repair_port_t;

  // MEMORY PORT OPERATION
  typedef struct {
    longint unsigned   cycle;
    bit                write;
    bit [ADDR_W-1:0]   addr;
    bit [DATA_W-1:0]   wdata;
    repair_port_t      repair;
    bit                in_group;  // the collar was named in the lane table
    rmode_e            rmode;  // repair mode on the command bus one cycle earlier
  } mem_op_t;

  longint unsigned cycle;  // advanced on the falling edge, so every rising-edge sampler sees one value

  // BEHAVIORAL SRAM
  class tb_sram;
    int number;  // cluster * 32 + index
    type_entry_t entry;
    int unsigned rows;
    int unsigned mux;
    int unsigned row_bits;
    int unsigned width;
    int unsigned spare_rows;  // elements
    int unsigned spare_cols;
    int unsigned segments;  // row segments of a spare row (S)
    int unsigned slot_positions;  // column positions of one row segment
    bit [DATA_W-1:0] width_mask;

    bit [DATA_W-1:0] main_cells[];  // physical row * mux + column
    bit [DATA_W-1:0] row_cells[MAX_SPARE_ROWS][];  // physical spare row, column position
    bit col_cells[MAX_SPARE_COLS][];  // physical row * mux + column

    tj_dv_pkg::tj_fault_map faults;
    repair_port_t repair_now;  // repair port in the current cycle
    mem_op_t ops[$];
    bit record = 1;
    int port_errors;
    string port_error_text;
    int read_fails;  // failing words on the collar's resp_o that follow a compared read
    int stray_fails;  // failing words with no compared read 2 + latency cycles before
    longint unsigned first_stray;

    function new(int number, type_entry_t entry);
      this.number = number;
      this.entry = entry;
      row_bits = row_bits_of(entry);
      rows = 1 << row_bits;
      mux = 1 << entry.col_bits;
      width = entry.width;
      spare_rows = entry.spare_rows;
      spare_cols = entry.spare_cols;
      segments = 1 << entry.row_seg_bits;
      slot_positions = mux / segments;
      width_mask = '0;
      for (int b = 0; b < int'(width); b++) width_mask[b] = 1'b1;
      main_cells = new[rows * mux];
      foreach (row_cells[i]) row_cells[i] = new[mux];
      foreach (col_cells[j]) col_cells[j] = new[rows * mux];
      scramble_contents();
    endfunction

    function void scramble_contents();
      foreach (main_cells[k]) main_cells[k] = random_word();
      foreach (row_cells[i, k]) row_cells[i][k] = random_word();
      foreach (col_cells[j, k]) col_cells[j][k] = 1'($urandom);
    endfunction

    function bit [DATA_W-1:0] random_word();
      bit [DATA_W-1:0] w;
      for (int k = 0; k < DATA_W / 32 + 1; k++) w = {w, 32'($urandom)};
      return w & width_mask;
    endfunction

    // ADDRESS MAP
    function void decode(bit [ADDR_W-1:0] addr, output int unsigned port_row, output int unsigned col);
      if (entry.col_high) begin
        port_row = addr & (rows - 1);
        col = (addr >> row_bits) & (mux - 1);
      end else begin
        col = addr & (mux - 1);
        port_row = (addr >> entry.col_bits) & (rows - 1);
      end
    endfunction

    function int unsigned physical_row(int unsigned port_row);
      return (port_row ^ int'(entry.row_key)) & (rows - 1);
    endfunction

    // port row followed by the top row_seg_bits bits of the column
    function int unsigned line_of(int unsigned port_row, int unsigned col);
      return port_row * segments + col / slot_positions;
    endfunction

    // Element i replaces the line of col from its own slot, i mod S, of physical spare row i / S.
    function int unsigned spare_position(int unsigned element, int unsigned col);
      return (element % segments) * slot_positions + col % slot_positions;
    endfunction

    function bit [ADDR_W-1:0] port_address(int unsigned port_row, int unsigned col);
      return entry.col_high ? ADDR_W'((col << row_bits) | port_row) : ADDR_W'((port_row << entry.col_bits) | col);
    endfunction

    // SPARE PRIORITY
    // Column supplier per bit (-1 for none), then the row element supplying the word's line.
    function void suppliers(int unsigned port_row, int unsigned col, repair_port_t rp, output int col_of_bit[DATA_W],
                            output int row_supplier);
      int unsigned line = line_of(port_row, col);
      foreach (col_of_bit[b]) col_of_bit[b] = -1;
      for (int j = 0; j < int'(spare_cols); j++)
        if (rp.rc_en[j] && rp.rc_bit[j] < width) col_of_bit[rp.rc_bit[j]] = j;
      row_supplier = -1;
      for (int i = 0; i < int'(spare_rows); i++) if (rp.rr_en[i] && rp.rr_addr[i] == line) row_supplier = i;
    endfunction

    function void check_port(repair_port_t rp);
      for (int i = int'(spare_rows); i < MAX_SPARE_ROWS; i++)
        if (rp.rr_en[i]) port_error($sformatf("spare row %0d enabled but not present", i));
      for (int j = int'(spare_cols); j < MAX_SPARE_COLS; j++)
        if (rp.rc_en[j]) port_error($sformatf("spare column %0d enabled but not present", j));
      for (int j = 0; j < int'(spare_cols); j++)
        if (rp.rc_en[j] && rp.rc_bit[j] >= width) port_error($sformatf("spare column %0d on bit %0d", j, rp.rc_bit[j]));
      for (int i = 0; i < int'(spare_rows); i++)
        if (rp.rr_en[i] && rp.rr_addr[i] >= rows * segments)
          port_error($sformatf("spare row %0d on line %0d", i, rp.rr_addr[i]));
    endfunction

    function void port_error(string text);
      if (port_errors == 0) port_error_text = $sformatf("memory %0d.%0d: %s", number / MAX_MEMS, number % MAX_MEMS, text);
      port_errors++;
    endfunction

    // ACCESS
    function void write(bit [ADDR_W-1:0] addr, bit [DATA_W-1:0] data, repair_port_t rp);
      int unsigned port_row, col, phys;
      int col_of_bit[DATA_W];
      int row_supplier;

      check_port(rp);
      decode(addr, port_row, col);
      phys = physical_row(port_row) * mux + col;
      suppliers(port_row, col, rp, col_of_bit, row_supplier);
      for (int b = 0; b < int'(width); b++) begin
        if (col_of_bit[b] >= 0) col_cells[col_of_bit[b]][phys] = data[b];
        else if (row_supplier >= 0)
          row_cells[row_supplier/segments][spare_position(row_supplier, col)][b] = data[b];
        else main_cells[phys][b] = data[b];
      end
    endfunction

    function bit [DATA_W-1:0] read(bit [ADDR_W-1:0] addr, repair_port_t rp);
      int unsigned port_row, col, prow, phys;
      int col_of_bit[DATA_W];
      int row_supplier;
      bit [DATA_W-1:0] data, mask, value;

      check_port(rp);
      decode(addr, port_row, col);
      prow = physical_row(port_row);
      phys = prow * mux + col;
      suppliers(port_row, col, rp, col_of_bit, row_supplier);
      if (row_supplier >= 0) data = row_cells[row_supplier/segments][spare_position(row_supplier, col)];
      else data = main_cells[phys];
      for (int j = 0; j < int'(spare_cols); j++)
        if (rp.rc_en[j] && rp.rc_bit[j] < width && col_of_bit[rp.rc_bit[j]] == j)
          data[rp.rc_bit[j]] = col_cells[j][phys];
      if (faults != null) begin
        faults.word(entry, port_row, prow, col, rp, mask, value);
        data = (data & ~mask) | (value & mask);
      end
      return data & width_mask;
    endfunction

    // COLLAR RESPONSES
    function void note_fail(bit after_read);
      if (after_read) begin
        read_fails++;
      end else begin
        if (stray_fails == 0) first_stray = cycle;
        stray_fails++;
      end
    endfunction

    // OPERATION LOG
    function void log_op(bit write, bit [ADDR_W-1:0] addr, bit [DATA_W-1:0] wdata, repair_port_t rp,
                         bit in_group, rmode_e rmode);
      mem_op_t op;
      if (!record) return;
      op.cycle = cycle;
      op.write = write;
      op.addr = addr;
      op.wdata = wdata;
      op.repair = rp;
      op.in_group = in_group;
      op.rmode = rmode;
      ops.push_back(op);
    endfunction
  endclass

  // REGISTRY
  tb_sram srams[int];

endpackage
