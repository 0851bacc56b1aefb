// Seeded random runs through the analyzer soundness harness, with its concurrent assertions on.
module tb_bira_formal;
  import tj_pkg::*;

  localparam int ROWS = 8;
  localparam int WIDTH = 8;
  localparam int RESULT_LAT = 3;
  localparam int WATCHDOG_CYCLES = 4_000_000;

  // BENCH
  logic clk;
  logic rst_n;
  logic load;
  logic load_verify;
  type_entry_t entry;
  logic [MAX_SPARE_ROWS-1:0] row_good;
  logic [MAX_SPARE_COLS-1:0] col_good;
  repair_state_t state;
  logic word_valid;
  logic [ADDR_W-1:0] word_addr;
  logic [WIDTH-1:0] word_bits;
  logic finish;
  logic [1:0][3:0] probe_rows;
  logic [3:0] probe_cols;
  logic check_result;
  logic check_repairable;
  logic check_must_repair;
  logic check_exit;

  fv_bira harness (
      .clk              (clk),
      .rst_n            (rst_n),
      .load             (load),
      .load_verify      (load_verify),
      .entry            (entry),
      .row_good         (row_good),
      .col_good         (col_good),
      .state            (state),
      .word_valid       (word_valid),
      .word_addr        (word_addr),
      .word_bits        (word_bits),
      .finish           (finish),
      .probe_rows       (probe_rows),
      .probe_cols       (probe_cols),
      .check_result     (check_result),
      .check_repairable (check_repairable),
      .check_must_repair(check_must_repair),
      .check_exit       (check_exit)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // CHECK COUNTS
  int unsigned results;
  int unsigned repairable;
  int unsigned must_repair;
  int unsigned exit_checks;
  int unsigned exits;
  int unsigned cycles;

  always @(posedge clk) begin
    cycles++;
    if (check_result) results++;
    if (check_repairable) repairable++;
    if (check_must_repair) must_repair++;
    if (check_exit) exit_checks++;
    if (check_exit && harness.lane.all_failed) exits++;
    if (harness.lane.suspect_rows != '0 || harness.lane.suspect_cols != '0 || harness.lane.uncovered) suspects++;
    if (cycles > WATCHDOG_CYCLES) begin
      $display("TEST FAILED: bira_formal (watchdog after %0d cycles)", WATCHDOG_CYCLES);
      $fatal(1, "watchdog");
    end
  end

  // STIMULUS
  int unsigned finishes;
  int unsigned with_committed;
  int unsigned segmented;  // loads of a type with row segments
  int unsigned reloads;
  int unsigned dropped;
  int unsigned verify_runs;
  int unsigned resets;
  int unsigned suspects;
  type_entry_t current;
  logic [ROWS-1:0] hot_rows;
  logic [WIDTH-1:0] hot_bits;

  function automatic bit chance(int unsigned percent);
    return $urandom_range(99, 0) < percent;
  endfunction

  task automatic idle();
    load = 1'b0;
    load_verify = 1'b0;
    word_valid = 1'b0;
    word_addr = ADDR_W'($urandom);
    word_bits = WIDTH'($urandom);
    finish = 1'b0;
    entry = type_entry_t'({$urandom, $urandom});
    state = repair_state_t'({$urandom, $urandom, $urandom});
    row_good = MAX_SPARE_ROWS'($urandom);
    col_good = MAX_SPARE_COLS'($urandom);
    probe_rows[0] = chance(80) ? 4'(pick_row()) : 4'($urandom_range(ROWS, 0));
    probe_rows[1] = chance(80) ? 4'(pick_row()) : 4'($urandom_range(ROWS, 0));
    probe_cols = chance(80) ? 4'(pick_bit()) : 4'($urandom_range(WIDTH, 0));
  endtask

  task automatic step();
    @(posedge clk);
    #0.1;
    idle();
  endtask

  // Geometry, spare flags and committed spares, some of them on the rows and bits that will fail.
  task automatic start_load(bit classify = 1'b0);
    type_entry_t   e;
    repair_state_t s;
    e = type_entry_t'({$urandom, $urandom});
    e.col_bits = 3'($urandom_range(4, 2));
    e.width = 8'(WIDTH);
    e.spare_rows = chance(85) ? 3'd2 : 3'($urandom_range(1, 0));
    e.spare_cols = chance(85) ? 2'd1 : 2'd0;

    // two row segments: the eight lines are four port rows of two segments each
    e.row_seg_bits = 2'd0;
    if (e.col_bits >= 3'd3 && e.spare_rows != 3'd1 && chance(30)) e.row_seg_bits = 2'd1;
    if (e.row_seg_bits != 2'd0) segmented++;
    e.addr_bits = 4'(3 - int'(e.row_seg_bits) + int'(e.col_bits));

    s = '0;
    for (int i = 0; i < MAX_SPARE_ROWS; i++) begin
      s.row_addr[i] = ROW_W'($urandom_range(ROWS - 1, 0));
      if (chance(50)) s.row_addr[i] = ROW_W'(pick_row());
      s.row_en[i] = chance(20);
      s.row_committed[i] = chance(20);
    end
    for (int j = 0; j < MAX_SPARE_COLS; j++) begin
      s.col_bit[j] = BIT_W'($urandom_range(WIDTH - 1, 0));
      if (chance(50)) s.col_bit[j] = BIT_W'(pick_bit());
      s.col_en[j] = chance(20);
      s.col_committed[j] = chance(20);
    end
    if ((s.row_en & s.row_committed) != '0 || (s.col_en & s.col_committed) != '0) with_committed++;

    if (classify) begin
      for (int i = 0; i < MAX_SPARE_ROWS; i++) s.row_en[i] = chance(60);
      for (int j = 0; j < MAX_SPARE_COLS; j++) s.col_en[j] = chance(60);
    end

    load = 1'b1;
    load_verify = classify;
    entry = e;
    state = s;
    row_good = '1;
    col_good = '1;
    for (int i = 0; i < MAX_SPARE_ROWS; i++) if (chance(12)) row_good[i] = 1'b0;
    for (int j = 0; j < MAX_SPARE_COLS; j++) if (chance(12)) col_good[j] = 1'b0;
    current = e;
    step();
  endtask

  function automatic int unsigned pick_row();
    int unsigned row;
    row = $urandom_range(ROWS - 1, 0);
    if (hot_rows != '0) begin
      while (!hot_rows[row]) row = (row + 1) % ROWS;
    end
    return row;
  endfunction

  function automatic int unsigned pick_bit();
    int unsigned b;
    b = $urandom_range(WIDTH - 1, 0);
    if (hot_bits != '0) begin
      while (!hot_bits[b]) b = (b + 1) % WIDTH;
    end
    return b;
  endfunction

  // An address on the given line: its port row, and a column whose top bits are the line's segment.
  function automatic logic [ADDR_W-1:0] address(int unsigned line);
    int unsigned seg_bits;
    int unsigned low_bits;
    int unsigned port_row;
    int unsigned column;
    seg_bits = int'(current.row_seg_bits);
    low_bits = int'(current.col_bits) - seg_bits;
    port_row = line >> seg_bits;
    column   = ((line & ((1 << seg_bits) - 1)) << low_bits) | $urandom_range((1 << low_bits) - 1, 0);
    if (current.col_high) return ADDR_W'((column << (3 - seg_bits)) | port_row);
    return ADDR_W'((port_row << current.col_bits) | column);
  endfunction

  // Fails mostly on a few hot rows and one hot bit, so repairable and unrepairable maps both occur.
  task automatic send_word();
    int unsigned row;
    logic [WIDTH-1:0] bits;
    bits = '0;
    case ($urandom_range(
        3, 0
    ))
      0: begin
        row  = pick_row();
        bits = WIDTH'($urandom) & WIDTH'($urandom);
      end
      1: begin
        row = $urandom_range(ROWS - 1, 0);
        bits[pick_bit()] = 1'b1;
      end
      2: begin
        row = pick_row();
        bits[$urandom_range(WIDTH-1, 0)] = 1'b1;
      end
      default: begin
        row = $urandom_range(ROWS - 1, 0);
        bits[$urandom_range(WIDTH-1, 0)] = 1'b1;
        if (chance(30)) bits = WIDTH'($urandom);
      end
    endcase
    if (bits == '0 && chance(80)) bits[$urandom_range(WIDTH-1, 0)] = 1'b1;
    word_valid = 1'b1;
    word_addr  = address(row);
    word_bits  = bits;
    step();
  endtask

  task automatic run_one();
    int unsigned words;
    bit classify;

    hot_rows = '0;
    hot_bits = '0;
    for (int k = $urandom_range(3, 0); k > 0; k--) hot_rows[$urandom_range(ROWS-1, 0)] = 1'b1;
    if (chance(70)) hot_bits[$urandom_range(WIDTH-1, 0)] = 1'b1;

    classify = chance(20);
    if (classify) verify_runs++;
    start_load(classify);

    words = $urandom_range(8, 0);
    if (chance(10)) words = $urandom_range(20, 9);
    for (int n = 0; n < words; n++) begin
      if (chance(20)) repeat ($urandom_range(3, 1)) step();

      // a reset in mid-stream ends the run without a result
      if (chance(1)) begin
        resets++;
        rst_n = 1'b0;
        repeat ($urandom_range(3, 1)) step();
        rst_n = 1'b1;
        return;
      end

      // a fresh load in mid-stream, never right behind a word
      if (chance(2)) begin
        step();
        reloads++;
        start_load();
      end
      send_word();
    end

    finish = 1'b1;
    finishes++;
    step();
    repeat (RESULT_LAT) step();

    // words between groups must be dropped
    if (chance(10)) begin
      dropped++;
      send_word();
      step();
    end
    if (chance(30)) repeat ($urandom_range(4, 1)) step();
  endtask

  initial begin
    int unsigned seed;
    int unsigned runs;
    bit counted;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("runs=%d", runs)) runs = 4000;
    void'($urandom(seed));

    cycles = 0;
    results = 0;
    repairable = 0;
    must_repair = 0;
    exit_checks = 0;
    exits = 0;
    finishes = 0;
    with_committed = 0;
    segmented = 0;
    reloads = 0;
    dropped = 0;
    verify_runs = 0;
    resets = 0;
    suspects = 0;
    idle();
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #0.1;
    rst_n = 1'b1;

    for (int run = 0; run < runs; run++) run_one();
    repeat (4) step();

    $display("bira_formal: %0d finishes, %0d results, %0d repairable, %0d unrepairable, %0d with a must-repair row",
             finishes, results, repairable, results - repairable, must_repair);
    $display("bira_formal: %0d with committed spares, %0d reloads, %0d dropped words, %0d exit checks, %0d early exits",
             with_committed, reloads, dropped, exit_checks, exits);
    $display("bira_formal: %0d verify runs, %0d cycles with a suspect or an uncovered bit, %0d resets", verify_runs,
             suspects, resets);
    $display("bira_formal: %0d loads with row segments", segmented);

    counted = results == finishes && results + resets == runs && repairable > 0 && results > repairable;
    counted &= must_repair > 0 && exit_checks > 0 && exits > 0 && with_committed > 0;
    counted &= verify_runs > 0 && suspects > 0 && resets > 0 && segmented > 0;
    if (counted) begin
      $display("TEST PASSED: bira_formal (seed %0d)", seed);
      $finish;
    end else begin
      $display("TEST FAILED: bira_formal (a check was never evaluated, seed %0d)", seed);
      $fatal(1, "failed");
    end
  end

endmodule
