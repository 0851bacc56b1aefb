// ONE PASS AS FOUND BY A WALK
class tj_fuse_pass;
  int start;  // bit address of the header
  bit [31:0] header;
  int count;  // record count by majority
  int length;  // 32 + 24n + 16
  bit fits;
  bit [15:0] crc_stored;
  bit [15:0] crc_computed;
  bit valid;
  tj_fuse_record_t records[$];

  function string describe();
    return $sformatf("pass at bit %0d: header 0x%08h, %0d records, %s", start, header, count,
                     !fits ? "does not fit" : valid ? "valid" : $sformatf("CRC 0x%04h, computed 0x%04h",
                                                                          crc_stored, crc_computed));
  endfunction
endclass

// FUSE STORE
class tj_fuse_model;
  localparam int FUSE_BITS = 4096;
  localparam int MAX_PASSES = 4;
  localparam int HEADER_W = 32;
  localparam int RECORD_W = 24;
  localparam int CRC_W = 16;
  localparam int COUNT_W = 10;
  localparam int READ_CYCLES = 5;  // strobe, four cycles of latency

  bit [FUSE_BITS-1:0] image;

  // result of the last walk
  tj_fuse_pass passes[$];
  int next_free;

  // chip layout, for chain order and the merge
  int clusters = 1;
  int mems = 1;
  type_entry_t types[TYPES];
  int type_map[MAX_CLUSTERS][MAX_MEMS];

  function new();
    image = '0;
    foreach (types[t]) types[t] = '0;
    foreach (type_map[c, m]) type_map[c][m] = 0;
  endfunction

  function void set_layout(int clusters, int mems, type_entry_t types[TYPES],
                           logic [MAX_CLUSTERS*MAX_MEMS*TYPE_W-1:0] map);
    this.clusters = clusters;
    this.mems = mems;
    this.types = types;
    foreach (type_map[c, m]) type_map[c][m] = int'(map[(c*MAX_MEMS+m)*TYPE_W+:TYPE_W]);
  endfunction

  function type_entry_t entry_of(int cluster, int mem);
    return types[type_map[cluster][mem]];
  endfunction

  // CRC-16/CCITT, one bit at a time in address order
  static function bit [15:0] crc16(bit stream[$]);
    bit [15:0] crc = 16'hFFFF;
    foreach (stream[k]) begin
      bit feedback = crc[15] ^ stream[k];
      crc = {crc[14:0], 1'b0} ^ (feedback ? 16'h1021 : 16'h0000);
    end
    return crc;
  endfunction

  // FIELDS
  static function bit [31:0] header_of(int count);
    bit [COUNT_W-1:0] n = COUNT_W'(count);
    return {2'b00, n, n, n};
  endfunction

  static function int majority_count(bit [31:0] header);
    bit [COUNT_W-1:0] a = header[9:0];
    bit [COUNT_W-1:0] b = header[19:10];
    bit [COUNT_W-1:0] c = header[29:20];
    return int'((a & b) | (a & c) | (b & c));
  endfunction

  static function bit [23:0] record_word(tj_fuse_record_t r);
    bit [23:0] w = '0;
    w[9:5] = 5'(r.cluster);
    w[4:0] = 5'(r.mem);
    w[10] = r.col;
    w[12:11] = 2'(r.spare);
    w[23:13] = r.col ? 11'({3'b000, 8'(r.addr)}) : 11'(r.addr);
    return w;
  endfunction

  static function tj_fuse_record_t record_of(bit [23:0] w);
    tj_fuse_record_t r;
    r.cluster = int'(w[9:5]);
    r.mem = int'(w[4:0]);
    r.col = w[10];
    r.spare = int'(w[12:11]);
    r.addr = r.col ? int'(w[20:13]) : int'(w[23:13]);
    return r;
  endfunction

  static function string record_text(tj_fuse_record_t r);
    return $sformatf("%0d.%0d %s%0d=%0d", r.cluster, r.mem, r.col ? "C" : "R", r.spare, r.addr);
  endfunction

  static function int pass_length(int count);
    return HEADER_W + RECORD_W * count + CRC_W;
  endfunction

  // ENCODING
  // Header, records and CRC of one pass, in address order.
  static function void encode(tj_fuse_record_t records[$], ref bit stream[$]);
    bit covered[$];
    bit [31:0] header = header_of(records.size());
    bit [15:0] crc;
    stream.delete();
    for (int i = 0; i < HEADER_W; i++) stream.push_back(header[i]);
    foreach (records[k]) begin
      bit [23:0] w = record_word(records[k]);
      for (int j = 0; j < RECORD_W; j++) stream.push_back(w[j]);
    end
    covered = stream;
    crc = crc16(covered);
    for (int i = 0; i < CRC_W; i++) stream.push_back(crc[i]);
  endfunction

  function void place(int start, bit stream[$]);
    foreach (stream[k]) image[start+k] = stream[k];
  endfunction

  // Appends a pass after the last one found by a walk. Returns its start, or -1 when it does
  // not fit or four passes are present.
  function int append(tj_fuse_record_t records[$]);
    bit stream[$];
    int start;
    walk();
    if (passes.size() >= MAX_PASSES || records.size() == 0) return -1;
    encode(records, stream);
    if (next_free + stream.size() > FUSE_BITS) return -1;
    start = next_free;
    place(start, stream);
    walk();
    return start;
  endfunction

  // Stream position of a spare's enable bit in its cluster's chain data stream. A memory
  // without spares counts as its one pad bit.
  function int field_offset(int cluster, int mem, bit col, int spare);
    type_entry_t e = entry_of(cluster, mem);
    int row_entry = int'(row_entry_w_of(e));
    int offset = 0;
    for (int slot = 0; slot < mems - 1 - mem; slot++) offset += int'(seg_len_of(entry_of(cluster, mems - 1 - slot)));
    return col ? offset + int'(e.spare_rows) * row_entry + spare * COL_ENTRY_W : offset + spare * row_entry;
  endfunction

  // Records of every enabled spare in pass order: ascending field offset, then cluster. The
  // key is unique per spare, so the map keeps exactly one record each.
  function void records_of(repair_state_t states[int], ref tj_fuse_record_t records[$]);
    tj_fuse_record_t by_key[int];
    records.delete();
    for (int c = 0; c < clusters; c++)
      for (int m = 0; m < mems; m++) begin
        int num = c * MAX_MEMS + m;
        type_entry_t e = entry_of(c, m);
        repair_state_t st;
        if (!states.exists(num)) continue;
        st = states[num];
        for (int i = 0; i < int'(e.spare_rows); i++)
          if (st.row_en[i])
            by_key[field_offset(c, m, 0, i)*MAX_CLUSTERS+c] = '{cluster: c, mem: m, col: 0, spare: i,
                                                                  addr: int'(st.row_addr[i])};
        for (int j = 0; j < int'(e.spare_cols); j++)
          if (st.col_en[j])
            by_key[field_offset(c, m, 1, j)*MAX_CLUSTERS+c] = '{cluster: c, mem: m, col: 1, spare: j,
                                                                  addr: int'(st.col_bit[j])};
      end
    foreach (by_key[key]) records.push_back(by_key[key]);
  endfunction

  // DECODING
  // Follows the headers from bit 0. The list ends at an all-zero header, after four passes, or
  // at a pass whose count runs past the array, which leaves no free bit behind it.
  function void walk();
    int position = 0;
    passes.delete();
    next_free = 0;
    while (passes.size() < MAX_PASSES && position + HEADER_W <= FUSE_BITS) begin
      tj_fuse_pass pass = new();
      bit covered[$];
      pass.start = position;
      pass.header = image[position+:HEADER_W];
      if (pass.header == '0) break;
      pass.count = majority_count(pass.header);
      pass.length = pass_length(pass.count);
      pass.fits = position + pass.length <= FUSE_BITS;
      if (!pass.fits) begin
        passes.push_back(pass);
        position = FUSE_BITS;
        break;
      end
      for (int k = 0; k < HEADER_W + RECORD_W * pass.count; k++) covered.push_back(image[position+k]);
      pass.crc_computed = crc16(covered);
      pass.crc_stored = image[position+HEADER_W+RECORD_W*pass.count+:CRC_W];
      pass.valid = pass.crc_stored == pass.crc_computed;
      for (int k = 0; k < pass.count; k++)
        pass.records.push_back(record_of(image[position+HEADER_W+RECORD_W*k+:RECORD_W]));
      passes.push_back(pass);
      position += pass.length;
    end
    next_free = position;
  endfunction

  function int valid_passes();
    int count = 0;
    foreach (passes[p]) if (passes[p].valid) count++;
    return count;
  endfunction

  function int bad_passes();
    return passes.size() - valid_passes();
  endfunction

  function int valid_records();
    int count = 0;
    foreach (passes[p]) if (passes[p].valid) count += passes[p].count;
    return count;
  endfunction

  // Records of valid passes that name a present memory and a spare its type has. Boot applies
  // these and drops the others.
  function bit applies(tj_fuse_record_t r);
    type_entry_t e;
    if (r.cluster >= clusters || r.mem >= mems) return 0;
    e = entry_of(r.cluster, r.mem);
    return r.col ? r.spare < int'(e.spare_cols) : r.spare < int'(e.spare_rows);
  endfunction

  function int applied_records();
    int count = 0;
    foreach (passes[p]) if (passes[p].valid) foreach (passes[p].records[k]) if (applies(passes[p].records[k])) count++;
    return count;
  endfunction

  // MERGE
  // Repair state of every memory after a boot: the valid passes in address order, a later
  // record winning for the same spare, and every loaded spare committed. Records naming a
  // memory or spare that does not exist are dropped.
  function void merge(ref repair_state_t states[int]);
    states.delete();
    for (int c = 0; c < clusters; c++) for (int m = 0; m < mems; m++) states[c*MAX_MEMS+m] = '0;
    foreach (passes[p]) begin
      if (!passes[p].valid) continue;
      foreach (passes[p].records[k]) begin
        tj_fuse_record_t r = passes[p].records[k];
        int num = r.cluster * MAX_MEMS + r.mem;
        repair_state_t st;
        if (!applies(r)) continue;
        st = states[num];
        if (r.col) begin
          st.col_en[r.spare] = 1'b1;
          st.col_bit[r.spare] = BIT_W'(r.addr);
        end else begin
          st.row_en[r.spare] = 1'b1;
          st.row_addr[r.spare] = ROW_W'(r.addr);
        end
        states[num] = st;
      end
    end
    foreach (states[num]) begin
      type_entry_t e = entry_of(num / MAX_MEMS, num % MAX_MEMS);
      repair_state_t st = states[num];
      st.row_addr = mask_rows(e, st.row_addr);
      st.row_committed = st.row_en;
      st.col_committed = st.col_en;
      states[num] = state_clean(e, st);
    end
  endfunction

  // A collar keeps only the line bits of its geometry.
  static function bit [MAX_SPARE_ROWS-1:0][ROW_W-1:0] mask_rows(type_entry_t e,
                                                               bit [MAX_SPARE_ROWS-1:0][ROW_W-1:0] rows);
    for (int i = 0; i < MAX_SPARE_ROWS; i++) rows[i] &= ROW_W'(line_mask(e));
    return rows;
  endfunction

  // BOOT BUDGET
  // Words that hold a bit of a walked pass, and the header word that ends the list.
  function int walk_words();
    int last_bit = next_free + (passes.size() < MAX_PASSES ? HEADER_W : 0) - 1;
    if (last_bit >= FUSE_BITS) last_bit = FUSE_BITS - 1;
    return last_bit / 32 + 1;
  endfunction

  function int valid_words();
    int words = 0;
    foreach (passes[p])
      if (passes[p].valid) words += (passes[p].start + passes[p].length - 1) / 32 - passes[p].start / 32 + 1;
    return words;
  endfunction

  // Cycles that every chain needs: the marker and, per slot, the longest segment among the
  // clusters.
  function int shift_cycles();
    int total = MARKER_W;
    for (int slot = 0; slot < mems; slot++) begin
      int longest = 0;
      for (int c = 0; c < clusters; c++) begin
        int length = int'(seg_len_of(entry_of(c, mems - 1 - slot)));
        if (length > longest) longest = length;
      end
      total += longest;
    end
    return total;
  endfunction

  // The planned figure: the CRC walk, then the second read of the valid passes interleaved with
  // the shifts, then the update and release over the link.
  function int boot_estimate(int link_round_trip);
    int stream_reads = READ_CYCLES * valid_words();
    int shifting = shift_cycles();
    return READ_CYCLES * walk_words() + (stream_reads > shifting ? stream_reads : shifting) + 2 * link_round_trip;
  endfunction

  function string budget_text(int link_round_trip);
    return $sformatf("%0d passes (%0d valid, %0d records), walk %0d words, stream %0d words, %0d shifts, estimate %0d",
                     passes.size(), valid_passes(), valid_records(), walk_words(), valid_words(), shift_cycles(),
                     boot_estimate(link_round_trip));
  endfunction
endclass
