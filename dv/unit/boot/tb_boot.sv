// Unit testbench of tj_boot: an independent fuse encoder and chain models at three chip sizes.
module tb_boot;
  import tj_pkg::*;

  localparam int WATCHDOG_CYCLES = 5_000_000;
  localparam int MAP_W = MAX_CLUSTERS * MAX_MEMS * TYPE_W;

  // Types spread over the memories so neighbours differ.
  function automatic logic [MAP_W-1:0] spread_map(int salt);
    logic [MAP_W-1:0] map;
    map = '0;
    for (int c = 0; c < MAX_CLUSTERS; c++) begin
      for (int m = 0; m < MAX_MEMS; m++) begin
        map[(c*MAX_MEMS+m)*TYPE_W+:TYPE_W] = TYPE_W'((c * 7 + m * 3 + salt) % TYPES);
      end
    end
    return map;
  endfunction

  // Type 0 everywhere but memory 0 of cluster 5, which has type 1 alone.
  function automatic logic [MAP_W-1:0] lone_map();
    logic [MAP_W-1:0] map;
    map = '0;
    map[(5*MAX_MEMS+0)*TYPE_W+:TYPE_W] = TYPE_W'(1);
    return map;
  endfunction

  // Every cluster holds each type twice, in its own shuffled order.
  function automatic logic [MAP_W-1:0] shuffled_map(int unsigned salt);
    logic [MAP_W-1:0] map;
    int unsigned state;
    map   = '0;
    state = salt;
    for (int c = 0; c < MAX_CLUSTERS; c++) begin
      logic [MAX_MEMS*TYPE_W-1:0] order;
      for (int m = 0; m < MAX_MEMS; m++) order[m*TYPE_W+:TYPE_W] = TYPE_W'(m % TYPES);
      for (int m = MAX_MEMS - 1; m > 0; m--) begin
        int pick;
        logic [TYPE_W-1:0] held;
        state = state * 32'd1103515245 + 32'd12345;
        pick = int'((state >> 16) % (m + 1));
        held = order[m*TYPE_W+:TYPE_W];
        order[m*TYPE_W+:TYPE_W] = order[pick*TYPE_W+:TYPE_W];
        order[pick*TYPE_W+:TYPE_W] = held;
      end
      map[c*MAX_MEMS*TYPE_W+:MAX_MEMS*TYPE_W] = order;
    end
    return map;
  endfunction

  // Type 0 in all of cluster 0 and in two neighbouring memories of every
  // other cluster, type 1 elsewhere.
  function automatic logic [MAP_W-1:0] lopsided_map();
    logic [MAP_W-1:0] map;
    map = '0;
    for (int c = 1; c < MAX_CLUSTERS; c++) begin
      int wide = (c * 7) % (MAX_MEMS - 1);
      for (int m = 0; m < MAX_MEMS; m++)
      if (m != wide && m != wide + 1) map[(c*MAX_MEMS+m)*TYPE_W+:TYPE_W] = TYPE_W'(1);
    end
    return map;
  endfunction

  localparam int BENCHES = 6;

  logic clk;
  bit   finished[BENCHES];
  int   errors  [BENCHES];
  int   checks  [BENCHES];

  tb_boot_bench #(
      .LABEL     ("small"),
      .N_CLUSTERS(3),
      .N_MEMS    (5),
      .TYPE_MAP  (spread_map(0))
  ) bench_small (
      .clk     (clk),
      .finished(finished[0]),
      .errors  (errors[0]),
      .checks  (checks[0])
  );

  tb_boot_bench #(
      .LABEL     ("tiny"),
      .N_CLUSTERS(1),
      .N_MEMS    (1),
      .TYPE_MAP  (spread_map(5))
  ) bench_tiny (
      .clk     (clk),
      .finished(finished[1]),
      .errors  (errors[1]),
      .checks  (checks[1])
  );

  tb_boot_bench #(
      .LABEL     ("full"),
      .N_CLUSTERS(MAX_CLUSTERS),
      .N_MEMS    (MAX_MEMS),
      .TYPE_MAP  (spread_map(11))
  ) bench_full (
      .clk     (clk),
      .finished(finished[2]),
      .errors  (errors[2]),
      .checks  (checks[2])
  );

  tb_boot_bench #(
      .LABEL     ("mixed"),
      .N_CLUSTERS(MAX_CLUSTERS),
      .N_MEMS    (MAX_MEMS),
      .TYPE_MAP  (lone_map())
  ) bench_mixed (
      .clk     (clk),
      .finished(finished[3]),
      .errors  (errors[3]),
      .checks  (checks[3])
  );

  tb_boot_bench #(
      .LABEL     ("shuffled"),
      .N_CLUSTERS(MAX_CLUSTERS),
      .N_MEMS    (MAX_MEMS),
      .TYPE_MAP  (shuffled_map(7))
  ) bench_shuffled (
      .clk     (clk),
      .finished(finished[4]),
      .errors  (errors[4]),
      .checks  (checks[4])
  );

  tb_boot_bench #(
      .LABEL     ("lopsided"),
      .N_CLUSTERS(MAX_CLUSTERS),
      .N_MEMS    (MAX_MEMS),
      .TYPE_MAP  (lopsided_map())
  ) bench_lopsided (
      .clk     (clk),
      .finished(finished[5]),
      .errors  (errors[5]),
      .checks  (checks[5])
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  initial begin
    int unsigned seed;
    int total_errors;
    int total_checks;
    string name;
    if (!$value$plusargs("test=%s", name)) name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    fork
      begin
        wait (finished.and() == 1'b1);
      end
      begin
        repeat (WATCHDOG_CYCLES) @(posedge clk);
        $display("TEST FAILED: %s (watchdog after %0d cycles)", name, WATCHDOG_CYCLES);
        $fatal(1, "watchdog");
      end
    join_any
    total_errors = errors.sum();
    total_checks = checks.sum();
    $display("%s: %0d checks, %0d errors (seed %0d)", name, total_checks, total_errors, seed);
    if (total_errors == 0 && total_checks > 0) begin
      $display("TEST PASSED: %s", name);
      $finish;
    end else begin
      string first;
      first = total_errors == 0 ? "no checks ran" : bench_small.first_error;
      if (first == "") first = bench_tiny.first_error;
      if (first == "") first = bench_full.first_error;
      if (first == "") first = bench_mixed.first_error;
      if (first == "") first = bench_shuffled.first_error;
      if (first == "") first = bench_lopsided.first_error;
      $display("TEST FAILED: %s (%s)", name, first);
      $fatal(1, "failed");
    end
  end

endmodule
