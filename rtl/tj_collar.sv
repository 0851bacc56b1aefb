// Test collar of one memory: test mux, compare pipeline and repair registers.
module tj_collar
  import tj_pkg::*;
#(
    parameter int ADDR_BITS    = 10,
    parameter int WIDTH        = 32,
    parameter int LATENCY      = 1,
    parameter int SPARE_ROWS   = 4,
    parameter int SPARE_COLS   = 2,
    parameter int COL_BITS     = 2,
    parameter int ROW_SEG_BITS = 0
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic [     MEM_IDX_W-1:0]            mem_index_i,    // position strap, tied off
    // cluster bus
    input  logic [         CMD_W-1:0]            cmd_i,
    output logic [        RESP_W-1:0]            resp_o,
    // repair chain
    input  logic                                 chain_en_i,
    input  logic                                 chain_si_i,
    output logic                                 chain_so_o,
    input  logic                                 repair_done_i,
    // functional side
    input  logic                                 func_ce_i,
    input  logic                                 func_we_i,
    input  logic [     ADDR_BITS-1:0]            func_addr_i,
    input  logic [         WIDTH-1:0]            func_wdata_i,
    output logic [         WIDTH-1:0]            func_rdata_o,
    output logic                                 func_busy_o,
    // memory port
    output logic                                 mem_ce_o,
    output logic                                 mem_we_o,
    output logic [     ADDR_BITS-1:0]            mem_addr_o,
    output logic [         WIDTH-1:0]            mem_wdata_o,
    input  logic [         WIDTH-1:0]            mem_rdata_i,
    // repair port
    output logic [MAX_SPARE_ROWS-1:0]            mem_rr_en_o,
    output logic [MAX_SPARE_ROWS-1:0][ROW_W-1:0] mem_rr_addr_o,
    output logic [MAX_SPARE_COLS-1:0]            mem_rc_en_o,
    output logic [MAX_SPARE_COLS-1:0][BIT_W-1:0] mem_rc_bit_o
);

  localparam int ROW_BITS = ADDR_BITS - COL_BITS;
  localparam int LINE_BITS = ROW_BITS + ROW_SEG_BITS;
  localparam int ROW_ENTRY_W = 1 + LINE_BITS;
  localparam int COL_BASE = SPARE_ROWS * ROW_ENTRY_W;
  localparam int SEG_LEN = COL_BASE + SPARE_COLS * COL_ENTRY_W;
  localparam int SHADOW_W = SEG_LEN > 0 ? SEG_LEN : 1;
  localparam logic [WIDTH-1:0] COL_MAP_MASK = WIDTH'((1 << SPARE_COLS) - 1);

  // PARAMETER CHECKS
  if (ADDR_BITS < MIN_ADDR_BITS || ADDR_BITS > MAX_ADDR_BITS) begin : g_bad_addr_bits
    $error("tj_collar: ADDR_BITS %0d out of range", ADDR_BITS);
  end
  if (WIDTH < MIN_WIDTH || WIDTH > DATA_W) begin : g_bad_width
    $error("tj_collar: WIDTH %0d out of range", WIDTH);
  end
  if (LATENCY < 1 || LATENCY > MAX_LATENCY) begin : g_bad_latency
    $error("tj_collar: LATENCY %0d out of range", LATENCY);
  end
  if (SPARE_ROWS < 0 || SPARE_ROWS > MAX_SPARE_ROWS || SPARE_COLS < 0 || SPARE_COLS > MAX_SPARE_COLS)
  begin : g_bad_spares
    $error("tj_collar: spare counts %0d, %0d out of range", SPARE_ROWS, SPARE_COLS);
  end
  if (COL_BITS < 2 || COL_BITS > COLSEL_W || ROW_BITS < 4 || ROW_BITS > ROW_W) begin : g_bad_col_bits
    $error("tj_collar: COL_BITS %0d does not fit ADDR_BITS %0d", COL_BITS, ADDR_BITS);
  end
  if (ROW_SEG_BITS < 0 || ROW_SEG_BITS > MAX_ROW_SEG_BITS || (ROW_SEG_BITS > 0 && ROW_SEG_BITS > COL_BITS - 2)
      || LINE_BITS > ROW_W) begin : g_bad_row_seg_bits
    $error("tj_collar: ROW_SEG_BITS %0d does not fit COL_BITS %0d", ROW_SEG_BITS, COL_BITS);
  end
  if ((SPARE_ROWS & ((1 << ROW_SEG_BITS) - 1)) != 0) begin : g_bad_row_segments
    $error("tj_collar: SPARE_ROWS %0d is not a multiple of %0d row segments", SPARE_ROWS, 1 << ROW_SEG_BITS);
  end

  cmd_t  cmd;
  resp_t resp_q;

  // Port addresses keep ADDR_BITS bits and row repairs keep the line, so the
  // upper bits of op_addr and mg_addr are dropped.
  assign cmd = cmd_t'(cmd_i);
  assign resp_o = resp_q;

  // LANE AND MANAGEMENT MATCH
  logic [LANES-1:0] lane_valid;
  logic [LANES-1:0][MEM_IDX_W-1:0] lane_mem;
  logic lane_hit;
  logic mg_hit;
  rmode_e mode_next;

  assign lane_valid = cmd.lane_valid;
  assign lane_mem   = cmd.lane_mem;

  always_comb begin
    lane_hit = 1'b0;
    for (int k = 0; k < LANES; k++) begin
      lane_hit |= lane_valid[k] && lane_mem[k] == mem_index_i;
    end
  end

  always_comb begin
    if (lane_hit) begin
      mode_next = cmd.rmode;
    end else begin
      mode_next = RMODE_ACTIVE;
    end
  end

  assign mg_hit = cmd.mg_all || cmd.mg_mem == mem_index_i;

  // COMMAND INPUT REGISTER
  logic busy_q;
  logic test_ce_q;
  logic test_we_q;
  logic compare_q;
  logic [ADDR_BITS-1:0] test_addr_q;
  logic [TILE_W-1:0] test_tile_q;
  logic mode_row_map_q;
  logic mode_col_map_q;
  logic mode_committed_q;
  logic mode_active_q;
  mg_op_e mg_op_q;
  logic mg_col_q;
  logic [1:0] mg_spare_q;
  logic mg_en_q;
  logic [ROW_W-1:0] mg_addr_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q <= 1'b1;
      test_ce_q <= 1'b0;
      test_we_q <= 1'b0;
      compare_q <= 1'b0;
      test_addr_q <= '0;
      test_tile_q <= '0;
      mode_row_map_q <= 1'b0;
      mode_col_map_q <= 1'b0;
      mode_committed_q <= 1'b0;
      mode_active_q <= 1'b1;
      mg_op_q <= MG_NONE;
    end else begin
      busy_q <= !repair_done_i || lane_hit;
      test_ce_q <= cmd.op_valid && lane_hit;
      test_we_q <= cmd.op_write;
      compare_q <= cmd.op_valid && lane_hit && !cmd.op_write && cmd.op_compare;
      if (cmd.op_valid && lane_hit) begin
        test_addr_q <= cmd.op_addr[ADDR_BITS-1:0];
        test_tile_q <= cmd.op_tile;
      end
      mode_row_map_q <= mode_next == RMODE_ROW_MAP;
      mode_col_map_q <= mode_next == RMODE_COL_MAP;
      mode_committed_q <= mode_next == RMODE_COMMITTED;
      mode_active_q <= mode_next == RMODE_ACTIVE;
      if (mg_hit) begin
        mg_op_q <= cmd.mg_op;
      end else begin
        mg_op_q <= MG_NONE;
      end
    end
  end

  // write fields
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mg_col_q <= 1'b0;
      mg_spare_q <= '0;
      mg_en_q <= 1'b0;
      mg_addr_q <= '0;
    end else if (mg_hit && cmd.mg_op == MG_WRITE) begin
      mg_col_q <= cmd.mg_col;
      mg_spare_q <= cmd.mg_spare;
      mg_en_q <= cmd.mg_en;
      mg_addr_q <= cmd.mg_addr;
    end
  end

  // MEMORY PORT MUX
  // The port is forced idle during reset, because busy_q only takes its reset
  // value at the first clock edge of the reset.
  logic [WIDTH-1:0] test_word;

  always_comb begin
    for (int b = 0; b < WIDTH; b++) begin
      test_word[b] = test_tile_q[b%TILE_W];
    end
  end

  assign func_busy_o = busy_q || !rst_n;
  assign mem_ce_o = rst_n && (busy_q ? test_ce_q : func_ce_i);
  assign mem_we_o = busy_q ? test_we_q : func_we_i;
  assign mem_addr_o = busy_q ? test_addr_q : func_addr_i;
  assign mem_wdata_o = busy_q ? test_word : func_wdata_i;
  assign func_rdata_o = mem_rdata_i;

  // MANAGEMENT DECODE
  logic mg_read;
  logic mg_write;
  logic mg_capture_all;
  logic mg_capture_new;
  logic mg_update;
  logic mg_commit;
  logic mg_clear_new;
  logic mg_clear_shadow;

  assign mg_read = mg_op_q == MG_READ;
  assign mg_write = mg_op_q == MG_WRITE;
  assign mg_capture_all = mg_op_q == MG_CAPTURE_ALL;
  assign mg_capture_new = mg_op_q == MG_CAPTURE_NEW;
  assign mg_update = mg_op_q == MG_UPDATE;
  assign mg_commit = mg_op_q == MG_COMMIT;
  assign mg_clear_new = mg_op_q == MG_CLEAR_NEW;
  assign mg_clear_shadow = mg_op_q == MG_CLEAR_SHADOW;

  // ACTIVE REGISTER AND COMMITTED FLAGS
  logic [MAX_SPARE_ROWS-1:0] row_en;
  logic [MAX_SPARE_ROWS-1:0][LINE_BITS-1:0] row_line;
  logic [MAX_SPARE_ROWS-1:0] row_committed;
  logic [MAX_SPARE_COLS-1:0] col_en;
  logic [MAX_SPARE_COLS-1:0][BIT_W-1:0] col_bit;
  logic [MAX_SPARE_COLS-1:0] col_committed;
  logic [SHADOW_W-1:0] shadow_q;

  for (genvar i = 0; i < MAX_SPARE_ROWS; i++) begin : g_row
    if (i < SPARE_ROWS) begin : g_used
      localparam int BASE = i * ROW_ENTRY_W;
      localparam logic [1:0] SPARE_ID = 2'(i);

      logic en_q;
      logic [LINE_BITS-1:0] line_q;
      logic committed_q;
      logic write_hit;

      assign write_hit = mg_write && !mg_col_q && mg_spare_q == SPARE_ID;

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          en_q <= 1'b0;
          line_q <= '0;
          committed_q <= 1'b0;
        end else if (write_hit) begin
          en_q <= mg_en_q;
          line_q <= mg_addr_q[LINE_BITS-1:0];
          committed_q <= 1'b0;
        end else if (mg_update) begin
          en_q <= shadow_q[BASE];
          line_q <= shadow_q[BASE+1+:LINE_BITS];
          committed_q <= shadow_q[BASE];
        end else if (mg_commit) begin
          committed_q <= committed_q || en_q;
        end else if (mg_clear_new && !committed_q) begin
          en_q   <= 1'b0;
          line_q <= '0;
        end
      end

      assign row_en[i] = en_q;
      assign row_line[i] = line_q;
      assign row_committed[i] = committed_q;
    end else begin : g_unused
      assign row_en[i] = 1'b0;
      assign row_line[i] = '0;
      assign row_committed[i] = 1'b0;
    end
  end

  for (genvar j = 0; j < MAX_SPARE_COLS; j++) begin : g_col
    if (j < SPARE_COLS) begin : g_used
      localparam int BASE = COL_BASE + j * COL_ENTRY_W;
      localparam logic [1:0] SPARE_ID = 2'(j);

      logic en_q;
      logic [BIT_W-1:0] bit_q;
      logic committed_q;
      logic write_hit;

      assign write_hit = mg_write && mg_col_q && mg_spare_q == SPARE_ID;

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          en_q <= 1'b0;
          bit_q <= '0;
          committed_q <= 1'b0;
        end else if (write_hit) begin
          en_q <= mg_en_q;
          bit_q <= mg_addr_q[BIT_W-1:0];
          committed_q <= 1'b0;
        end else if (mg_update) begin
          en_q <= shadow_q[BASE];
          bit_q <= shadow_q[BASE+1+:BIT_W];
          committed_q <= shadow_q[BASE];
        end else if (mg_commit) begin
          committed_q <= committed_q || en_q;
        end else if (mg_clear_new && !committed_q) begin
          en_q  <= 1'b0;
          bit_q <= '0;
        end
      end

      assign col_en[j] = en_q;
      assign col_bit[j] = bit_q;
      assign col_committed[j] = committed_q;
    end else begin : g_unused
      assign col_en[j] = 1'b0;
      assign col_bit[j] = '0;
      assign col_committed[j] = 1'b0;
    end
  end

  // SHADOW REGISTER
  if (SEG_LEN > 0) begin : g_shadow
    // The capture is built one row entry and one column entry wider than the segment, so the
    // entry selects of a side with no spares stay in range, since slang checks them even in a
    // loop that never runs.
    localparam int PAD_W = SEG_LEN + ROW_ENTRY_W + COL_ENTRY_W;
    /* verilator lint_off UNUSEDSIGNAL */
    logic [PAD_W-1:0] capture_pad;  // bits above the segment stay zero
    /* verilator lint_on UNUSEDSIGNAL */
    logic [SEG_LEN-1:0] capture_seg;

    always_comb begin
      capture_pad = '0;
      for (int i = 0; i < SPARE_ROWS; i++) begin
        if (!(mg_capture_new && row_committed[i])) begin
          capture_pad[i*ROW_ENTRY_W] = row_en[i];
          capture_pad[i*ROW_ENTRY_W+1+:LINE_BITS] = row_line[i];
        end
      end
      for (int j = 0; j < SPARE_COLS; j++) begin
        if (!(mg_capture_new && col_committed[j])) begin
          capture_pad[COL_BASE+j*COL_ENTRY_W] = col_en[j];
          capture_pad[COL_BASE+j*COL_ENTRY_W+1+:BIT_W] = col_bit[j];
        end
      end
    end

    assign capture_seg = capture_pad[SEG_LEN-1:0];

    // A capture or clear wins over a shift in the same cycle.
    always_ff @(posedge clk) begin
      if (!rst_n || mg_clear_shadow) begin
        shadow_q <= '0;
      end else if (mg_capture_all || mg_capture_new) begin
        shadow_q <= capture_seg;
      end else if (chain_en_i) begin
        shadow_q <= {chain_si_i, shadow_q[SEG_LEN-1:1]};
      end
    end

    assign chain_so_o = shadow_q[0];
  end else begin : g_pad
    // A memory without spares keeps one pad flop in the chain, so no path
    // runs through a row of such collars. It holds no repair and captures 0.
    always_ff @(posedge clk) begin
      if (!rst_n || mg_clear_shadow || mg_capture_all || mg_capture_new) begin
        shadow_q <= '0;
      end else if (chain_en_i) begin
        shadow_q <= chain_si_i;
      end
    end

    assign chain_so_o = shadow_q[0];
  end

  // REPAIR PORT
  // In the spare-row map element i takes line i, which puts every slot of a
  // physical spare row on its own segment of the port row with that number.
  logic [MAX_SPARE_ROWS-1:0][ROW_W-1:0] row_line_wide;

  for (genvar i = 0; i < MAX_SPARE_ROWS; i++) begin : g_row_wide
    always_comb begin
      row_line_wide[i] = '0;
      row_line_wide[i][LINE_BITS-1:0] = row_line[i];
    end
  end

  for (genvar i = 0; i < MAX_SPARE_ROWS; i++) begin : g_row_port
    if (i < SPARE_ROWS) begin : g_used
      assign mem_rr_en_o[i] = mode_row_map_q || (row_en[i] && (mode_active_q || (mode_committed_q && row_committed[i])));
      assign mem_rr_addr_o[i] = mode_row_map_q ? ROW_W'(i) : row_line_wide[i];
    end else begin : g_unused
      assign mem_rr_en_o[i]   = 1'b0;
      assign mem_rr_addr_o[i] = '0;
    end
  end

  for (genvar j = 0; j < MAX_SPARE_COLS; j++) begin : g_col_port
    if (j < SPARE_COLS) begin : g_used
      assign mem_rc_en_o[j] = mode_col_map_q || (col_en[j] && (mode_active_q || (mode_committed_q && col_committed[j])));
      assign mem_rc_bit_o[j] = mode_col_map_q ? BIT_W'(j) : col_bit[j];
    end else begin : g_unused
      assign mem_rc_en_o[j]  = 1'b0;
      assign mem_rc_bit_o[j] = '0;
    end
  end

  // COMPARE PIPELINE
  // Stage k holds a compared read k+1 cycles after it was on the memory port,
  // so the last stage lines up with its read data.
  logic [LATENCY-1:0] pipe_compare_q;
  logic [LATENCY-1:0] pipe_col_map_q;
  logic [LATENCY-1:0][TILE_W-1:0] pipe_tile_q;
  logic [LATENCY-1:0][ADDR_BITS-1:0] pipe_addr_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pipe_compare_q <= '0;
      pipe_col_map_q <= '0;
    end else begin
      pipe_compare_q[0] <= compare_q;
      pipe_col_map_q[0] <= mode_col_map_q;
      for (int k = 1; k < LATENCY; k++) begin
        pipe_compare_q[k] <= pipe_compare_q[k-1];
        pipe_col_map_q[k] <= pipe_col_map_q[k-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (compare_q) begin
      pipe_tile_q[0] <= test_tile_q;
      pipe_addr_q[0] <= test_addr_q;
    end
    for (int k = 1; k < LATENCY; k++) begin
      if (pipe_compare_q[k-1]) begin
        pipe_tile_q[k] <= pipe_tile_q[k-1];
        pipe_addr_q[k] <= pipe_addr_q[k-1];
      end
    end
  end

  // COMPARATOR
  logic last_compare;
  logic [WIDTH-1:0] expected_word;
  logic [WIDTH-1:0] compare_mask;
  logic [WIDTH-1:0] fail_vec;
  logic fail;

  assign last_compare = pipe_compare_q[LATENCY-1];

  always_comb begin
    for (int b = 0; b < WIDTH; b++) begin
      expected_word[b] = pipe_tile_q[LATENCY-1][b%TILE_W];
    end
  end

  assign compare_mask = pipe_col_map_q[LATENCY-1] ? COL_MAP_MASK : '1;
  assign fail_vec = (mem_rdata_i ^ expected_word) & compare_mask;
  assign fail = last_compare && |fail_vec;

  // RESPONSE REGISTER
  repair_state_t state_view;
  logic [DATA_W-1:0] fail_word;
  logic [ADDR_W-1:0] fail_addr;

  always_comb begin
    state_view = '0;
    state_view.row_addr = row_line_wide;
    state_view.row_en = row_en;
    state_view.row_committed = row_committed;
    state_view.col_bit = col_bit;
    state_view.col_en = col_en;
    state_view.col_committed = col_committed;
  end

  always_comb begin
    fail_word = '0;
    fail_word[WIDTH-1:0] = fail_vec;
    fail_addr = '0;
    fail_addr[ADDR_BITS-1:0] = pipe_addr_q[LATENCY-1];
  end

  // A compared read wins over a state read in the same cycle. The cluster
  // never lets the two meet.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      resp_q <= '0;
    end else begin
      resp_q.fail  <= fail;
      resp_q.state <= mg_read && !last_compare;
      resp_q.addr  <= fail ? fail_addr : '0;
      if (last_compare) begin
        resp_q.vec <= fail_word;
      end else if (mg_read) begin
        resp_q.vec <= DATA_W'(state_view);
      end else begin
        resp_q.vec <= '0;
      end
    end
  end

  // UNUSED IN SOME GEOMETRIES
  // verilator lint_off UNUSEDSIGNAL
  // Without spare rows or columns part of the mode and write decode has no
  // load, and mg_addr_q is wider than the line of small memories.
  logic unused_geometry;
  // verilator lint_on UNUSEDSIGNAL

  assign unused_geometry = ^{
    mode_row_map_q,
    mode_committed_q,
    mode_active_q,
    mg_col_q,
    mg_spare_q,
    mg_en_q,
    mg_addr_q,
    mg_write,
    mg_capture_all,
    mg_capture_new,
    mg_update,
    mg_commit,
    mg_clear_new,
    shadow_q,
    chain_en_i
  };

endmodule
