module tb_fourstate;
  localparam int N_CLUSTERS = 2;
  localparam int N_MEMS = 4;
  localparam int STAGES = 2;  // link pipe stages in each direction
  localparam int CHAIN_MAX = 2112;
  localparam int MARKER_W = 16;
  localparam logic [15:0] MARKER = 16'hC3A5;
  localparam int BOOT_LIMIT = 6000;  // repair-done bound after reset release
  localparam int FUSE_BITS = 4096;
  localparam int DN_CHAIN = 10;
  localparam int LCH_UPDATE = 3;
  localparam int LCH_OPEN_PACED = 6;
  localparam logic [15:0] BOOT_STATUS = 16'h0414;
  localparam logic [15:0] BOOT_CHAIN_ERR = 16'h0418;
  localparam logic [15:0] TYPE_GEOM = 16'h0100;  // entry t at 8t above
  localparam logic [15:0] TYPE_AUX = 16'h0104;
  localparam int N_TYPES = 16;

  // DEFAULT TYPES
  typedef struct packed {
    logic [3:0]  addr_bits;
    logic [7:0]  width;
    logic [2:0]  col_bits;
    logic [1:0]  latency;
    logic [2:0]  spare_rows;
    logic [1:0]  spare_cols;
    logic        col_high;
    logic [1:0]  row_seg_bits;
    logic [10:0] row_key;
    logic [7:0]  weight;
  } mem_type_t;

  // Icarus takes no unpacked array parameter, so the table is a function.
  function automatic mem_type_t default_type(input int kind);
    case (kind)
      0: return '{4'd8, 8'd32, 3'd2, 2'd1, 3'd2, 2'd1, 1'b0, 2'd0, 11'h000, 8'd10};
      1: return '{4'd10, 8'd16, 3'd3, 2'd2, 3'd4, 2'd2, 1'b0, 2'd0, 11'h015, 8'd8};
      2: return '{4'd9, 8'd72, 3'd2, 2'd3, 3'd1, 2'd0, 1'b1, 2'd0, 11'h005, 8'd12};
      default: return '0;
    endcase
  endfunction

  // default TYPE_MAP
  function automatic int type_of(input int cluster, input int mem);
    if (cluster == 1) return 1;
    return mem < 2 ? 0 : 2;
  endfunction

  function automatic int row_bits(input int kind);
    mem_type_t entry;
    entry = default_type(kind);
    return int'(entry.addr_bits) - int'(entry.col_bits);
  endfunction

  function automatic int spare_rows(input int kind);
    mem_type_t entry;
    entry = default_type(kind);
    return int'(entry.spare_rows);
  endfunction

  function automatic int spare_cols(input int kind);
    mem_type_t entry;
    entry = default_type(kind);
    return int'(entry.spare_cols);
  endfunction

  // REGISTER WORDS
  function automatic logic [31:0] geom_word(input mem_type_t entry);
    logic [31:0] word;
    word = '0;
    word[3:0] = entry.addr_bits;
    word[11:4] = entry.width;
    word[14:12] = entry.col_bits;
    word[17:16] = entry.latency;
    word[22:20] = entry.spare_rows;
    word[25:24] = entry.spare_cols;
    word[27:26] = entry.row_seg_bits;
    word[28] = entry.col_high;
    return word;
  endfunction

  function automatic logic [31:0] aux_word(input mem_type_t entry);
    logic [31:0] word;
    word = '0;
    word[10:0] = entry.row_key;
    word[23:16] = entry.weight;
    return word;
  endfunction

  // CHAIN LAYOUT
  function automatic int segment_length(input int kind);
    int length;
    length = spare_rows(kind) * (1 + row_bits(kind)) + spare_cols(kind) * 9;
    return length == 0 ? 1 : length;
  endfunction

  // Slot s is collar N_MEMS-1-s, and slot 0 leads the data stream.
  function automatic int slot_offset(input int cluster, input int mem);
    int offset;
    offset = 0;
    for (int m = N_MEMS - 1; m > mem; m--) offset += segment_length(type_of(cluster, m));
    return offset;
  endfunction

  function automatic int chain_length(input int cluster);
    return slot_offset(cluster, -1);
  endfunction

  function automatic int field_offset(input int cluster, input int mem, input bit column, input int spare);
    int kind;
    kind = type_of(cluster, mem);
    return slot_offset(cluster, mem) + (column ? spare_rows(kind) * (1 + row_bits(kind)) + 9 * spare : spare * (1 + row_bits(kind)));
  endfunction

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic trst_n = 1'b1;
  longint cycle = 0;
  bit out_of_reset = 0;
  int errors = 0;
  always #5 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  task automatic error(input string text);
    errors++;
    if (errors <= 40) $display("ERROR cycle %0d: %s", cycle, text);
  endtask

  // APB
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [15:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;

  task automatic apb_read(input logic [15:0] address, output logic [31:0] data);
    int waits;
    @(posedge clk);
    psel <= 1'b1;
    paddr <= address;
    pwrite <= 1'b0;
    @(posedge clk);
    penable <= 1'b1;
    waits = 0;
    do begin
      @(posedge clk);
      waits++;
    end while (pready !== 1'b1 && waits < 100);
    data = prdata;
    if (pready !== 1'b1) error($sformatf("APB read of 0x%h not answered", address));
    if (pslverr !== 1'b0) error($sformatf("APB read of 0x%h got pslverr %b", address, pslverr));
    psel <= 1'b0;
    penable <= 1'b0;
  endtask

  // TYPE TABLE CHECK
  task automatic check_types(input string when);
    logic [31:0] seen;
    logic [31:0] wanted;
    for (int t = 0; t < N_TYPES; t++) begin
      apb_read(TYPE_GEOM + 16'(8 * t), seen);
      wanted = geom_word(default_type(t));
      if (seen !== wanted) error($sformatf("%s: type %0d TYPE_GEOM 0x%h, expected 0x%h", when, t, seen, wanted));
      apb_read(TYPE_AUX + 16'(8 * t), seen);
      wanted = aux_word(default_type(t));
      if (seen !== wanted) error($sformatf("%s: type %0d TYPE_AUX 0x%h, expected 0x%h", when, t, seen, wanted));
    end
    $display("type table read %s, %0d entries", when, N_TYPES);
  endtask

  // FUSE ARRAY
  logic        fuse[FUSE_BITS];
  logic        fuse_rd;
  logic [ 6:0] fuse_raddr;
  logic [31:0] fuse_rdata = 'x;
  logic        fuse_pgm;
  logic [11:0] fuse_paddr;
  logic [ 6:0] read_word;
  int          countdown = 0;
  int          fuse_reads = 0;

  // A strobe sampled at one edge is answered at the third edge after it, so the word is on
  // fuse_rdata in the fourth cycle after the strobe. It is unknown in every other cycle.
  always @(posedge clk) begin
    if (countdown == 1) begin
      for (int i = 0; i < 32; i++) fuse_rdata[i] <= fuse[32*read_word+i];
    end else begin
      fuse_rdata <= 'x;
    end
    if (countdown > 0) countdown <= countdown - 1;
    if (out_of_reset) begin
      if ($isunknown(fuse_rd) || $isunknown(fuse_pgm)) error($sformatf("fuse_rd %b fuse_pgm %b", fuse_rd, fuse_pgm));
      if (fuse_pgm === 1'b1) error("fuse_pgm pulsed during boot");
      if (fuse_rd === 1'b1) begin
        if (countdown > 1) error("fuse read while one is outstanding");
        if ($isunknown(fuse_raddr)) error("fuse_raddr unknown at a read");
        read_word <= fuse_raddr;
        countdown <= 3;
        fuse_reads++;
      end
    end
  end

  // PASS IMAGE
  // Independent encoder of the pass format: triple count, 24-bit records, CRC-16/CCITT over the
  // header and record bits in address order.
  int          next_free = 0;
  int          passes = 0;
  int          records = 0;
  logic        expected[N_CLUSTERS][CHAIN_MAX];

  int          rec_cluster[16];
  int          rec_mem[16];
  bit          rec_column[16];
  int          rec_spare[16];
  int          rec_value[16];
  int          rec_count = 0;

  task automatic add_record(input int cluster, input int mem, input bit column, input int spare, input int value);
    rec_cluster[rec_count] = cluster;
    rec_mem[rec_count] = mem;
    rec_column[rec_count] = column;
    rec_spare[rec_count] = spare;
    rec_value[rec_count] = value;
    rec_count++;
  endtask

  function automatic longint record_key(input int k);
    return longint'(field_offset(rec_cluster[k], rec_mem[k], rec_column[k], rec_spare[k])) * 64 + rec_cluster[k];
  endfunction

  task automatic put_bits(inout logic [15:0] crc, input logic [31:0] value, input int width, input bit in_crc);
    for (int i = 0; i < width; i++) begin
      fuse[next_free] = value[i];
      next_free++;
      if (in_crc) crc = {crc[14:0], 1'b0} ^ ((crc[15] ^ value[i]) ? 16'h1021 : 16'h0000);
    end
  endtask

  task automatic write_pass();
    logic [15:0] crc;
    logic [23:0] record;
    int order[16];
    int swap;
    int offset;
    int width;

    // records in key order
    for (int k = 0; k < rec_count; k++) order[k] = k;
    for (int i = 1; i < rec_count; i++)
      for (int j = i; j > 0 && record_key(order[j-1]) > record_key(order[j]); j--) begin
        swap = order[j];
        order[j] = order[j-1];
        order[j-1] = swap;
      end

    crc = 16'hFFFF;
    put_bits(crc, {2'b00, 10'(rec_count), 10'(rec_count), 10'(rec_count)}, 32, 1);
    for (int i = 0; i < rec_count; i++) begin
      int k;
      k = order[i];
      record = {11'(rec_value[k]), 2'(rec_spare[k]), rec_column[k], 5'(rec_cluster[k]), 5'(rec_mem[k])};
      put_bits(crc, {8'h00, record}, 24, 1);

      // the later pass wins, so each record overwrites its field
      offset = field_offset(rec_cluster[k], rec_mem[k], rec_column[k], rec_spare[k]);
      width = rec_column[k] ? 8 : row_bits(type_of(rec_cluster[k], rec_mem[k]));
      expected[rec_cluster[k]][offset] = 1'b1;
      for (int b = 0; b < width; b++) expected[rec_cluster[k]][offset+1+b] = (rec_value[k] >> b) & 1;
    end
    put_bits(crc, {16'h0000, crc}, 16, 0);
    passes++;
    records += rec_count;
    rec_count = 0;
  endtask

  task automatic build_image(input string image);
    for (int b = 0; b < FUSE_BITS; b++) fuse[b] = 1'b0;
    for (int c = 0; c < N_CLUSTERS; c++) for (int b = 0; b < CHAIN_MAX; b++) expected[c][b] = 1'b0;
    if (image == "passes") begin
      add_record(0, 3, 0, 0, 'h55);
      add_record(0, 1, 1, 0, 31);
      add_record(0, 1, 0, 1, 'h2A);
      add_record(0, 0, 0, 0, 'h7FF);  // bits above the 6 row bits are dropped
      add_record(1, 3, 0, 2, 'h01);
      add_record(1, 3, 1, 1, 15);
      add_record(1, 0, 0, 3, 'h7F);
      add_record(1, 0, 1, 0, 0);
      add_record(1, 1, 0, 0, 'h40);
      write_pass();
      add_record(1, 3, 0, 2, 'h22);  // overrides the first pass
      add_record(0, 2, 0, 0, 0);
      add_record(1, 2, 1, 0, 9);
      write_pass();
    end else if (image != "blank") begin
      error($sformatf("unknown image %s", image));
    end
  endtask

  // DUT AND LINKS
  logic [N_CLUSTERS-1:0][ 1:0] link_dn_valid;
  logic [N_CLUSTERS-1:0][40:0] link_dn_data;
  logic [N_CLUSTERS-1:0][ 1:0] link_up_valid;
  logic [N_CLUSTERS-1:0][40:0] link_up_data;
  logic                        repair_done;

  tj_top dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .pstrb        (4'hF),
      .pprot        (3'b000),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      .tck          (1'b0),
      .trst_n       (trst_n),
      .tms          (1'b1),
      .tdi          (1'b0),
      .tdo          (),
      .tdo_en       (),
      .fuse_rd      (fuse_rd),
      .fuse_raddr   (fuse_raddr),
      .fuse_rdata   (fuse_rdata),
      .fuse_pgm     (fuse_pgm),
      .fuse_paddr   (fuse_paddr),
      .repair_done  (repair_done),
      .irq          (),
      .link_dn_valid(link_dn_valid),
      .link_dn_data (link_dn_data),
      .link_up_valid(link_up_valid),
      .link_up_data (link_up_data)
  );

  int load_open[N_CLUSTERS];
  int load_length[N_CLUSTERS];
  int load_shifts[N_CLUSTERS];
  int loads_checked[N_CLUSTERS];
  event check_clusters;

  for (genvar c = 0; c < N_CLUSTERS; c++) begin : g_link
    logic [1:0] dn_valid_pipe[STAGES+1];
    logic [40:0] dn_data_pipe[STAGES+1];
    logic [1:0] up_valid_pipe[STAGES+1];
    logic [40:0] up_data_pipe[STAGES+1];
    logic [1:0] cluster_dn_valid;
    logic [40:0] cluster_dn_data;
    logic [1:0] cluster_up_valid;
    logic [40:0] cluster_up_data;
    logic data_bits[CHAIN_MAX];

    // link pipes, plain flops
    assign dn_valid_pipe[0] = link_dn_valid[c];
    assign dn_data_pipe[0] = link_dn_data[c];
    assign up_valid_pipe[0] = cluster_up_valid;
    assign up_data_pipe[0] = cluster_up_data;
    for (genvar s = 0; s < STAGES; s++) begin : g_stage
      always @(posedge clk) begin
        dn_valid_pipe[s+1] <= rst_n ? dn_valid_pipe[s] : 2'b00;
        dn_data_pipe[s+1]  <= dn_data_pipe[s];
        up_valid_pipe[s+1] <= rst_n ? up_valid_pipe[s] : 2'b00;
        up_data_pipe[s+1]  <= up_data_pipe[s];
      end
    end
    assign cluster_dn_valid = dn_valid_pipe[STAGES];
    assign cluster_dn_data = dn_data_pipe[STAGES];
    assign link_up_valid[c] = up_valid_pipe[STAGES];
    assign link_up_data[c] = up_data_pipe[STAGES];

    tb_link_responder #(
        .INDEX(c)
    ) u_cluster (
        .clk     (clk),
        .rst_n   (rst_n),
        .dn_valid(cluster_dn_valid),
        .dn_data (cluster_dn_data),
        .up_valid(cluster_up_valid),
        .up_data (cluster_up_data)
    );

    // MARKER CHECK
    // At the hub's pins every load's first 16 shifts must carry 0xC3A5 LSB first, and every later
    // shift a known data bit.
    always @(posedge clk) begin
      int shift;
      if (out_of_reset) begin
        if ($isunknown(link_dn_valid[c])) error($sformatf("cluster %0d: link_dn_valid is %b", c, link_dn_valid[c]));
        if (link_dn_valid[c][0] === 1'b1 && ($isunknown(link_dn_data[c][39]) || (link_dn_data[c][39] && $isunknown(link_dn_data[c][38:34]))))
          error($sformatf("cluster %0d: beat head %b", c, link_dn_data[c][39:34]));
        if (link_dn_valid[c][0] === 1'b1 && link_dn_data[c][39] === 1'b1 && link_dn_data[c][38:34] == 5'(DN_CHAIN)) begin
          if ($isunknown(link_dn_data[c][14:0])) error($sformatf("cluster %0d: DN_CHAIN payload %b", c, link_dn_data[c][14:0]));
          if (link_dn_data[c][2:0] <= 3'd2 || link_dn_data[c][2:0] == 3'(LCH_OPEN_PACED)) begin
            load_open[c] = 1;
            load_length[c] = int'(link_dn_data[c][14:3]);
            load_shifts[c] = 0;
            if (load_length[c] != chain_length(c))
              error($sformatf("cluster %0d: OPEN with length %0d, chain has %0d bits", c, load_length[c], chain_length(c)));
          end else if (link_dn_data[c][2:0] == 3'(LCH_UPDATE) && load_open[c] != 0) begin
            load_open[c] = 0;
            loads_checked[c]++;
            $display("cluster %0d: UPDATE after %0d shifts at cycle %0d", c, load_shifts[c], cycle);
            if (load_shifts[c] != load_length[c] + MARKER_W)
              error($sformatf("cluster %0d: UPDATE after %0d shifts, expected %0d", c, load_shifts[c], load_length[c] + MARKER_W));
            for (int b = 0; b < load_length[c] && b < CHAIN_MAX; b++)
              if (data_bits[b] !== expected[c][b]) begin
                error($sformatf("cluster %0d: data bit %0d is %b, expected %b", c, b, data_bits[b], expected[c][b]));
                break;
              end
          end else begin
            load_open[c] = 0;
          end
        end
        if (link_dn_valid[c][1] === 1'b1) begin
          shift = load_shifts[c];
          if (load_open[c] == 0) begin
            error($sformatf("cluster %0d: chain shift outside a load", c));
          end else if (shift < MARKER_W) begin
            if (link_dn_data[c][40] !== MARKER[shift])
              error($sformatf("cluster %0d: marker bit %0d is %b, expected %b", c, shift, link_dn_data[c][40], MARKER[shift]));
          end else if ($isunknown(link_dn_data[c][40])) begin
            error($sformatf("cluster %0d: data bit %0d is %b", c, shift - MARKER_W, link_dn_data[c][40]));
          end else if (shift - MARKER_W < CHAIN_MAX) begin
            data_bits[shift-MARKER_W] = link_dn_data[c][40];
          end
          load_shifts[c] = shift + 1;
        end
      end
    end

    // END OF BOOT
    always @(check_clusters) begin
      if (loads_checked[c] == 0) error($sformatf("cluster %0d: no load reached its UPDATE", c));
      errors += u_cluster.errors;
      if (u_cluster.updates_passed != 1 || u_cluster.updates_failed != 0)
        error($sformatf("cluster %0d: %0d updates passed and %0d failed, expected one pass", c,
                        u_cluster.updates_passed, u_cluster.updates_failed));
      if (!u_cluster.released) error($sformatf("cluster %0d: no DN_RELEASE", c));
      for (int b = 0; b < chain_length(c); b++)
        if (u_cluster.loaded[b] !== expected[c][b]) begin
          error($sformatf("cluster %0d: chain bit %0d holds %b after the update, expected %b", c, b,
                          u_cluster.loaded[b], expected[c][b]));
          break;
        end
    end
  end

  // TEST
  initial begin
    string image;
    string test;
    logic [31:0] status;
    logic [31:0] chain_errors;
    longint released_at;

    if (!$value$plusargs("image=%s", image)) image = "blank";
    if (!$value$plusargs("test=%s", test)) test = "boot";
    if (test != "boot" && test != "reset_types") error($sformatf("unknown test %s", test));
    for (int c = 0; c < N_CLUSTERS; c++) begin
      load_open[c] = 0;
      loads_checked[c] = 0;
    end
    build_image(image);
    $display("image %s: %0d passes, %0d records, %0d fuse bits", image, passes, records, next_free);

    // The TAP reset is asynchronous, so it needs an edge of its own.
    #1 trst_n = 1'b0;
    repeat (7) @(posedge clk);

    // Start the reads one edge early, so the first setup phase falls in the first cycle after the
    // release.
    if (test == "reset_types")
      fork
        begin
          check_types("during boot");
          if (repair_done !== 1'b0) error("type reads during boot ended after repair_done");
        end
      join_none
    @(posedge clk);
    rst_n <= 1'b1;
    trst_n <= 1'b1;
    @(posedge clk);
    out_of_reset = 1;

    // boot
    released_at = -1;
    for (int t = 0; t < BOOT_LIMIT + 200 && released_at < 0; t++) begin
      @(posedge clk);
      if ($isunknown(repair_done)) error($sformatf("repair_done is %b", repair_done));
      if (repair_done === 1'b1) released_at = t + 1;
    end
    if (released_at < 0) error("repair_done did not rise");
    else if (released_at > BOOT_LIMIT) error($sformatf("repair_done after %0d cycles", released_at));
    $display("repair_done %0d cycles after reset release, %0d fuse reads", released_at, fuse_reads);
    repeat (20) @(posedge clk);
    wait fork;
    if (test == "reset_types") check_types("after boot");

    // registers
    apb_read(BOOT_STATUS, status);
    apb_read(BOOT_CHAIN_ERR, chain_errors);
    $display("BOOT_STATUS 0x%h BOOT_CHAIN_ERR 0x%h", status, chain_errors);
    if (status[1:0] !== 2'b10) error($sformatf("BOOT_STATUS busy/done %b, expected 10", status[1:0]));
    if (status[3:2] !== 2'b00) error($sformatf("BOOT_STATUS crc/chain error %b", status[3:2]));
    if (status[6:4] !== 3'(passes)) error($sformatf("BOOT_STATUS passes found %0d, expected %0d", status[6:4], passes));
    if (status[10:8] !== 3'd0) error($sformatf("BOOT_STATUS bad passes %0d", status[10:8]));
    if (status[31:16] !== 16'(records)) error($sformatf("BOOT_STATUS records %0d, expected %0d", status[31:16], records));
    if (chain_errors !== 32'h0) error($sformatf("BOOT_CHAIN_ERR 0x%h", chain_errors));

    // cluster side
    -> check_clusters;
    #1;

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end
endmodule
