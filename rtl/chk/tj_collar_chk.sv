// Bound assertions of the memory collar.
module tj_collar_chk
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
    input logic                                 clk,
    input logic                                 rst_n,
    input logic [     MEM_IDX_W-1:0]            mem_index_i,
    input logic [         CMD_W-1:0]            cmd_i,
    input logic [        RESP_W-1:0]            resp_o,
    input logic                                 chain_en_i,
    input logic                                 repair_done_i,
    input logic                                 func_ce_i,
    input logic                                 func_we_i,
    input logic [     ADDR_BITS-1:0]            func_addr_i,
    input logic [         WIDTH-1:0]            func_wdata_i,
    input logic                                 func_busy_o,
    input logic                                 mem_ce_o,
    input logic                                 mem_we_o,
    input logic [     ADDR_BITS-1:0]            mem_addr_o,
    input logic [         WIDTH-1:0]            mem_wdata_o,
    input logic [         WIDTH-1:0]            mem_rdata_i,
    input logic [MAX_SPARE_ROWS-1:0]            mem_rr_en_o,
    input logic [MAX_SPARE_ROWS-1:0][ROW_W-1:0] mem_rr_addr_o,
    input logic [MAX_SPARE_COLS-1:0]            mem_rc_en_o,
    input logic [MAX_SPARE_COLS-1:0][BIT_W-1:0] mem_rc_bit_o,
    // internal state
    input logic [MAX_SPARE_ROWS-1:0]            row_en,
    input logic [MAX_SPARE_ROWS-1:0]            row_committed,
    input logic [MAX_SPARE_COLS-1:0]            col_en,
    input logic [MAX_SPARE_COLS-1:0]            col_committed,
    input logic                                 mg_read,
    input logic                                 mg_write,
    input logic                                 mg_capture_all,
    input logic                                 mg_capture_new,
    input logic                                 mg_update,
    input logic                                 mg_commit,
    input logic                                 mg_clear_new,
    input logic                                 mg_clear_shadow
);

  localparam int RESP_LAT = RESP_FIXED + LATENCY;
  localparam int HISTORY = RESP_FIXED + MAX_LATENCY;
  localparam logic [MAX_SPARE_ROWS-1:0] ROWS_PRESENT = MAX_SPARE_ROWS'((1 << SPARE_ROWS) - 1);
  localparam logic [MAX_SPARE_COLS-1:0] COLS_PRESENT = MAX_SPARE_COLS'((1 << SPARE_COLS) - 1);
  localparam int LINE_BITS = ADDR_BITS - COL_BITS + ROW_SEG_BITS;

  cmd_t  cmd;
  resp_t resp;

  assign cmd  = cmd_t'(cmd_i);
  assign resp = resp_t'(resp_o);

  // COMMAND CLASSES
  logic lane_hit;
  logic test_op;
  logic compare_op;
  logic state_read;

  always_comb begin
    lane_hit = 1'b0;
    for (int k = 0; k < LANES; k++) begin
      lane_hit |= cmd.lane_valid[k] && cmd.lane_mem[k] == mem_index_i;
    end
  end

  assign test_op = cmd.op_valid && lane_hit;
  assign compare_op = test_op && !cmd.op_write && cmd.op_compare;
  assign state_read = cmd.mg_op == MG_READ && (cmd.mg_all || cmd.mg_mem == mem_index_i);

  // HISTORY
  // Properties that look back over the history only fire once the whole
  // window is past the reset.
  int run_cycles;
  logic [HISTORY:1] test_hist;
  logic [HISTORY:1] write_hist;
  logic [HISTORY:1] compare_hist;
  logic [HISTORY:1] state_hist;
  logic [HISTORY:1] lane_hit_hist;
  logic [HISTORY:1] repair_done_hist;
  logic [HISTORY:1][ADDR_BITS-1:0] addr_hist;
  logic [HISTORY:1][TILE_W-1:0] tile_hist;
  rmode_e [HISTORY:1] rmode_hist;
  logic [WIDTH-1:0] rdata_q;
  logic set_committed_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run_cycles <= 0;
    end else if (run_cycles < HISTORY) begin
      run_cycles <= run_cycles + 1;
    end
  end

  always_ff @(posedge clk) begin
    test_hist[1] <= test_op;
    write_hist[1] <= cmd.op_write;
    compare_hist[1] <= compare_op;
    state_hist[1] <= state_read;
    lane_hit_hist[1] <= lane_hit;
    repair_done_hist[1] <= repair_done_i;
    addr_hist[1] <= cmd.op_addr[ADDR_BITS-1:0];
    tile_hist[1] <= cmd.op_tile;
    rmode_hist[1] <= cmd.rmode;
    for (int n = 2; n <= HISTORY; n++) begin
      test_hist[n] <= test_hist[n-1];
      write_hist[n] <= write_hist[n-1];
      compare_hist[n] <= compare_hist[n-1];
      state_hist[n] <= state_hist[n-1];
      lane_hit_hist[n] <= lane_hit_hist[n-1];
      repair_done_hist[n] <= repair_done_hist[n-1];
      addr_hist[n] <= addr_hist[n-1];
      tile_hist[n] <= tile_hist[n-1];
      rmode_hist[n] <= rmode_hist[n-1];
    end
    rdata_q <= mem_rdata_i;
    set_committed_q <= mg_update || mg_commit;
  end

  // EXPECTED RESPONSE
  function automatic logic [WIDTH-1:0] tile_word(logic [TILE_W-1:0] tile);
    for (int b = 0; b < WIDTH; b++) begin
      tile_word[b] = tile[b%TILE_W];
    end
  endfunction

  function automatic logic [DATA_W-1:0] expected_vec(logic [WIDTH-1:0] rdata, logic [TILE_W-1:0] tile, rmode_e rmode);
    logic [WIDTH-1:0] diff;
    diff = rdata ^ tile_word(tile);
    if (rmode == RMODE_COL_MAP) begin
      for (int b = SPARE_COLS; b < WIDTH; b++) begin
        diff[b] = 1'b0;
      end
    end
    expected_vec = '0;
    expected_vec[WIDTH-1:0] = diff;
  endfunction

  logic [DATA_W-1:0] compare_vec;
  logic [ADDR_W-1:0] compare_addr;
  logic compare_due;

  always_comb begin
    compare_vec = expected_vec(rdata_q, tile_hist[RESP_LAT], rmode_hist[RESP_LAT]);
    compare_addr = '0;
    compare_addr[ADDR_BITS-1:0] = addr_hist[RESP_LAT];
  end

  assign compare_due = compare_hist[RESP_LAT];

  // RESPONSE TIMING AND CONTENT
  resp_fail_at_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
    run_cycles >= RESP_LAT |-> resp.fail == (compare_due && compare_vec != '0))
  else $error("tj_collar_chk: fail response not exactly %0d cycles after a failing compared read", RESP_LAT);

  resp_fail_content :
  assert property (@(posedge clk) disable iff (!rst_n)
    run_cycles >= RESP_LAT && resp.fail |->
      resp.vec == compare_vec && resp.addr == compare_addr)
  else $error("tj_collar_chk: failing word or address differs from the compared read");

  resp_state_at_latency :
  assert property (@(posedge clk) disable iff (!rst_n) run_cycles >= STATE_LAT && resp.state |-> state_hist[STATE_LAT])
  else $error("tj_collar_chk: state response without a read-state command");

  resp_state_returned :
  assert property (@(posedge clk) disable iff (!rst_n)
    run_cycles >= STATE_LAT && state_hist[STATE_LAT] && !compare_due |-> resp.state)
  else $error("tj_collar_chk: read-state command without its response");

  resp_kinds_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(resp.fail && resp.state))
  else $error("tj_collar_chk: fail and state response in one cycle");

  resp_idle_zero :
  assert property (@(posedge clk) disable iff (!rst_n) !resp.fail && !resp.state |-> resp == '0)
  else $error("tj_collar_chk: idle response not zero");

  resp_state_padding :
  assert property (@(posedge clk) disable iff (!rst_n) resp.state |-> resp.vec[DATA_W-1:REPAIR_STATE_W] == '0)
  else $error("tj_collar_chk: state response with bits above the repair state");

  // The cluster keeps state reads apart from responses of compared reads.
  no_response_collision :
  assert property (@(posedge clk) disable iff (!rst_n)
    run_cycles >= RESP_LAT |-> !(state_hist[STATE_LAT] && compare_due))
  else $error("tj_collar_chk: read-state response meets a compare response");

  // MEMORY PORT AND BUSY
  port_idle_in_reset :
  assert property (@(posedge clk) !rst_n |-> !mem_ce_o && func_busy_o)
  else $error("tj_collar_chk: memory port active or not busy during reset");

  busy_until_repair_done :
  assert property (@(posedge clk) disable iff (!rst_n)
    run_cycles >= 1 && (!repair_done_hist[1] || lane_hit_hist[1]) |-> func_busy_o)
  else $error("tj_collar_chk: functional side not busy before repair done or in a group");

  no_func_access_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n) run_cycles >= 1 && func_busy_o |-> mem_ce_o == test_hist[1])
  else $error("tj_collar_chk: memory access while busy that is not a test operation");

  test_op_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
    run_cycles >= 1 && func_busy_o && mem_ce_o |->
      mem_we_o == write_hist[1] && mem_addr_o == addr_hist[1] && (!mem_we_o || mem_wdata_o == tile_word(
      tile_hist[1]
  )))
  else $error("tj_collar_chk: test operation altered on its way to the memory port");

  func_pass_through :
  assert property (@(posedge clk) disable iff (!rst_n)
    !func_busy_o |-> mem_ce_o == func_ce_i
      && (!func_ce_i || (mem_we_o == func_we_i && mem_addr_o == func_addr_i && mem_wdata_o == func_wdata_i)))
  else $error("tj_collar_chk: functional request not passed through");

  // REPAIR STATE INVARIANTS
  unused_spares_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    (row_en & ~ROWS_PRESENT) == '0 && (row_committed & ~ROWS_PRESENT) == '0 && (mem_rr_en_o & ~ROWS_PRESENT) == '0
    && (col_en & ~COLS_PRESENT) == '0 && (col_committed & ~COLS_PRESENT) == '0
    && (mem_rc_en_o & ~COLS_PRESENT) == '0)
  else $error("tj_collar_chk: spare beyond the geometry is enabled");

  committed_implies_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) (row_committed & ~row_en) == '0 && (col_committed & ~col_en) == '0)
  else $error("tj_collar_chk: committed spare not enabled");

  committed_after_update :
  assert property (@(posedge clk) disable iff (!rst_n) run_cycles >= 1 && set_committed_q |-> row_committed == row_en && col_committed == col_en)
  else $error("tj_collar_chk: committed flags differ from enables after update or commit");

  // REPAIR PORT MODES
  rmode_e mode;
  logic [MAX_SPARE_ROWS-1:0][ROW_W-1:0] row_map_addr;
  logic [MAX_SPARE_COLS-1:0][BIT_W-1:0] col_map_bit;

  assign mode = lane_hit_hist[1] ? rmode_hist[1] : RMODE_ACTIVE;

  always_comb begin
    row_map_addr = '0;
    col_map_bit  = '0;
    for (int i = 0; i < SPARE_ROWS; i++) begin
      row_map_addr[i] = ROW_W'(unsigned'(i));
    end
    for (int j = 0; j < SPARE_COLS; j++) begin
      col_map_bit[j] = BIT_W'(unsigned'(j));
    end
  end

  repair_port_mode :
  assert property (@(posedge clk) disable iff (!rst_n)
    run_cycles >= 1 |->
      (mode == RMODE_ROW_MAP && mem_rr_en_o == ROWS_PRESENT && mem_rc_en_o == '0)
      || (mode == RMODE_COL_MAP && mem_rr_en_o == '0 && mem_rc_en_o == COLS_PRESENT)
      || (mode == RMODE_COMMITTED && mem_rr_en_o == (row_en & row_committed) && mem_rc_en_o == (col_en & col_committed))
      || (mode == RMODE_ACTIVE && mem_rr_en_o == row_en && mem_rc_en_o == col_en)
      || (mode != RMODE_ROW_MAP && mode != RMODE_COL_MAP && mode != RMODE_COMMITTED && mode != RMODE_ACTIVE
          && mem_rr_en_o == '0 && mem_rc_en_o == '0))
  else $error("tj_collar_chk: repair port enables do not follow mode %0d", mode);

  repair_port_map_address :
  assert property (@(posedge clk) disable iff (!rst_n)
    run_cycles >= 1 && mode == RMODE_ROW_MAP |->
      mem_rr_addr_o == row_map_addr)
  else $error("tj_collar_chk: spare-row map addresses wrong");

  // LINE WIDTH
  localparam logic [ROW_W-1:0] LINE_MASK = ROW_W'((1 << LINE_BITS) - 1);

  function automatic logic lines_fit(logic [MAX_SPARE_ROWS-1:0][ROW_W-1:0] lines);
    logic fit;
    fit = 1'b1;
    for (int i = 0; i < MAX_SPARE_ROWS; i++) begin
      fit &= (lines[i] & ~LINE_MASK) == '0;
    end
    return fit;
  endfunction

  function automatic logic state_lines_fit(repair_state_t view);
    return lines_fit(view.row_addr);
  endfunction

  repair_port_line_width :
  assert property (@(posedge clk) disable iff (!rst_n) lines_fit(mem_rr_addr_o))
  else $error("tj_collar_chk: repair port line with bits above the line width");

  state_line_width :
  assert property (@(posedge clk) disable iff (!rst_n) resp.state |-> state_lines_fit(resp.vec[REPAIR_STATE_W-1:0]))
  else $error("tj_collar_chk: state response line with bits above the line width");

  repair_port_map_bit :
  assert property (@(posedge clk) disable iff (!rst_n)
    run_cycles >= 1 && mode == RMODE_COL_MAP |->
      mem_rc_bit_o == col_map_bit)
  else $error("tj_collar_chk: spare-column map bits wrong");

  // POSITION STRAP
  index_stable :
  assert property (@(posedge clk) disable iff (!rst_n) run_cycles >= 1 |-> $stable(mem_index_i))
  else $error("tj_collar_chk: mem_index_i changed out of reset");

  // MANAGEMENT
  one_management_op :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {mg_read, mg_write, mg_capture_all, mg_capture_new, mg_update, mg_commit, mg_clear_new, mg_clear_shadow}
  ))
  else $error("tj_collar_chk: more than one management operation in a cycle");

  // A clear leaves the active register and the committed flags alone.
  logic [MAX_SPARE_ROWS-1:0] row_en_q;
  logic [MAX_SPARE_COLS-1:0] col_en_q;
  logic [MAX_SPARE_ROWS-1:0] row_committed_q;
  logic [MAX_SPARE_COLS-1:0] col_committed_q;
  logic clear_shadow_q;

  always_ff @(posedge clk) begin
    row_en_q <= row_en;
    col_en_q <= col_en;
    row_committed_q <= row_committed;
    col_committed_q <= col_committed;
    clear_shadow_q <= mg_clear_shadow;
  end

  clear_shadow_only :
  assert property (@(posedge clk) disable iff (!rst_n)
    run_cycles >= 1 && clear_shadow_q |->
      row_en == row_en_q && col_en == col_en_q && row_committed == row_committed_q && col_committed == col_committed_q)
  else $error("tj_collar_chk: shadow clear changed the active register");

  // verilator lint_off UNUSEDSIGNAL
  // The spare write fields of the command are checked through the state.
  logic unused_cmd;
  // verilator lint_on UNUSEDSIGNAL

  assign unused_cmd = ^{cmd.mg_col, cmd.mg_spare, cmd.mg_en, cmd.mg_addr};

endmodule

bind tj_collar tj_collar_chk #(
    .ADDR_BITS   (ADDR_BITS),
    .WIDTH       (WIDTH),
    .LATENCY     (LATENCY),
    .SPARE_ROWS  (SPARE_ROWS),
    .SPARE_COLS  (SPARE_COLS),
    .COL_BITS    (COL_BITS),
    .ROW_SEG_BITS(ROW_SEG_BITS)
) u_collar_chk (.*);
