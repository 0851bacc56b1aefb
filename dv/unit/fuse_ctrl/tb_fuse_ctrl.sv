module tb_fuse_ctrl;
  import tj_pkg::*;

  localparam int NC = 3;
  localparam int NM = 5;
  localparam int USED_TYPES = 6;
  localparam int FUSE_SIZE = 4096;
  localparam int WORDS = FUSE_SIZE / 32;
  localparam int READ_DELAY = 4;
  localparam bit [15:0] MARK = 16'hC3A5;
  localparam int WATCHDOG_CYCLES = 3_000_000;

  // Types by memory, cluster 0 first. Type 5 is often made spare-less.
  function automatic logic [MAX_CLUSTERS*MAX_MEMS*TYPE_W-1:0] build_map();
    logic [MAX_CLUSTERS*MAX_MEMS*TYPE_W-1:0] map;
    map = '0;
    map[(0*MAX_MEMS+0)*TYPE_W+:TYPE_W] = 4'd0;
    map[(0*MAX_MEMS+1)*TYPE_W+:TYPE_W] = 4'd1;
    map[(0*MAX_MEMS+2)*TYPE_W+:TYPE_W] = 4'd2;
    map[(0*MAX_MEMS+3)*TYPE_W+:TYPE_W] = 4'd3;
    map[(0*MAX_MEMS+4)*TYPE_W+:TYPE_W] = 4'd4;
    map[(1*MAX_MEMS+0)*TYPE_W+:TYPE_W] = 4'd1;
    map[(1*MAX_MEMS+1)*TYPE_W+:TYPE_W] = 4'd1;
    map[(1*MAX_MEMS+2)*TYPE_W+:TYPE_W] = 4'd5;
    map[(1*MAX_MEMS+3)*TYPE_W+:TYPE_W] = 4'd0;
    map[(1*MAX_MEMS+4)*TYPE_W+:TYPE_W] = 4'd2;
    map[(2*MAX_MEMS+0)*TYPE_W+:TYPE_W] = 4'd3;
    map[(2*MAX_MEMS+1)*TYPE_W+:TYPE_W] = 4'd5;
    map[(2*MAX_MEMS+2)*TYPE_W+:TYPE_W] = 4'd4;
    map[(2*MAX_MEMS+3)*TYPE_W+:TYPE_W] = 4'd1;
    map[(2*MAX_MEMS+4)*TYPE_W+:TYPE_W] = 4'd0;
    return map;
  endfunction

  localparam logic [MAX_CLUSTERS*MAX_MEMS*TYPE_W-1:0] MAP = build_map();

  // CLOCK AND DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned now = 0;

  always #5 clk = ~clk;
  always @(posedge clk) now++;

  logic                    fuse_rd;
  logic        [      6:0] fuse_raddr;
  logic        [     31:0] fuse_rdata = '0;
  logic                    fuse_pgm;
  logic        [     11:0] fuse_paddr;
  type_entry_t [TYPES-1:0] type_table;
  logic                    run_busy = 1'b0;
  logic                    boot_busy = 1'b0;
  logic           [NC-1:0] apb_chain_open = '0;
  logic        [     63:0] boot_status = '0;
  logic                    busy;
  logic                    err_valid;
  error_e                  err_code;

  tj_regacc_if acc ();
  tj_fuse_rd_if boot_rd ();
  tj_chain_port_if chain[NC] ();

  tj_fuse #(
      .N_CLUSTERS(NC),
      .N_MEMS    (NM),
      .TYPE_MAP  (MAP)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .fuse_rd_o    (fuse_rd),
      .fuse_raddr_o (fuse_raddr),
      .fuse_rdata_i (fuse_rdata),
      .fuse_pgm_o   (fuse_pgm),
      .fuse_paddr_o (fuse_paddr),
      .regs         (acc),
      .boot_rd      (boot_rd),
      .chain        (chain),
      .type_table_i (type_table),
      .run_busy_i   (run_busy),
      .boot_busy_i  (boot_busy),
      .chain_open_i (apb_chain_open),
      .boot_status_i(boot_status),
      .busy_o       (busy),
      .err_valid_o  (err_valid),
      .err_code_o   (err_code)
  );

  // CHECK BOOKKEEPING
  int checks;
  int errors;
  string first_error;

  function automatic void check(bit ok, string what);
    checks++;
    if (ok) return;
    if (errors == 0) first_error = what;
    errors++;
    $display("[%0d] MISMATCH %s", now, what);
  endfunction

  typedef bit bit_queue_t[$];
  typedef bit [23:0] record_queue_t[$];

  // CHIP STATE
  // Types, repair state and the fuse array, with the pass format written out
  // from the specification.
  class fuse_chip;
    type_entry_t types[USED_TYPES];
    bit row_en[NC][NM][4];
    int row_addr[NC][NM][4];
    bit row_com[NC][NM][4];
    bit col_en[NC][NM][2];
    int col_bit[NC][NM][2];
    bit col_com[NC][NM][2];
    bit fuse_bits[FUSE_SIZE];
    bit refuse[FUSE_SIZE];

    function void clear_array();
      foreach (fuse_bits[a]) begin
        fuse_bits[a] = 1'b0;
        refuse[a] = 1'b0;
      end
    endfunction

    function logic [31:0] word_of(int index);
      logic [31:0] value;
      for (int i = 0; i < 32; i++) value[i] = fuse_bits[32*index+i];
      return value;
    endfunction

    function type_entry_t type_of(int c, int m);
      return types[int'(MAP[(c*MAX_MEMS+m)*TYPE_W+:TYPE_W])];
    endfunction

    function int row_bits(type_entry_t e);
      return int'(e.addr_bits) - int'(e.col_bits);
    endfunction

    function int seg_length(type_entry_t e);
      int length = int'(e.spare_rows) * (1 + row_bits(e)) + int'(e.spare_cols) * 9;
      return length == 0 ? 1 : length;
    endfunction

    function int chain_length(int c);
      int length = 0;
      for (int m = 0; m < NM; m++) length += seg_length(type_of(c, m));
      return length;
    endfunction

    // Segment of one memory as the chain delivers it after MG_CAPTURE_NEW,
    // bit 0 first. Committed spares read as zero.
    function bit_queue_t segment_of(int c, int m);
      type_entry_t e = type_of(c, m);
      int rb = row_bits(e);
      bit_queue_t bits;
      if (e.spare_rows == 0 && e.spare_cols == 0) begin
        bits.push_back(1'b0);
        return bits;
      end
      for (int i = 0; i < int'(e.spare_rows); i++) begin
        bit keep = !row_com[c][m][i];
        bits.push_back(keep && row_en[c][m][i]);
        for (int k = 0; k < rb; k++) bits.push_back(keep && row_addr[c][m][i][k]);
      end
      for (int j = 0; j < int'(e.spare_cols); j++) begin
        bit keep = !col_com[c][m][j];
        bits.push_back(keep && col_en[c][m][j]);
        for (int k = 0; k < 8; k++) bits.push_back(keep && col_bit[c][m][j][k]);
      end
      return bits;
    endfunction

    function bit [23:0] record_word(int c, int m, bit col, int spare, int addr);
      bit [23:0] w;
      w[4:0] = 5'(m);
      w[9:5] = 5'(c);
      w[10] = col;
      w[12:11] = 2'(spare);
      w[23:13] = 11'(addr);
      return w;
    endfunction

    // Records of one repair state per memory, in the pass order of the model.
    function record_queue_t ordered(repair_state_t states[int]);
      tj_dv_pkg::tj_fuse_model order = new();
      tj_dv_pkg::tj_fuse_record_t records[$];
      type_entry_t all_types[TYPES];
      record_queue_t words;
      foreach (all_types[t]) all_types[t] = t < USED_TYPES ? types[t] : '0;
      order.set_layout(NC, NM, all_types, MAP);
      order.records_of(states, records);
      foreach (records[k])
        words.push_back(record_word(records[k].cluster, records[k].mem, records[k].col, records[k].spare,
                                    records[k].addr));
      return words;
    endfunction

    // Records of the new spares.
    function record_queue_t expected_records();
      repair_state_t states[int];
      for (int c = 0; c < NC; c++) begin
        for (int m = 0; m < NM; m++) begin
          repair_state_t st = '0;
          for (int i = 0; i < 4; i++) begin
            st.row_en[i] = row_en[c][m][i] && !row_com[c][m][i];
            st.row_addr[i] = ROW_W'(row_addr[c][m][i]);
          end
          for (int j = 0; j < 2; j++) begin
            st.col_en[j] = col_en[c][m][j] && !col_com[c][m][j];
            st.col_bit[j] = BIT_W'(col_bit[c][m][j]);
          end
          states[c*MAX_MEMS+m] = st;
        end
      end
      return ordered(states);
    endfunction

    // Records decoded from the bits each chain gives out, at the positions the
    // type table gives, for chains that are not what the type table says.
    function record_queue_t decode_streams(bit_queue_t streams[NC]);
      repair_state_t states[int];
      for (int c = 0; c < NC; c++) begin
        int p = 0;
        for (int slot = 0; slot < NM; slot++) begin
          int m = NM - 1 - slot;
          type_entry_t e = type_of(c, m);
          int rb = row_bits(e);
          repair_state_t st = '0;
          for (int i = 0; i < int'(e.spare_rows); i++) begin
            st.row_en[i] = streams[c][p];
            for (int k = 0; k < rb; k++) st.row_addr[i][k] = streams[c][p+1+k];
            p += 1 + rb;
          end
          for (int j = 0; j < int'(e.spare_cols); j++) begin
            st.col_en[j] = streams[c][p];
            for (int k = 0; k < 8; k++) st.col_bit[j][k] = streams[c][p+1+k];
            p += 9;
          end
          if (e.spare_rows == 0 && e.spare_cols == 0) p++;
          states[c*MAX_MEMS+m] = st;
        end
      end
      return ordered(states);
    endfunction

    function bit [15:0] crc16(bit_queue_t bits);
      bit [15:0] crc = 16'hFFFF;
      foreach (bits[k]) begin
        bit feedback = crc[15] ^ bits[k];
        crc = {crc[14:0], 1'b0} ^ (feedback ? 16'h1021 : 16'h0000);
      end
      return crc;
    endfunction

    function int majority(bit [31:0] header);
      bit [9:0] a = header[9:0];
      bit [9:0] b = header[19:10];
      bit [9:0] c = header[29:20];
      return int'((a & b) | (a & c) | (b & c));
    endfunction

    // Header, records and CRC in address order. With spoil set the CRC is
    // complemented.
    function bit_queue_t encode(record_queue_t records, int count, bit spoil);
      bit [9:0] n = 10'(count);
      bit [31:0] header = {2'b00, n, n, n};
      bit [15:0] crc;
      bit_queue_t bits;
      for (int i = 0; i < 32; i++) bits.push_back(header[i]);
      for (int k = 0; k < count; k++) begin
        bit [23:0] w = k < records.size() ? records[k] : '0;
        for (int j = 0; j < 24; j++) bits.push_back(w[j]);
      end
      crc = crc16(bits);
      if (spoil) crc = ~crc;
      for (int i = 0; i < 16; i++) bits.push_back(crc[i]);
      return bits;
    endfunction

    function bit [31:0] header_at(int position);
      bit [31:0] header;
      for (int i = 0; i < 32; i++) header[i] = fuse_bits[position+i];
      return header;
    endfunction

    // Walk of the headers: returns the pass count and the next free bit.
    function void walk(output int passes, output int next_free);
      int position = 0;
      passes = 0;
      while (passes < 4 && position + 32 <= FUSE_SIZE) begin
        bit [31:0] header = header_at(position);
        if (header == '0) break;
        passes++;
        position += 48 + 24 * majority(header);
        if (position > FUSE_SIZE) begin
          position = FUSE_SIZE;
          break;
        end
      end
      next_free = position;
    endfunction

    function void place(int start, bit_queue_t bits);
      foreach (bits[k]) fuse_bits[start+k] = bits[k];
    endfunction

    function void random_types(bit allow_spareless);
      foreach (types[t]) begin
        type_entry_t e = '0;
        e.col_bits = 3'($urandom_range(4, 2));
        e.addr_bits = 4'($urandom_range(13, 8));
        e.width = 8'($urandom_range(144, 8));
        e.latency = 2'($urandom_range(3, 1));
        e.spare_rows = 3'($urandom_range(4, 0));
        e.spare_cols = 2'($urandom_range(2, 0));
        if (t == 5 && allow_spareless && $urandom_range(1, 0) == 1) begin
          e.spare_rows = '0;
          e.spare_cols = '0;
        end
        types[t] = e;
      end
    endfunction

    function void random_repairs(int percent_new);
      for (int c = 0; c < NC; c++) begin
        for (int m = 0; m < NM; m++) begin
          type_entry_t e = type_of(c, m);
          for (int i = 0; i < 4; i++) begin
            row_en[c][m][i]   = i < int'(e.spare_rows) && $urandom_range(99, 0) < percent_new;
            row_addr[c][m][i] = $urandom_range((1 << row_bits(e)) - 1, 0);
            row_com[c][m][i]  = 1'b0;
          end
          for (int j = 0; j < 2; j++) begin
            col_en[c][m][j]  = j < int'(e.spare_cols) && $urandom_range(99, 0) < percent_new;
            col_bit[c][m][j] = $urandom_range(int'(e.width) - 1, 0);
            col_com[c][m][j] = 1'b0;
          end
        end
      end
    endfunction

    // New spares on top of the current ones, as a later test would add them.
    function void add_repairs(int percent_new);
      for (int c = 0; c < NC; c++) begin
        for (int m = 0; m < NM; m++) begin
          type_entry_t e = type_of(c, m);
          for (int i = 0; i < int'(e.spare_rows); i++) begin
            if (!row_en[c][m][i] && $urandom_range(99, 0) < percent_new) begin
              row_en[c][m][i]   = 1'b1;
              row_addr[c][m][i] = $urandom_range((1 << row_bits(e)) - 1, 0);
            end
          end
          for (int j = 0; j < int'(e.spare_cols); j++) begin
            if (!col_en[c][m][j] && $urandom_range(99, 0) < percent_new) begin
              col_en[c][m][j]  = 1'b1;
              col_bit[c][m][j] = $urandom_range(int'(e.width) - 1, 0);
            end
          end
        end
      end
    endfunction

    function int new_record_count();
      record_queue_t records = expected_records();
      return records.size();
    endfunction

    // A pass of random records written straight into the array.
    function void preload_pass(int count, bit valid);
      record_queue_t records;
      bit_queue_t bits;
      int passes;
      int next_free;
      for (int k = 0; k < count; k++) records.push_back(24'($urandom()));
      bits = encode(records, count, !valid);
      walk(passes, next_free);
      place(next_free, bits);
    endfunction
  endclass

  fuse_chip chip = new();

  // EFUSE ARRAY MODEL
  int pulse_addrs[$];
  int pulse_lengths[$];
  longint unsigned pulse_starts[$];
  int read_countdown;
  int read_word;
  bit pulse_on;
  int pulse_at;
  int pulse_len;
  longint unsigned pulse_began;
  logic [31:0] garbage = 32'h1;

  // Data is on fuse_rdata in the fourth cycle after the strobe only.
  always @(posedge clk) begin
    garbage <= garbage * 32'd1103515245 + 32'd12345;
    fuse_rdata <= read_countdown == 2 ? chip.word_of(read_word) : garbage;
    if (read_countdown > 0) read_countdown <= read_countdown - 1;
    if (!rst_n) begin
      pulse_on <= 1'b0;
    end else if (fuse_rd) begin
      check(read_countdown <= 1, "fuse read while a read is outstanding");
      check(!fuse_pgm && !pulse_on, "fuse read during a pulse");
      read_word <= int'(fuse_raddr);
      read_countdown <= READ_DELAY;
    end
    if (fuse_pgm && rst_n) begin
      check(read_countdown <= 1, "pulse while a read is outstanding");
      if (!pulse_on) begin
        pulse_on <= 1'b1;
        pulse_at <= int'(fuse_paddr);
        pulse_len <= 1;
        pulse_began <= now;
      end else begin
        pulse_len <= pulse_len + 1;
        check(int'(fuse_paddr) == pulse_at, "fuse_paddr moved during a pulse");
      end
    end else if (pulse_on) begin
      pulse_on <= 1'b0;
      pulse_addrs.push_back(pulse_at);
      pulse_lengths.push_back(pulse_len);
      pulse_starts.push_back(pulse_began);
      if (!chip.refuse[pulse_at]) chip.fuse_bits[pulse_at] = 1'b1;
    end
  end

  // CLUSTER LINK MODEL
  // Each cluster answers chain commands after cmd_delay cycles and returns
  // every shifted bit after its own down and up latency.
  typedef struct {
    longint unsigned due;
    bit data;
  } timed_bit_t;

  logic [NC-1:0] m_busy;
  logic [NC-1:0] m_ack;
  logic [NC-1:0] m_refused;
  logic [NC-1:0] m_marker_ok;
  logic [NC-1:0] m_out_valid;
  logic [NC-1:0] m_out_data;
  bit link_ready[NC];
  int dn_delay[NC];
  int up_delay[NC];
  int cmd_delay[NC];
  bit extra_flop[NC];  // a chain one bit longer than the type table says
  int refuse_opens[NC];  // OPEN commands still to be refused by the cluster
  int extra_from_open[NC];  // the extra flop appears at this OPEN, 0 for never
  bit chain_open[NC];
  bit chain_bits[NC][$];
  bit in_stream[NC][$];
  bit out_stream[NC][$];
  int open_count[NC];
  int close_count[NC];
  int commit_count[NC];
  int shifts[NC];
  int last_close_shifts[NC];
  timed_bit_t dn_queue[NC][$];
  timed_bit_t up_queue[NC][$];
  longint unsigned cmd_due[NC];
  link_chain_e cmd_taken[NC];

  for (genvar c = 0; c < NC; c++) begin : g_link
    assign chain[c].cmd_busy = m_busy[c];
    assign chain[c].cmd_ack = m_ack[c];
    assign chain[c].cmd_refused = m_refused[c];
    assign chain[c].cmd_marker_ok = m_marker_ok[c];
    assign chain[c].out_valid = m_out_valid[c];
    assign chain[c].out_data = m_out_data[c];
    assign chain[c].ready = link_ready[c];

    always @(posedge clk) begin
      m_ack[c] <= 1'b0;
      m_refused[c] <= 1'b0;
      m_marker_ok[c] <= 1'b0;
      m_out_valid[c] <= 1'b0;
      if (!rst_n) begin
        m_busy[c] <= 1'b0;
        chain_open[c] = 1'b0;
        dn_queue[c].delete();
        up_queue[c].delete();
      end else begin
        check(!chain[c].release_req, "release request from the fuse controller");

        // a link restart closes the chain and loses the bits on the way
        if (!link_ready[c]) begin
          chain_open[c] = 1'b0;
          dn_queue[c].delete();
          up_queue[c].delete();
        end

        // command in
        if (chain[c].cmd_req) begin
          check(!m_busy[c], $sformatf("cluster %0d: command while one is outstanding", c));
          if (!link_ready[c]) begin
            m_ack[c] <= 1'b1;
            m_refused[c] <= 1'b1;
          end else begin
            m_busy[c] <= 1'b1;
            cmd_due[c]   = now + longint'(cmd_delay[c]);
            cmd_taken[c] = chain[c].cmd;
            if (chain[c].cmd == LCH_OPEN_NEW)
              check(int'(chain[c].cmd_length) == chip.chain_length(c), $sformatf(
                    "cluster %0d: OPEN length %0d, chain is %0d", c, chain[c].cmd_length, chip.chain_length(c)));
          end
        end

        // command answered
        if (m_busy[c] && !link_ready[c]) begin
          m_busy[c] <= 1'b0;
          m_ack[c] <= 1'b1;
          m_refused[c] <= 1'b1;
        end else if (m_busy[c] && now >= cmd_due[c]) begin
          m_busy[c] <= 1'b0;
          m_ack[c]  <= 1'b1;
          unique case (cmd_taken[c])
            LCH_OPEN_NEW: begin
              if (refuse_opens[c] != 0) begin
                refuse_opens[c]--;
                m_refused[c] <= 1'b1;
              end else begin
                open_count[c]++;
                if (extra_from_open[c] != 0 && open_count[c] >= extra_from_open[c]) extra_flop[c] = 1'b1;
                chain_bits[c].delete();
                if (extra_flop[c]) chain_bits[c].push_back(1'b0);
                // the cluster's own length check fails on the extra flop
                m_marker_ok[c] <= !extra_flop[c];
                for (int slot = 0; slot < NM; slot++)
                chain_bits[c] = {chain_bits[c], chip.segment_of(c, NM - 1 - slot)};
                in_stream[c].delete();
                out_stream[c].delete();
                shifts[c] = 0;
                chain_open[c] = 1'b1;
              end
            end
            LCH_CLOSE: begin
              close_count[c]++;
              last_close_shifts[c] = shifts[c];
              chain_open[c] = 1'b0;
            end
            LCH_COMMIT: begin
              commit_count[c]++;
              for (int m = 0; m < NM; m++) begin
                for (int i = 0; i < 4; i++) if (chip.row_en[c][m][i]) chip.row_com[c][m][i] = 1'b1;
                for (int j = 0; j < 2; j++) if (chip.col_en[c][m][j]) chip.col_com[c][m][j] = 1'b1;
              end
            end
            default: check(0, $sformatf("cluster %0d: unexpected chain command %s", c, cmd_taken[c].name()));
          endcase
        end

        // shifts
        if (chain[c].shift) begin
          if (link_ready[c]) dn_queue[c].push_back('{due: now + longint'(dn_delay[c]), data: chain[c].shift_data});
        end else begin
          check(!chain[c].shift_data, "shift data without a shift");
        end
        while (dn_queue[c].size() != 0 && dn_queue[c][0].due <= now) begin
          timed_bit_t in_bit;
          bit leaving;
          in_bit = dn_queue[c].pop_front();
          check(chain_open[c], $sformatf("cluster %0d: shift with no chain open", c));
          leaving = chain_bits[c].size() != 0 ? chain_bits[c].pop_front() : 1'b0;
          chain_bits[c].push_back(in_bit.data);
          in_stream[c].push_back(in_bit.data);
          out_stream[c].push_back(leaving);
          shifts[c]++;
          up_queue[c].push_back('{due: now + 1 + longint'(up_delay[c]), data: leaving});
        end
        if (up_queue[c].size() != 0 && up_queue[c][0].due <= now && link_ready[c]) begin
          timed_bit_t out_bit;
          out_bit = up_queue[c].pop_front();
          m_out_valid[c] <= 1'b1;
          m_out_data[c]  <= out_bit.data;
        end
      end
    end
  end

  // ERROR CODES SEEN
  error_e codes[$];
  longint unsigned code_times[$];

  always @(posedge clk) begin
    if (rst_n && err_valid) begin
      codes.push_back(err_code);
      code_times.push_back(now);
    end
  end

  function automatic bit saw_code(error_e code);
    foreach (codes[k]) if (codes[k] == code) return 1'b1;
    return 1'b0;
  endfunction

  // REGISTER ACCESS
  localparam bit [15:0] A_CTRL = 16'h0400;
  localparam bit [15:0] A_STATUS = 16'h0404;
  localparam bit [15:0] A_PULSE = 16'h0408;
  localparam bit [15:0] A_ERR_ADDR = 16'h040C;
  localparam bit [15:0] A_ERR_COUNT = 16'h0410;
  localparam bit [15:0] A_BOOT_STATUS = 16'h0414;
  localparam bit [15:0] A_BOOT_CHAIN_ERR = 16'h0418;

  initial begin
    acc.req = 1'b0;
    acc.write = 1'b0;
    acc.addr = '0;
    acc.wdata = '0;
    boot_rd.req = 1'b0;
    boot_rd.addr = '0;
  end

  task automatic access (bit write, bit [15:0] addr, bit [31:0] wdata, output bit [31:0] rdata, output bit error);
    @(negedge clk);
    acc.req   = 1'b1;
    acc.write = write;
    acc.addr  = addr;
    acc.wdata = wdata;
    do @(negedge clk); while (!acc.ack);
    rdata = acc.rdata;
    error = acc.error;
    @(posedge clk);
    #1;
    acc.req   = 1'b0;
    acc.write = 1'b0;
  endtask

  task automatic reg_write(bit [15:0] addr, bit [31:0] wdata, bit expect_error = 0);
    bit [31:0] rdata;
    bit error;
    access (1'b1, addr, wdata, rdata, error);
    check(error == expect_error, $sformatf(
          "write 0x%04h = 0x%08h: error %0d, expected %0d", addr, wdata, error, expect_error));
  endtask

  task automatic reg_read(bit [15:0] addr, output bit [31:0] rdata);
    bit error;
    access (1'b0, addr, '0, rdata, error);
    check(!error, $sformatf("read 0x%04h refused", addr));
  endtask

  // PASS RUNNER
  // Programs one pass and checks the array, the pulses, the registers and the
  // commit against what the specification gives for the starting state.
  typedef enum {
    OUT_DONE,        // programmed and committed
    OUT_EMPTY,       // nothing to program
    OUT_FULL,        // refused, no room or four passes
    OUT_CHAIN,       // refused, marker not found
    OUT_BIT,         // programmed, bit errors, not committed
    OUT_HEADER,      // header read back wrong, stopped
    OUT_LATE_CHAIN,  // marker lost in the second read-out
    OUT_LINK,        // refused, a cluster refused its OPEN
    OUT_LOST         // programmed and committed, a link was not ready in the commit window
  } outcome_e;

  int pulse_width = 4;
  bit expect_lost = 1'b0;  // a link is dropped in the commit window of a refused or failed pass

  task automatic wait_idle();
    int guard = 0;
    do begin
      @(negedge clk);
      guard++;
    end while (busy && guard < WATCHDOG_CYCLES);
    check(!busy, "pass did not end");
  endtask

  task automatic run_pass(string name, outcome_e outcome);
    record_queue_t records;
    record_queue_t written;
    bit_queue_t intended;
    bit start_image[FUSE_SIZE];
    int passes;
    int next_free;
    int count;
    int expected_pulses[$];
    int error_bits[$];
    bit [31:0] status;
    bit [31:0] value;
    bit committed;
    bit spoil;
    int opens_before[NC];
    bit refused_open[NC];
    int commits_before[NC];

    chip.walk(passes, next_free);
    records = chip.expected_records();
    count = records.size();
    start_image = chip.fuse_bits;
    foreach (opens_before[c]) opens_before[c] = open_count[c];
    foreach (refused_open[c]) refused_open[c] = refuse_opens[c] != 0;
    foreach (commits_before[c]) commits_before[c] = commit_count[c];
    pulse_addrs.delete();
    pulse_lengths.delete();
    pulse_starts.delete();
    codes.delete();
    code_times.delete();

    reg_write(A_PULSE, 32'(pulse_width));
    reg_write(A_CTRL, 32'h1);
    @(negedge clk);
    check(busy, {name, ": busy after PROGRAM"});
    wait_idle();
    repeat (4) @(negedge clk);

    // intended pass and the bits that must be pulsed
    written = records;
    spoil   = 1'b0;
    if (outcome == OUT_LATE_CHAIN) begin
      written = chip.decode_streams(out_stream);
      spoil   = 1'b1;
    end
    intended = chip.encode(written, count, spoil);
    if (outcome inside {OUT_DONE, OUT_BIT, OUT_LATE_CHAIN, OUT_LOST}) begin
      foreach (intended[k]) if (intended[k]) expected_pulses.push_back(next_free + k);
    end else if (outcome == OUT_HEADER) begin
      for (int k = 0; k < 32; k++) if (intended[k]) expected_pulses.push_back(next_free + k);
    end

    check(pulse_addrs.size() == expected_pulses.size(), $sformatf(
          "%s: %0d pulses, expected %0d", name, pulse_addrs.size(), expected_pulses.size()));
    foreach (pulse_addrs[k]) begin
      if (k < expected_pulses.size())
        check(pulse_addrs[k] == expected_pulses[k], $sformatf(
              "%s: pulse %0d on bit %0d, expected %0d", name, k, pulse_addrs[k], expected_pulses[k]));
      check(pulse_lengths[k] == pulse_width, $sformatf("%s: pulse %0d lasted %0d cycles", name, k, pulse_lengths[k]));
    end

    // array: every intended 1 that was not refused is blown, nothing else
    for (int a = 0; a < FUSE_SIZE; a++) begin
      bit expect_bit = start_image[a];
      int k = a - next_free;
      if (k >= 0 && k < intended.size() && intended[k] && !chip.refuse[a]) begin
        if (outcome inside {OUT_DONE, OUT_BIT, OUT_LATE_CHAIN, OUT_LOST} || (outcome == OUT_HEADER && k < 32))
          expect_bit = 1'b1;
      end
      if (chip.fuse_bits[a] != expect_bit) begin
        check(0, $sformatf("%s: fuse bit %0d is %0d, expected %0d", name, a, chip.fuse_bits[a], expect_bit));
        break;
      end
    end

    // Bad bits in the order they are found: word by word, the refused bits at
    // their own verify reads, then the rest at the compare of the word.
    if (outcome inside {OUT_DONE, OUT_BIT, OUT_LATE_CHAIN, OUT_HEADER, OUT_LOST}) begin
      int last = outcome == OUT_HEADER ? 32 : intended.size();
      for (int w = next_free / 32; w <= (next_free + last - 1) / 32; w++) begin
        for (int a = 32 * w; a < 32 * w + 32; a++) begin
          int k = a - next_free;
          if (k >= 0 && k < last && intended[k] && !chip.fuse_bits[a]) error_bits.push_back(a);
        end
        for (int a = 32 * w; a < 32 * w + 32; a++) begin
          int k = a - next_free;
          if (k >= 0 && k < last && !intended[k] && chip.fuse_bits[a]) error_bits.push_back(a);
        end
      end
    end

    // a refused bit is reported before the next pulse starts
    foreach (pulse_addrs[p]) begin
      if (!chip.fuse_bits[pulse_addrs[p]]) begin
        longint unsigned reported = 0;
        foreach (codes[k]) begin
          if (codes[k] == ERR_FUSE_BIT && reported == 0) reported = code_times[k];
        end
        check(reported != 0 && (p + 1 >= pulse_starts.size() || reported < pulse_starts[p+1]), $sformatf(
              "%s: refused bit %0d reported at %0d, next pulse at %0d",
              name,
              pulse_addrs[p],
              reported,
              p + 1 < pulse_starts.size() ? pulse_starts[p+1] : 0
              ));
        break;
      end
    end

    // registers
    reg_read(A_STATUS, status);
    check(status[0] == 1'b0, {name, ": FUSE_STATUS.busy after the pass"});
    check(status[1] == 1'b1, {name, ": FUSE_STATUS.done"});
    check(status[2] == (outcome != OUT_DONE && outcome != OUT_EMPTY), $sformatf(
          "%s: FUSE_STATUS.error %0d", name, status[2]));
    check(status[3] == (outcome inside {OUT_FULL, OUT_CHAIN, OUT_LINK}), $sformatf(
          "%s: FUSE_STATUS.refused %0d", name, status[3]));
    check(int'(status[6:4]) == passes, $sformatf("%s: passes %0d, expected %0d", name, status[6:4], passes));
    if (passes < 4 && outcome != OUT_LINK) begin
      check(int'(status[15:8]) == (count > 255 ? 255 : count), $sformatf(
            "%s: records %0d, expected %0d", name, status[15:8], count));
    end
    check(int'(status[28:16]) == next_free, $sformatf(
          "%s: next free bit %0d, expected %0d", name, status[28:16], next_free));
    check(status[29] == (outcome == OUT_LOST || expect_lost), $sformatf(
          "%s: FUSE_STATUS.commit_lost %0d", name, status[29]));

    reg_read(A_ERR_COUNT, value);
    check(int'(value[15:0]) == error_bits.size(), $sformatf(
          "%s: FUSE_ERR_COUNT %0d, expected %0d", name, value[15:0], error_bits.size()));
    reg_read(A_ERR_ADDR, value);
    if (error_bits.size() != 0) begin
      check(value[31] && int'(value[11:0]) == error_bits[0], $sformatf(
            "%s: FUSE_ERR_ADDR 0x%08h, expected bit %0d", name, value, error_bits[0]));
    end else begin
      check(value == '0, $sformatf("%s: FUSE_ERR_ADDR 0x%08h with no bad bit", name, value));
    end

    // error codes
    unique case (outcome)
      OUT_DONE, OUT_EMPTY: check(codes.size() == 0, $sformatf("%s: %0d error codes", name, codes.size()));
      OUT_FULL: check(saw_code(ERR_FUSE_FULL), {name, ": no ERR_FUSE_FULL"});
      OUT_LINK, OUT_LOST: check(saw_code(ERR_LINK), {name, ": no ERR_LINK"});
      OUT_CHAIN: check(saw_code(ERR_CHAIN), {name, ": no ERR_CHAIN"});
      OUT_BIT, OUT_HEADER: check(saw_code(ERR_FUSE_BIT), {name, ": no ERR_FUSE_BIT"});
      OUT_LATE_CHAIN: check(saw_code(ERR_CHAIN), {name, ": no ERR_CHAIN"});
      default: ;
    endcase

    // chain commands
    committed = outcome inside {OUT_DONE, OUT_LOST};
    foreach (opens_before[c]) begin
      int opens = open_count[c] - opens_before[c];
      int expect_opens = (outcome == OUT_FULL && passes == 4) || refused_open[c] ? 0 :
                         outcome inside {OUT_DONE, OUT_BIT, OUT_LATE_CHAIN, OUT_LOST} ? 2 : 1;
      check(opens == expect_opens, $sformatf(
            "%s: cluster %0d opened %0d times, expected %0d", name, c, opens, expect_opens));
      check(!chain_open[c], $sformatf("%s: cluster %0d chain left open", name, c));
      check((commit_count[c] - commits_before[c]) == int'(committed), $sformatf(
            "%s: cluster %0d commits %0d", name, c, commit_count[c] - commits_before[c]));
      if (expect_opens != 0 && !extra_flop[c] && outcome != OUT_LINK) begin
        check(last_close_shifts[c] == chip.chain_length(c) + 16, $sformatf(
              "%s: cluster %0d shifted %0d bits, chain %0d plus marker",
              name,
              c,
              last_close_shifts[c],
              chip.chain_length(
                  c
              )
              ));
        for (int k = 0; k < 16 && k < in_stream[c].size(); k++)
        check(in_stream[c][k] == MARK[k], $sformatf("%s: cluster %0d marker bit %0d", name, c, k));
      end
    end
    $display("[%0d] %s: %0d records at bit %0d, %0d pulses, %0d bad bits, outcome %s", now, name, count, next_free,
             pulse_addrs.size(), error_bits.size(), outcome.name());
  endtask

  // One process runs every pass, so the checks are compiled once.
  string pass_name;
  outcome_e pass_outcome;
  event pass_start;
  event pass_end;

  initial begin
    forever begin
      @(pass_start);
      run_pass(pass_name, pass_outcome);
      ->pass_end;
    end
  end

  task automatic program_pass(string name, outcome_e outcome);
    pass_name = name;
    pass_outcome = outcome;
    ->pass_start;
    @(pass_end);
  endtask

  task automatic reset_chip();
    chip.clear_array();
    foreach (link_ready[c]) begin
      link_ready[c] = 1'b1;
      dn_delay[c] = $urandom_range(6, 0);
      up_delay[c] = $urandom_range(6, 0);
      cmd_delay[c] = $urandom_range(12, 2);
      extra_flop[c] = 1'b0;
      extra_from_open[c] = 0;
      refuse_opens[c] = 0;
    end
  endtask

  task automatic load_types(bit allow_spareless);
    chip.random_types(allow_spareless);
    foreach (type_table[t]) type_table[t] = t < USED_TYPES ? chip.types[t] : '0;
  endtask

  // TESTS
  task automatic test_basic();
    load_types(1);
    chip.random_repairs(40);
    program_pass("first pass", chip.new_record_count() == 0 ? OUT_EMPTY : OUT_DONE);
    chip.add_repairs(30);
    program_pass("second pass", chip.new_record_count() == 0 ? OUT_EMPTY : OUT_DONE);
    chip.add_repairs(50);
    pulse_width = 100;
    program_pass("third pass", chip.new_record_count() == 0 ? OUT_EMPTY : OUT_DONE);
  endtask

  task automatic test_random();
    for (int round = 0; round < 6; round++) begin
      reset_chip();
      load_types(1);
      chip.random_repairs($urandom_range(80, 10));
      pulse_width = $urandom_range(9, 1);
      if ($urandom_range(1, 0) == 1) chip.preload_pass($urandom_range(20, 1), $urandom_range(1, 0));
      program_pass($sformatf("round %0d", round), chip.new_record_count() == 0 ? OUT_EMPTY : OUT_DONE);
    end
  endtask

  task automatic test_empty();
    load_types(1);
    chip.random_repairs(0);
    program_pass("no new spares", OUT_EMPTY);
    chip.random_repairs(60);
    for (int c = 0; c < NC; c++) begin
      for (int m = 0; m < NM; m++) begin
        for (int i = 0; i < 4; i++) chip.row_com[c][m][i] = chip.row_en[c][m][i];
        for (int j = 0; j < 2; j++) chip.col_com[c][m][j] = chip.col_en[c][m][j];
      end
    end
    program_pass("only committed spares", OUT_EMPTY);
  endtask

  task automatic test_full();
    load_types(0);
    chip.random_repairs(50);
    for (int p = 0; p < 4; p++) chip.preload_pass($urandom_range(6, 1), p != 2);
    program_pass("four passes present", OUT_FULL);

    reset_chip();
    chip.random_repairs(100);
    chip.preload_pass((FUSE_SIZE - 48 - 60) / 24, 1);
    program_pass("no room", chip.new_record_count() == 0 ? OUT_EMPTY : OUT_FULL);

    // a header whose count runs past the array leaves nothing free
    reset_chip();
    chip.preload_pass(3, 1);
    begin
      int passes;
      int next_free;
      chip.walk(passes, next_free);
      for (int i = 0; i < 30; i++) chip.fuse_bits[next_free+i] = 1'b1;
    end
    program_pass("count past the end", OUT_FULL);
  endtask

  task automatic test_marker();
    load_types(1);
    chip.random_repairs(50);
    extra_flop[$urandom_range(NC-1, 0)] = 1'b1;
    program_pass("length mismatch", OUT_CHAIN);

    reset_chip();
    chip.random_repairs(50);
    begin
      int victim = $urandom_range(NC - 1, 0);
      extra_from_open[victim] = open_count[victim] + 2;
    end
    program_pass("mismatch in the second read-out", chip.new_record_count() == 0 ? OUT_EMPTY : OUT_LATE_CHAIN);
  endtask

  task automatic test_refused_bits();
    record_queue_t records;
    bit_queue_t bits;
    int passes;
    int next_free;
    int ones[$];

    // a record bit
    load_types(0);
    chip.random_repairs(60);
    chip.walk(passes, next_free);
    records = chip.expected_records();
    bits = chip.encode(records, records.size(), 0);
    for (int k = 32; k < bits.size() - 16; k++) if (bits[k]) ones.push_back(next_free + k);
    chip.refuse[ones[$urandom_range(ones.size()-1, 0)]] = 1'b1;
    program_pass("refused record bit", OUT_BIT);

    // one header copy
    reset_chip();
    chip.random_repairs(60);
    chip.walk(passes, next_free);
    records = chip.expected_records();
    bits = chip.encode(records, records.size(), 0);
    ones.delete();
    for (int k = 0; k < 10; k++) if (bits[k]) ones.push_back(next_free + k);
    chip.refuse[ones[$urandom_range(ones.size()-1, 0)]] = 1'b1;
    program_pass("refused header bit", OUT_BIT);
    chip.walk(passes, next_free);
    check(passes == 1, "later passes stay reachable after a refused header bit");

    // the same count bit in two copies
    reset_chip();
    chip.random_repairs(60);
    chip.walk(passes, next_free);
    records = chip.expected_records();
    bits = chip.encode(records, records.size(), 0);
    ones.delete();
    for (int k = 0; k < 10; k++) if (bits[k]) ones.push_back(k);
    begin
      int k = ones[$urandom_range(ones.size()-1, 0)];
      chip.refuse[next_free+k] = 1'b1;
      chip.refuse[next_free+k+10] = 1'b1;
    end
    program_pass("refused count in two copies", OUT_HEADER);

    // a 1 already in the way of a 0
    reset_chip();
    chip.random_repairs(60);
    chip.preload_pass(2, 1);
    chip.walk(passes, next_free);
    records = chip.expected_records();
    bits = chip.encode(records, records.size(), 0);
    ones.delete();
    for (int k = 32; k < bits.size(); k++) if (!bits[k]) ones.push_back(next_free + k);
    chip.fuse_bits[ones[$urandom_range(ones.size()-1, 0)]] = 1'b1;
    program_pass("stray 1 in the pass area", OUT_BIT);
  endtask

  task automatic test_link_lost();
    record_queue_t records;
    bit [31:0] value;
    int passes;
    int next_free;
    int count;
    bit_queue_t stored;
    bit_queue_t covered;
    bit [15:0] crc;
    int victim = $urandom_range(NC - 1, 0);

    load_types(0);
    chip.random_repairs(70);
    chip.walk(passes, next_free);
    records = chip.expected_records();
    count   = records.size();
    codes.delete();
    reg_write(A_PULSE, 32'(pulse_width));
    reg_write(A_CTRL, 32'h1);
    wait (pulse_addrs.size() >= 3 * $countones(count) + 10);
    link_ready[victim] = 1'b0;
    wait_idle();
    repeat (4) @(negedge clk);
    check(saw_code(ERR_LINK), "link lost: no ERR_LINK");
    reg_read(A_STATUS, value);
    check(value[2] && !value[3] && value[29], $sformatf("link lost: FUSE_STATUS 0x%08h", value));
    check(commit_count[victim] == 0, "link lost: commit sent");

    // the records that made it are a prefix, then zero records, and the CRC
    // cannot match what is stored
    for (int k = 0; k < 48 + 24 * count; k++) stored.push_back(chip.fuse_bits[next_free+k]);
    begin
      bit zeros = 1'b0;
      for (int r = 0; r < count; r++) begin
        bit [23:0] w;
        for (int j = 0; j < 24; j++) w[j] = stored[32+24*r+j];
        if (w != records[r]) begin
          check(w == '0, $sformatf("link lost: record %0d is 0x%06h, neither its own nor zero", r, w));
          zeros = 1'b1;
        end else if (zeros && w != '0) begin
          check(0, $sformatf("link lost: record %0d follows a zero record", r));
        end
      end
    end
    for (int k = 0; k < 32 + 24 * count; k++) covered.push_back(stored[k]);
    for (int i = 0; i < 16; i++) crc[i] = stored[32+24*count+i];
    check(crc == ~chip.crc16(covered), "link lost: CRC is not the complement of the stored data");
    link_ready[victim] = 1'b1;

    // a cluster that refuses its OPEN stops the pass before any bit
    reset_chip();
    chip.random_repairs(50);
    refuse_opens[$urandom_range(NC-1, 0)] = 1;
    program_pass("refused OPEN", OUT_LINK);
  endtask

  // LINK DROPS
  // One link is dropped for a few cycles at a point of the next pass, with
  // nothing outstanding on it. The state at the restore is kept for checks.
  typedef enum {
    DROP_HEADER,  // at the first pulse
    DROP_CLOSED,  // three cycles after every second LCH_CLOSE is answered
    DROP_COUNT    // four cycles after the count read-out's OPEN is answered
  } drop_e;

  drop_e drop_at;
  int drop_cluster;
  int drop_cycles;
  int drop_closes[NC];
  int drop_opens;
  bit drop_busy;
  int drop_commits;
  int drop_opened;
  event drop_go;

  initial begin
    forever begin
      @(drop_go);
      unique case (drop_at)
        DROP_HEADER: @(posedge fuse_pgm);
        DROP_CLOSED: begin
          for (int c = 0; c < NC; c++) wait (close_count[c] >= drop_closes[c]);
          repeat (3) @(negedge clk);
        end
        DROP_COUNT: begin
          wait (open_count[drop_cluster] >= drop_opens);
          repeat (4) @(negedge clk);
        end
        default: ;
      endcase
      link_ready[drop_cluster] = 1'b0;
      repeat (drop_cycles) @(negedge clk);
      link_ready[drop_cluster] = 1'b1;
      drop_busy = busy;
      drop_commits = commit_count[drop_cluster];
      drop_opened = open_count[drop_cluster];
    end
  end

  task automatic new_spares(int percent);
    do chip.random_repairs(percent); while (chip.new_record_count() == 0);
  endtask

  // A link that is not ready for a few cycles of the commit window must keep
  // the pass from reading as a success.
  task automatic test_commit_lost();
    bit [31:0] value;
    int opens;
    int commits;

    drop_cluster = $urandom_range(NC - 1, 0);

    // between the read-outs, during the header pulses
    load_types(0);
    new_spares(50);
    opens = open_count[drop_cluster];
    drop_at = DROP_HEADER;
    drop_cycles = 3;
    ->drop_go;
    program_pass("link down in the header", OUT_LOST);
    check(drop_opened == opens + 1, "header case: the second read-out opened with the link down");

    // after the second read-out, before LCH_COMMIT
    reset_chip();
    new_spares(50);
    foreach (drop_closes[c]) drop_closes[c] = close_count[c] + 2;
    commits = commit_count[drop_cluster];
    drop_at = DROP_CLOSED;
    drop_cycles = 2;
    ->drop_go;
    program_pass("link down before the commit", OUT_LOST);
    check(drop_busy && drop_commits == commits, "closed case: LCH_COMMIT came before the link was back");

    // the next accepted PROGRAM clears the flag
    reg_write(A_CTRL, 32'h1);
    reg_read(A_STATUS, value);
    check(value[0] && value[29:1] == '0, $sformatf("FUSE_STATUS 0x%08h after PROGRAM was taken", value));
    wait_idle();

    // in the count read-out: refused as before, and the flag is set
    reset_chip();
    new_spares(50);
    drop_opens = open_count[drop_cluster] + 1;
    drop_at = DROP_COUNT;
    drop_cycles = 1;
    ->drop_go;
    expect_lost = 1'b1;
    program_pass("link down in the count read-out", OUT_LINK);
    expect_lost = 1'b0;
  endtask

  task automatic test_registers();
    bit [31:0] value;

    load_types(0);
    chip.random_repairs(30);

    reg_read(A_PULSE, value);
    check(value == 32'd100, $sformatf("FUSE_PULSE reset value %0d", value));
    reg_read(A_CTRL, value);
    check(value == '0, "FUSE_CTRL reads zero");

    // refused PROGRAM writes
    codes.delete();
    run_busy = 1'b1;
    reg_write(A_CTRL, 32'h1, 1);
    reg_write(A_PULSE, 32'd7, 1);
    run_busy  = 1'b0;
    boot_busy = 1'b1;
    reg_write(A_CTRL, 32'h1, 1);
    boot_busy = 1'b0;
    apb_chain_open[2] = 1'b1;
    reg_write(A_CTRL, 32'h1, 1);
    link_ready[1] = 1'b0;
    reg_write(A_CTRL, 32'h1, 1);
    apb_chain_open = '0;
    reg_write(A_CTRL, 32'h1, 1);
    link_ready[1] = 1'b1;
    reg_write(A_PULSE, 32'd0);
    reg_write(A_CTRL, 32'h1, 1);
    repeat (4) @(negedge clk);
    check(
        codes.size() == 6 && codes[0] == ERR_BUSY && codes[1] == ERR_BUSY && codes[2] == ERR_BUSY &&
          codes[3] == ERR_BUSY && codes[4] == ERR_LINK && codes[5] == ERR_CONFIG,
        $sformatf("refusal codes %p", codes));
    foreach (open_count[c]) check(open_count[c] == 0, $sformatf("cluster %0d opened by a refused PROGRAM", c));
    check(!busy && pulse_addrs.size() == 0, "a refused PROGRAM started something");
    reg_read(A_STATUS, value);
    check(value == '0, $sformatf("FUSE_STATUS 0x%08h after refusals only", value));

    // writes that are not PROGRAM
    codes.delete();
    reg_write(A_CTRL, 32'h0);
    reg_write(A_STATUS, 32'h1, 1);
    reg_write(A_ERR_ADDR, 32'h1, 1);
    reg_write(A_ERR_COUNT, 32'h1, 1);
    reg_write(A_BOOT_STATUS, 32'h1, 1);
    reg_write(A_BOOT_CHAIN_ERR, 32'h1, 1);
    reg_write(16'h041C, 32'h1, 1);
    reg_write(16'h04FC, 32'h1, 1);
    begin
      bit [31:0] rdata;
      bit error;
      access (1'b0, 16'h0420, '0, rdata, error);
      check(error && rdata == '0, "read of an unmapped fuse address");
    end
    check(codes.size() == 0 && !busy, "plain register writes raised a code or started a pass");
    reg_write(A_PULSE, 32'hABCD_1234);
    reg_read(A_PULSE, value);
    check(value == 32'h1234, $sformatf("FUSE_PULSE 0x%08h", value));

    // boot registers pass through
    boot_status = 64'h0000_0005_0123_4567;
    reg_read(A_BOOT_STATUS, value);
    check(value == 32'h0123_4567, "BOOT_STATUS");
    reg_read(A_BOOT_CHAIN_ERR, value);
    check(value == 32'h5, "BOOT_CHAIN_ERR");
    boot_status = '0;

    // FUSE_PULSE and a second PROGRAM during a pass
    reg_write(A_PULSE, 32'd30);
    codes.delete();
    reg_write(A_CTRL, 32'h1);
    reg_write(A_PULSE, 32'd5, 1);
    reg_write(A_CTRL, 32'h1, 1);
    reg_read(A_STATUS, value);
    check(value[0], "FUSE_STATUS.busy during a pass");
    check(saw_code(ERR_BUSY), "second PROGRAM: no ERR_BUSY");
    wait_idle();
    reg_read(A_PULSE, value);
    check(value == 32'd30, "FUSE_PULSE changed by a locked write");
    foreach (pulse_lengths[k]) check(pulse_lengths[k] == 30, "pulse width during the locked write");
  endtask

  task automatic test_boot_reads();
    bit [31:0] value;
    for (int a = 0; a < FUSE_SIZE; a++) chip.fuse_bits[a] = 1'($urandom_range(1, 0));
    for (int n = 0; n < 40; n++) begin
      int word = $urandom_range(WORDS - 1, 0);
      longint unsigned asked;
      int wait_cycles = 0;
      @(negedge clk);
      check(!boot_rd.busy, "loader port busy while idle");
      boot_rd.req = 1'b1;
      boot_rd.addr = 7'(word);
      asked = now;
      @(negedge clk);
      boot_rd.req = 1'b0;
      while (!boot_rd.ack && wait_cycles < 20) begin
        check(boot_rd.busy, "loader port not busy with a read in flight");
        @(negedge clk);
        wait_cycles++;
      end
      check(boot_rd.ack && boot_rd.data == chip.word_of(word), $sformatf(
            "loader read of word %0d: 0x%08h, expected 0x%08h", word, boot_rd.data, chip.word_of(word)));
      check(now - asked == 6, $sformatf("loader read answered after %0d cycles", now - asked));
      if ($urandom_range(1, 0) == 1) begin
        @(negedge clk);
        check(!boot_rd.ack, "loader ack longer than one cycle");
      end
    end

    // busy during a pass
    reset_chip();
    load_types(0);
    chip.random_repairs(30);
    reg_write(A_PULSE, 32'd3);
    reg_write(A_CTRL, 32'h1);
    repeat (50) begin
      @(negedge clk);
      check(!busy || boot_rd.busy, "loader port free during a pass");
    end
    wait_idle();
  endtask

  // A clk reset in the middle of a pulse stops the pass. A new pass then
  // steps over what was left.
  task automatic test_reset();
    bit [31:0] value;
    int header_ones;
    load_types(0);
    chip.random_repairs(60);
    header_ones = 3 * $countones(chip.new_record_count());
    pulse_width = 20;
    reg_write(A_PULSE, 32'd20);
    reg_write(A_CTRL, 32'h1);
    wait (pulse_addrs.size() >= header_ones + 3);
    @(posedge fuse_pgm);
    repeat (5) @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    check(!fuse_pgm && !fuse_rd && !busy, "pins idle in reset");
    rst_n = 1'b1;
    @(negedge clk);
    reg_read(A_STATUS, value);
    check(value == '0, $sformatf("FUSE_STATUS 0x%08h after reset", value));
    reg_read(A_PULSE, value);
    check(value == 32'd100, "FUSE_PULSE after reset");
    pulse_width = 6;
    program_pass("pass after a reset", OUT_DONE);
  endtask

  // MAIN
  string name;
  int seed;

  initial begin
    if (!$value$plusargs("test=%s", name)) name = "basic";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    reset_chip();
    load_types(0);
    chip.random_repairs(0);
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    unique case (name)
      "basic": test_basic();
      "random": test_random();
      "empty": test_empty();
      "full": test_full();
      "marker": test_marker();
      "refused": test_refused_bits();
      "link": test_link_lost();
      "commit_lost": test_commit_lost();
      "registers": test_registers();
      "boot_reads": test_boot_reads();
      "reset": test_reset();
      default: check(0, $sformatf("unknown test %s", name));
    endcase

    repeat (10) @(negedge clk);
    if (errors == 0 && checks != 0) begin
      $display("TEST PASSED: %s (%0d checks)", name, checks);
    end else begin
      $display("TEST FAILED: %s (%s)", name, errors == 0 ? "no checks ran" : first_error);
    end
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("TEST FAILED: %s (watchdog after %0d cycles)", name, WATCHDOG_CYCLES);
    $finish;
  end

endmodule
