// Fuse image encoder, chip layout and expected chain contents for the loader testbench.
package tb_boot_pkg;
  import tj_pkg::*;

  localparam int FUSE_BITS = 4096;
  localparam int HEADER_BITS = 32;
  localparam int RECORD_BITS = 24;
  localparam int CRC_BITS = 16;
  localparam int MAX_PASSES = 4;

  typedef struct {
    int cluster;
    int mem;
    bit col;
    int spare;
    int addr;
  } boot_record_t;

  // Repair state of one memory as the chain carries it.
  typedef struct {
    bit row_en[MAX_SPARE_ROWS];
    int row_addr[MAX_SPARE_ROWS];
    bit col_en[MAX_SPARE_COLS];
    int col_bit[MAX_SPARE_COLS];
  } mem_state_t;

  // CHIP LAYOUT
  class boot_layout;
    int clusters;
    int mems;
    type_entry_t types[TYPES];
    int type_map[MAX_CLUSTERS][MAX_MEMS];

    function new(int clusters, int mems, logic [MAX_CLUSTERS*MAX_MEMS*TYPE_W-1:0] map);
      this.clusters = clusters;
      this.mems = mems;
      foreach (type_map[c, m]) type_map[c][m] = int'(map[(c*MAX_MEMS+m)*TYPE_W+:TYPE_W]);
      foreach (types[t]) types[t] = '0;
    endfunction

    function type_entry_t entry(int cluster, int mem);
      return types[type_map[cluster][mem]];
    endfunction

    function int row_bits(int cluster, int mem);
      type_entry_t e = entry(cluster, mem);
      return int'(e.addr_bits) - int'(e.col_bits);
    endfunction

    // A line is the port row followed by log2(S) row segment bits.
    function int line_bits(int cluster, int mem);
      return row_bits(cluster, mem) + int'(entry(cluster, mem).row_seg_bits);
    endfunction

    function int spare_rows(int cluster, int mem);
      return int'(entry(cluster, mem).spare_rows);
    endfunction

    function int spare_cols(int cluster, int mem);
      return int'(entry(cluster, mem).spare_cols);
    endfunction

    // Rs(1 + rb + log2(S)) + 9 Cs, or the one-bit pad of a memory without spares
    function int seg_len(int cluster, int mem);
      int length = spare_rows(
          cluster, mem
      ) * (1 + line_bits(
          cluster, mem
      )) + spare_cols(
          cluster, mem
      ) * 9;
      return length == 0 ? 1 : length;
    endfunction

    function int chain_len(int cluster);
      int total = 0;
      for (int m = 0; m < mems; m++) total += seg_len(cluster, m);
      return total;
    endfunction

    // Marker and the longest chain, every chain starting in the same cycle
    function int shift_cycles();
      int longest = 0;
      for (int c = 0; c < clusters; c++) if (chain_len(c) > longest) longest = chain_len(c);
      return MARKER_W + longest;
    endfunction

    // Stream position of a spare's enable bit in its cluster's chain
    function int field_offset(int cluster, int mem, bit col, int spare);
      int offset = 0;
      for (int m = mems - 1; m > mem; m--) offset += seg_len(cluster, m);
      if (col) offset += spare_rows(cluster, mem) * (1 + line_bits(cluster, mem)) + spare * 9;
      else offset += spare * (1 + line_bits(cluster, mem));
      return offset;
    endfunction

    // Random legal types. With segmented, S = 1, 2 or 4 row segments, S at
    // most M/4 and the spare rows a multiple of S. Without it the draws are
    // those of types without row segments.
    function void random_types(bit segmented = 0);
      foreach (types[t]) begin
        type_entry_t e = '0;
        e.addr_bits = 4'($urandom_range(8, 13));
        e.col_bits = 3'($urandom_range(2, 4));
        if (segmented) e.row_seg_bits = 2'($urandom_range(0, int'(e.col_bits) - 2));
        e.width = 8'($urandom_range(8, 144));
        e.latency = 2'($urandom_range(1, 3));
        if (segmented) e.spare_rows = 3'($urandom_range(0, 4 >> e.row_seg_bits) << e.row_seg_bits);
        else e.spare_rows = 3'($urandom_range(0, 4));
        e.spare_cols = 2'($urandom_range(0, 2));
        if ($urandom_range(0, 3) == 0) begin
          e.spare_rows = 3'd4;
          e.spare_cols = 2'd2;
        end
        e.weight = 8'($urandom_range(1, 20));
        types[t] = e;
      end
    endfunction

    // 66-bit segments. With segmented, S = 1, 2 and 4 in turn, every line 11 bits.
    function void widest_types(bit segmented = 0);
      foreach (types[t]) begin
        type_entry_t e = '0;
        e.row_seg_bits = segmented ? 2'(t % 3) : 2'd0;
        e.addr_bits = 4'd13;
        e.col_bits = segmented ? 3'(2 + t % 3) : 3'd2;
        e.width = 8'd144;
        e.latency = 2'd1;
        e.spare_rows = 3'd4;
        e.spare_cols = 2'd2;
        e.weight = 8'd1;
        types[t] = e;
      end
    endfunction

    // Segment of one memory, bit 0 first, as the collar holds it.
    function void segment_bits(int cluster, int mem, mem_state_t st, ref bit bits[$]);
      int line = line_bits(cluster, mem);
      if (spare_rows(cluster, mem) == 0 && spare_cols(cluster, mem) == 0) begin
        bits.push_back(1'b0);
        return;
      end
      for (int i = 0; i < spare_rows(cluster, mem); i++) begin
        bits.push_back(st.row_en[i]);
        for (int b = 0; b < line; b++) bits.push_back(st.row_addr[i][b]);
      end
      for (int j = 0; j < spare_cols(cluster, mem); j++) begin
        bits.push_back(st.col_en[j]);
        for (int b = 0; b < 8; b++) bits.push_back(st.col_bit[j][b]);
      end
    endfunction

    // Chain contents in out-stream order: slot 0 first.
    function void chain_bits(int cluster, mem_state_t states[MAX_CLUSTERS][MAX_MEMS],
                             ref bit bits[$]);
      bits.delete();
      for (int slot = 0; slot < mems; slot++)
      segment_bits(cluster, mems - 1 - slot, states[cluster][mems-1-slot], bits);
    endfunction

    function bit present(boot_record_t r);
      return r.cluster < clusters && r.mem < mems;
    endfunction

    function bit loadable(boot_record_t r);
      if (!present(r)) return 0;
      return r.col ? r.spare < spare_cols(
          r.cluster, r.mem
      ) : r.spare < spare_rows(
          r.cluster, r.mem
      );
    endfunction
  endclass

  // RECORD ORDER
  // Field offset, then cluster. A record that names no spare of the chip has
  // no offset, and the loader drops it wherever it stands. One naming an
  // absent cluster or memory goes to the front of its pass, one naming a
  // spare its type lacks to the end, so both places are tried.
  function automatic longint order_key(boot_record_t r, boot_layout layout);
    longint name = (longint'(r.cluster) << 16) | (longint'(r.mem) << 8) | (longint'(r.col) << 4) |
        longint'(r.spare);
    if (!layout.present(r)) return -(longint'(1) << 40) + name;
    if (!layout.loadable(r)) return (longint'(1) << 40) + name;
    return (longint'(layout.field_offset(r.cluster, r.mem, r.col, r.spare)) << 8) | longint'(r.cluster);
  endfunction

  typedef struct {
    longint key;
    boot_record_t record;
  } keyed_record_t;

  typedef boot_record_t record_queue_t[$];

  function automatic record_queue_t sorted_records(record_queue_t records, boot_layout layout);
    keyed_record_t keyed[$];
    foreach (records[k]) keyed.push_back('{key: order_key(records[k], layout), record: records[k]});
    keyed.sort() with (item.key);
    foreach (keyed[k]) records[k] = keyed[k].record;
    return records;
  endfunction

  // FUSE IMAGE
  class fuse_image;
    bit [FUSE_BITS-1:0] bits;
    int next_free;

    function new();
      bits = '0;
      next_free = 0;
    endfunction

    static function bit [15:0] crc16(bit stream[$]);
      bit [15:0] crc = 16'hFFFF;
      foreach (stream[k]) begin
        bit feedback = crc[15] ^ stream[k];
        crc = {crc[14:0], 1'b0} ^ (feedback ? 16'h1021 : 16'h0000);
      end
      return crc;
    endfunction

    static function bit [23:0] record_word(boot_record_t r);
      bit [23:0] w = '0;
      w[4:0] = 5'(r.mem);
      w[9:5] = 5'(r.cluster);
      w[10] = r.col;
      w[12:11] = 2'(r.spare);
      w[23:13] = 11'(r.addr);
      return w;
    endfunction

    static function int pass_bits(int count);
      return HEADER_BITS + RECORD_BITS * count + CRC_BITS;
    endfunction

    function bit fits(int count);
      return next_free + pass_bits(count) <= FUSE_BITS;
    endfunction

    // Places one pass at the next free bit. A flip position inside the pass
    // inverts that one bit after the CRC is computed.
    function void add_pass(boot_record_t records[$], int flip = -1);
      bit stream[$];
      bit [9:0] n = 10'(records.size());
      bit [31:0] header = {2'b00, n, n, n};
      bit [15:0] crc;
      for (int i = 0; i < HEADER_BITS; i++) stream.push_back(header[i]);
      foreach (records[k]) begin
        bit [23:0] w = record_word(records[k]);
        for (int j = 0; j < RECORD_BITS; j++) stream.push_back(w[j]);
      end
      crc = crc16(stream);
      for (int i = 0; i < CRC_BITS; i++) stream.push_back(crc[i]);
      if (flip >= 0) stream[flip] = !stream[flip];
      foreach (stream[k]) bits[next_free+k] = stream[k];
      next_free += stream.size();
    endfunction

    // A header whose count runs past the end of the array.
    function void add_overlong();
      int remaining = FUSE_BITS - next_free - HEADER_BITS;
      bit [9:0] n = 10'(remaining / RECORD_BITS + 1 + $urandom_range(0, 10));
      bit [31:0] header = {2'b00, n, n, n};
      for (int i = 0; i < HEADER_BITS; i++) bits[next_free+i] = header[i];
      for (int i = next_free + HEADER_BITS; i < FUSE_BITS; i++) bits[i] = 1'($urandom_range(0, 1));
      next_free = FUSE_BITS;
    endfunction

    function bit [31:0] word(int index);
      return bits[index*32+:32];
    endfunction
  endclass

endpackage
