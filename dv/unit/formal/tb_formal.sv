// Random stimulus for the formal harnesses, so their properties also run as concurrent assertions.
module tb_formal;
  import tj_pkg::*;

  logic clk;
  logic check_rst;  // clears the harness records, at the start only
  int   errors = 0;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // REPAIR CHAIN
  logic chain_rst_n;
  logic chain_cmd_valid;
  link_chain_e chain_cmd;
  logic [CHAIN_LEN_W-1:0] chain_length;
  logic chain_refuse;
  logic chain_close;
  logic chain_shift;
  logic chain_shift_data;
  mg_op_e seq_mg_op;
  logic seq_mg_all;
  logic [MEM_IDX_W-1:0] seq_mg_mem;
  logic seq_mg_col;
  logic [1:0] seq_mg_spare;
  logic seq_mg_en;
  logic [ROW_W-1:0] seq_mg_addr;
  logic chain_fault_en;
  logic [1:0] chain_fault_at;
  logic chain_fault_value;

  // A stuck enable is left to the proof, because the collar's own checker
  // rejects a shift next to a management command.
  fv_chain u_chain (
      .clk         (clk),
      .rst_n       (chain_rst_n),
      .cmd_valid   (chain_cmd_valid),
      .cmd         (chain_cmd),
      .length      (chain_length),
      .refuse      (chain_refuse),
      .close       (chain_close),
      .shift       (chain_shift),
      .shift_data  (chain_shift_data),
      .seq_mg_op   (seq_mg_op),
      .seq_mg_all  (seq_mg_all),
      .seq_mg_mem  (seq_mg_mem),
      .seq_mg_col  (seq_mg_col),
      .seq_mg_spare(seq_mg_spare),
      .seq_mg_en   (seq_mg_en),
      .seq_mg_addr (seq_mg_addr),
      .repair_done (1'b1),
      .fault_en    (chain_fault_en),
      .fault_at    (chain_fault_at),
      .fault_value (chain_fault_value),
      .fault_enable(1'b0)
  );

  int updates_passed = 0;
  int updates_failed = 0;

  task automatic chain_command(link_chain_e command, int length, bit refuse);
    while (!u_chain.idle) @(negedge clk);
    chain_cmd_valid = 1'b1;
    chain_cmd = command;
    chain_length = CHAIN_LEN_W'(length);
    chain_refuse = refuse;
    @(negedge clk);
    chain_cmd_valid = 1'b0;
    chain_refuse = 1'b0;
    while (!u_chain.answer_valid) @(negedge clk);
    if (command == LCH_UPDATE && !u_chain.answer.refused) begin
      if (u_chain.answer.marker_ok) updates_passed++;
      else updates_failed++;
    end
    @(negedge clk);
  endtask

  // Shifts are a cycle apart, with an occasional longer pause.
  task automatic chain_shifts(int count, bit zeros);
    for (int k = 0; k < count; k++) begin
      chain_shift = 1'b1;
      chain_shift_data = k < MARKER_W ? CHAIN_MARKER[k] : (zeros ? 1'b0 : 1'($urandom));
      @(negedge clk);
      chain_shift = 1'b0;
      chain_shift_data = 1'b0;
      repeat ($urandom_range(0, 7) == 0 ? $urandom_range(2, 5) : 1) @(negedge clk);
    end
  endtask

  task automatic chain_writes();
    int count;
    count = $urandom_range(0, 4);
    for (int k = 0; k < count; k++) begin
      seq_mg_op = MG_WRITE;
      seq_mg_all = 1'($urandom_range(0, 3) == 0);
      seq_mg_mem = MEM_IDX_W'($urandom_range(0, 2));
      seq_mg_col = 1'($urandom);
      seq_mg_spare = '0;
      seq_mg_en = 1'($urandom);
      seq_mg_addr = ROW_W'($urandom);
      @(negedge clk);
    end
    seq_mg_op = MG_NONE;
  endtask

  task automatic test_chain();
    link_chain_e opens[4] = '{LCH_OPEN_ALL, LCH_OPEN_NEW, LCH_OPEN, LCH_OPEN_PACED};
    int length;
    int extra;
    for (int round = 0; round < 300; round++) begin
      chain_writes();
      length = u_chain.LENGTH;
      case ($urandom_range(
          0, 3
      ))
        0: length = $urandom_range(3, u_chain.LENGTH - 1);
        1: length = $urandom_range(u_chain.LENGTH + 1, u_chain.LENGTH + 20);
        default: ;
      endcase
      chain_command(opens[$urandom_range(0, 3)], length, $urandom_range(0, 15) == 0);
      extra = $urandom_range(0, 5) == 0 ? $urandom_range(0, 3) - 1 : 0;
      chain_shifts(length + MARKER_W + extra, 1'($urandom));
      if ($urandom_range(0, 9) == 0) begin
        chain_close = 1'b1;
        @(negedge clk);
        chain_close = 1'b0;
        repeat (4) @(negedge clk);
      end
      chain_command($urandom_range(0, 7) == 0 ? LCH_CLOSE : LCH_UPDATE, 0, $urandom_range(0, 15) == 0);
      // a stuck chain wire is placed or removed only during a reset
      if ($urandom_range(0, 40) == 0) begin
        chain_rst_n = 1'b0;
        chain_fault_en = $urandom_range(0, 2) == 0;
        chain_fault_at = 2'($urandom);
        chain_fault_value = 1'($urandom);
        repeat ($urandom_range(1, 3)) @(negedge clk);
        chain_rst_n = 1'b1;
      end
    end
    if (updates_passed == 0 || updates_failed == 0) begin
      $display("ERROR: chain updates passed %0d, failed %0d", updates_passed, updates_failed);
      errors++;
    end
  endtask

  // LINK PIPES
  logic pipe_rst_n;
  logic [1:0] pipe_valid;
  logic [40:0] pipe_data;

  fv_pipe #(
      .STAGES(0)
  ) u_pipe0 (
      .clk(clk),
      .rst_n(pipe_rst_n),
      .valid_i(pipe_valid),
      .data_i(pipe_data),
      .check_rst(check_rst)
  );
  fv_pipe #(
      .STAGES(1)
  ) u_pipe1 (
      .clk(clk),
      .rst_n(pipe_rst_n),
      .valid_i(pipe_valid),
      .data_i(pipe_data),
      .check_rst(check_rst)
  );
  fv_pipe #(
      .STAGES(4)
  ) u_pipe4 (
      .clk(clk),
      .rst_n(pipe_rst_n),
      .valid_i(pipe_valid),
      .data_i(pipe_data),
      .check_rst(check_rst)
  );

  task automatic test_pipe();
    int beats = 0;
    for (int cycle = 0; cycle < 4000; cycle++) begin
      pipe_valid = 2'($urandom);
      pipe_data  = {9'($urandom), 32'($urandom)};
      pipe_rst_n = $urandom_range(0, 200) != 0;
      beats += int'(u_pipe4.valid_o[0]);
      @(negedge clk);
    end
    if (beats == 0) begin
      $display("ERROR: no beat left the four-stage pipe");
      errors++;
    end
  endtask

  // CHAIN PORT OWNERS
  logic mux_rst_n;
  logic boot_sel;
  logic fuse_sel;
  logic [2:0] mux_req;
  link_chain_e [2:0] mux_cmd;
  logic [2:0][CHAIN_LEN_W-1:0] mux_length;
  logic [2:0] mux_release;
  logic [2:0] mux_shift;
  logic [2:0] mux_shift_data;
  logic link_ack;
  logic link_out_valid;
  logic link_out_data;
  logic link_ready;
  logic link_accept;
  logic link_release_sent;
  logic mux_pending;

  fv_chainmux u_mux (
      .clk           (clk),
      .rst_n         (mux_rst_n),
      .boot_sel      (boot_sel),
      .fuse_sel      (fuse_sel),
      .cmd_req       (mux_req),
      .cmd           (mux_cmd),
      .cmd_length    (mux_length),
      .release_req   (mux_release),
      .shift         (mux_shift),
      .shift_data    (mux_shift_data),
      .link_ack      (link_ack),
      .link_refused  (1'b0),
      .link_marker_ok(1'b0),
      .link_out_valid(link_out_valid),
      .link_out_data (link_out_data),
      .link_ready    (link_ready),
      .link_accept   (link_accept),
      .link_release_sent(link_release_sent),
      .pending       (mux_pending)
  );

  task automatic test_chainmux();
    int answers = 0;
    int held_back = 0;
    for (int cycle = 0; cycle < 4000; cycle++) begin
      if (!mux_pending && $urandom_range(0, 7) == 0) begin
        boot_sel = $urandom_range(0, 3) == 0;
        fuse_sel = $urandom_range(0, 2) == 0;
      end
      if ($urandom_range(0, 7) == 0) begin
        link_ready = !link_ready;
      end
      link_accept = link_ready && $urandom_range(0, 15) != 0;
      link_ack = u_mux.waiting_q && $urandom_range(0, 3) == 0;
      link_out_valid = 1'($urandom);
      link_out_data = 1'($urandom);
      link_release_sent = link_accept && $urandom_range(0, 7) == 0;
      for (int p = 0; p < 3; p++) begin
        mux_req[p] = !mux_pending && p == (boot_sel ? 0 : fuse_sel ? 1 : 2) && $urandom_range(0, 3) == 0;
        mux_cmd[p] = link_chain_e'($urandom_range(0, 5));
        mux_length[p] = CHAIN_LEN_W'($urandom);
        mux_release[p] = $urandom_range(0, 15) == 0;
        mux_shift[p] = 1'($urandom);
        mux_shift_data[p] = 1'($urandom);
      end
      answers += int'(link_ack);
      held_back += int'(u_mux.held_q[1]);
      @(negedge clk);
    end
    mux_req = '0;
    if (answers == 0 || held_back == 0) begin
      $display("ERROR: %0d chain commands answered by the link, %0d held back", answers, held_back);
      errors++;
    end
  endtask

  // HANDSHAKE CROSSINGS
  logic src_clk;
  logic dst_clk;
  logic src_rst_n;
  logic dst_rst_n;
  logic src_valid;
  logic [3:0] src_data;
  logic dst_ready;
  bit clocks_on = 1'b0;

  initial begin
    src_clk = 1'b0;
    forever begin
      #7 src_clk = ~src_clk && clocks_on;
    end
  end

  initial begin
    dst_clk = 1'b0;
    forever begin
      #3 dst_clk = ~dst_clk && clocks_on;
    end
  end

  fv_handshake #(
      .SRC_ASYNC_RESET(1'b0)
  ) u_sync_reset (
      .src_clk  (src_clk),
      .src_rst_n(src_rst_n),
      .src_valid(src_valid),
      .src_data (src_data),
      .dst_clk  (dst_clk),
      .dst_rst_n(dst_rst_n),
      .dst_ready(dst_ready),
      .check_rst(check_rst)
  );

  fv_handshake #(
      .SRC_ASYNC_RESET(1'b1)
  ) u_async_reset (
      .src_clk  (src_clk),
      .src_rst_n(src_rst_n),
      .src_valid(src_valid),
      .src_data (src_data),
      .dst_clk  (dst_clk),
      .dst_rst_n(dst_rst_n),
      .dst_ready(dst_ready),
      .check_rst(check_rst)
  );

  task automatic test_handshake();
    int words = 0;
    clocks_on = 1'b1;
    src_rst_n = 1'b0;
    dst_rst_n = 1'b0;
    check_rst = 1'b1;
    repeat (4) @(negedge src_clk);
    repeat (4) @(negedge dst_clk);
    @(negedge src_clk);
    check_rst = 1'b0;
    fork
      // each side changes its inputs away from its own clock edge
      repeat (3000) begin
        @(negedge src_clk);
        src_valid = $urandom_range(0, 3) == 0;
        src_data  = 4'($urandom);
        if ($urandom_range(0, 400) == 0) src_rst_n = 1'b0;
        else if ($urandom_range(0, 3) == 0) src_rst_n = 1'b1;
      end
      repeat (7000) begin
        @(negedge dst_clk);
        dst_ready = $urandom_range(0, 1) == 0;
        if ($urandom_range(0, 900) == 0) dst_rst_n = 1'b0;
        else if ($urandom_range(0, 3) == 0) dst_rst_n = 1'b1;
        words += int'(u_sync_reset.deliver);
      end
    join
    if (words == 0) begin
      $display("ERROR: no word crossed");
      errors++;
    end
  endtask

  // TEST SELECTION
  initial begin
    string name;
    int seed;
    if (!$value$plusargs("test=%s", name)) name = "chain";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    chain_rst_n = 1'b0;
    chain_cmd_valid = 1'b0;
    chain_cmd = LCH_OPEN;
    chain_length = '0;
    chain_refuse = 1'b0;
    chain_close = 1'b0;
    chain_shift = 1'b0;
    chain_shift_data = 1'b0;
    chain_fault_en = 1'b0;
    chain_fault_at = '0;
    chain_fault_value = 1'b0;
    seq_mg_op = MG_NONE;
    seq_mg_all = 1'b0;
    seq_mg_mem = '0;
    seq_mg_col = 1'b0;
    seq_mg_spare = '0;
    seq_mg_en = 1'b0;
    seq_mg_addr = '0;
    pipe_rst_n = 1'b0;
    pipe_valid = '0;
    pipe_data = '0;
    mux_rst_n = 1'b0;
    boot_sel = 1'b0;
    fuse_sel = 1'b0;
    mux_req = '0;
    mux_cmd = '{default: LCH_OPEN};
    mux_length = '0;
    mux_release = '0;
    mux_shift = '0;
    mux_shift_data = '0;
    link_ack = 1'b0;
    link_out_valid = 1'b0;
    link_out_data = 1'b0;
    link_ready = 1'b1;
    link_accept = 1'b1;
    link_release_sent = 1'b0;
    src_rst_n = 1'b0;
    dst_rst_n = 1'b0;
    src_valid = 1'b0;
    src_data = '0;
    dst_ready = 1'b0;
    check_rst = 1'b1;
    repeat (4) @(negedge clk);
    if (name != "handshake") check_rst = 1'b0;
    chain_rst_n = 1'b1;
    pipe_rst_n  = 1'b1;
    mux_rst_n   = 1'b1;
    @(negedge clk);
    case (name)
      "chain": test_chain();
      "pipe": test_pipe();
      "chainmux": test_chainmux();
      "handshake": test_handshake();
      default: begin
        $display("ERROR: unknown test %s", name);
        errors++;
      end
    endcase
    if (errors == 0) $display("TEST PASSED: %s", name);
    else $display("TEST FAILED: %s with %0d errors", name, errors);
    $finish;
  end

  initial begin
    #10_000_000;
    $display("TEST FAILED: watchdog");
    $finish;
  end

endmodule
