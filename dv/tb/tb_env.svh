// TEST ENVIRONMENT
class tb_env;
  string test_name;
  tb_apb_agent apb;
  virtual tb_sys_if sys;
  virtual tb_reset_if resets;
  virtual tb_link_if links;
  virtual tb_jtag_if jtag;
  tb_scoreboard board = new();
  tb_program prog;
  type_entry_t types[TYPES];
  bit [31:0] enables[N_CLUSTERS];
  int budget;
  tj_fault_map faults[int];
  repair_state_t active[int];  // expected active register of each memory before the next run
  int failures;
  string first_failure;
  longint unsigned run_start;
  int seed;

  function new(string test_name, virtual tb_apb_if apb_vif, virtual tb_sys_if sys);
    this.test_name = test_name;
    this.sys = sys;
    resets = reset_vif;
    links = link_vif;
    jtag = jtag_vif;
    apb = new(apb_vif);
    foreach (types[t]) types[t] = TYPE_RESET[t];
    for (int c = 0; c < N_CLUSTERS; c++) enables[c] = 32'((64'd1 << N_MEMS) - 1);
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
  endfunction

  // MEMORIES
  static function int number(int cluster, int mem);
    return cluster * MAX_MEMS + mem;
  endfunction

  function type_entry_t entry_of(int num);
    return types[type_of(num / MAX_MEMS, num % MAX_MEMS)];
  endfunction

  function tb_sram sram(int num);
    return srams[num];
  endfunction

  function tj_fault_map fault_map(int num);
    if (!faults.exists(num)) begin
      faults[num] = new();
      srams[num].faults = faults[num];
    end
    return faults[num];
  endfunction

  function void clear_faults();
    foreach (faults[num]) faults[num].clear();
  endfunction

  function repair_state_t active_of(int num);
    return active.exists(num) ? active[num] : '0;
  endfunction

  function bit enabled(int num);
    return enables[num/MAX_MEMS][num%MAX_MEMS];
  endfunction

  // CHECKS
  function void fail(string text);
    if (failures == 0) first_failure = text;
    failures++;
    $display("[%0d] FAIL: %s", cycle, text);
  endfunction

  function void check(bit condition, string text);
    if (!condition) fail(text);
  endfunction

  // RESET
  // The system reset reaches every block at once. Tests wait until every link is up and, with
  // fuses, until boot has ended, because START and chain access are refused before that.
  task reset(int cycles = 4);
    sys.rst_n <= 1'b0;
    active.delete();
    repeat (cycles) @(sys.cb);
    sys.rst_n <= 1'b1;
    @(sys.cb);
    clear_logs();
    wait_ready();
  endtask

  // LINK_READY is polled as software would, and must agree with the handshake seen on the
  // links. The hub sends the whole program once a link is up, so requests wait for that too.
  task wait_ready(int max_cycles = 4000);
    bit [31:0] status;
    bit [31:0] all = 32'((64'd1 << N_CLUSTERS) - 1);
    bit [31:0] ready;
    int waited = 0;
    do begin
      apb.read(REG_LINK_READY, ready);
      waited += 10;
      if (ready != all) idle(10);
    end while (ready != all && waited < max_cycles);
    if (ready != all) begin
      fail($sformatf("LINK_READY 0x%08h %0d cycles after reset", ready, max_cycles));
      return;
    end
    check(all_ready(N_CLUSTERS), "LINK_READY shows every link up, but a link's handshake has not completed");
    idle(100);
    if (!HAS_OPTIONS) return;
    do begin
      apb.read(REG_STATUS, status);
      waited += 10;
      if (status[STATUS_BOOT_BUSY]) idle(20);
    end while (status[STATUS_BOOT_BUSY] && waited < 40 * max_cycles);
    check(!status[STATUS_BOOT_BUSY], "boot still busy long after reset");
  endtask

  // Reset of one block alone, from a concurrent thread: low after delay cycles, for length cycles.
  task pulse_reset(tb_block_e block, int index, int delay, int length);
    fork
      begin
        repeat (delay) @(sys.cb);
        drive_reset(block, index, 1'b0);
        repeat (length) @(sys.cb);
        drive_reset(block, index, 1'b1);
      end
    join_none
  endtask

  // A cluster reset alone clears the repairs of that cluster only.
  function void drive_reset(tb_block_e block, int index, logic value);
    if (block == BLOCK_CLUSTER && !value) for (int m = 0; m < N_MEMS; m++) active.delete(number(index, m));
    case (block)
      BLOCK_HUB: resets.hub_rst_n <= value;
      BLOCK_CLUSTER: resets.cluster_rst_n[index] <= value;
      BLOCK_DOWN_PIPE: resets.down_pipe_rst_n[index] <= value;
      default: resets.up_pipe_rst_n[index] <= value;
    endcase
  endfunction

  // LINK HOOKS
  // Stage counts may change only while the link pipes are in reset.
  function void set_stages(int down, int up, int cluster = -1);
    for (int c = 0; c < N_CLUSTERS; c++)
      if (cluster < 0 || c == cluster) begin
        links.stages_down[c] = down;
        links.stages_up[c] = up;
      end
  endfunction

  function int stages_down(int cluster = 0);
    return links.stages_down[cluster];
  endfunction

  function int stages_up(int cluster = 0);
    return links.stages_up[cluster];
  endfunction

  // Beats in consecutive cycles from the next edge, each in place of what the link delivers.
  task inject_beats(bit up, int cluster, link_beat_t beats[$]);
    foreach (beats[k]) begin
      @(sys.cb);
      if (up) begin
        links.up_inject[cluster] <= 1'b1;
        links.up_beat[cluster] <= beats[k];
      end else begin
        links.down_inject[cluster] <= 1'b1;
        links.down_beat[cluster] <= beats[k];
      end
    end
    @(sys.cb);
    if (up) links.up_inject[cluster] <= 1'b0;
    else links.down_inject[cluster] <= 1'b0;
  endtask

  // Message beats, and with chain set the chain bits, removed for some cycles from the next edge.
  task drop_beats(bit up, int cluster, int cycles, bit chain = 0);
    @(sys.cb);
    if (up && !chain) links.up_drop[cluster] <= 1'b1;
    if (up && chain) links.up_bit_drop[cluster] <= 1'b1;
    if (!up && !chain) links.down_drop[cluster] <= 1'b1;
    if (!up && chain) links.down_shift_drop[cluster] <= 1'b1;
    repeat (cycles) @(sys.cb);
    if (up && !chain) links.up_drop[cluster] <= 1'b0;
    if (up && chain) links.up_bit_drop[cluster] <= 1'b0;
    if (!up && !chain) links.down_drop[cluster] <= 1'b0;
    if (!up && chain) links.down_shift_drop[cluster] <= 1'b0;
  endtask

  // A fault at the output of collar at, by default the last one, so at chain_so_i, or on its
  // chain_en_i. Extra flops start at zero.
  function void chain_fault(int cluster, tb_chain_fault_e fault, bit stuck = 0, int at = N_MEMS - 1, int extra = 1);
    links.chain_at[cluster] = at;
    links.chain_stuck_on[cluster] = fault == CHAIN_BROKEN;
    links.chain_stuck[cluster] = stuck;
    links.chain_bypass[cluster] = fault == CHAIN_BYPASS;
    links.chain_extra[cluster] = fault == CHAIN_EXTRA_FLOP ? extra : 0;
    links.chain_enable_on[cluster] = fault == CHAIN_ENABLE_STUCK;
  endfunction

  task idle(int cycles);
    repeat (cycles) @(sys.cb);
  endtask

  // CONFIGURATION
  task load_program(tb_program p);
    prog = p;
    foreach (p.elem[e]) apb.write(REG_ELEM + 16'(4 * e), p.elem[e]);
    foreach (p.bg[k]) begin
      apb.write(REG_BG_TILE + 16'(4 * k), p.bg[k].tile);
      apb.write(REG_BG_FLAGS + 16'(4 * k), {30'b0, p.bg[k].invert_odd_col, p.bg[k].invert_odd_row});
    end
    apb.write(REG_SEC_SPARE, {19'b0, p.section[SEC_SPARE].last, 3'b0, p.section[SEC_SPARE].first});
    apb.write(REG_SEC_ARRAY, {19'b0, p.section[SEC_ARRAY].last, 3'b0, p.section[SEC_ARRAY].first});
    apb.write(REG_SEC_VERIFY, {19'b0, p.section[SEC_VERIFY].last, 3'b0, p.section[SEC_VERIFY].first});
  endtask

  task set_budget(int value);
    budget = value;
    apb.write(REG_BUDGET, 32'(value));
  endtask

  task set_enables(bit [31:0] masks[N_CLUSTERS]);
    enables = masks;
    for (int c = 0; c < N_CLUSTERS; c++) apb.write(REG_ENABLE + 16'(4 * c), masks[c]);
  endtask

  task enable_only(int list[$]);
    bit [31:0] masks[N_CLUSTERS];
    foreach (masks[c]) masks[c] = '0;
    foreach (list[n]) masks[list[n]/MAX_MEMS][list[n]%MAX_MEMS] = 1'b1;
    set_enables(masks);
  endtask

  task write_type(int t, type_entry_t e);
    types[t] = e;
    apb.write(REG_TYPE_GEOM + 16'(8 * t), geom_word(e));
    apb.write(REG_TYPE_AUX + 16'(8 * t), aux_word(e));
  endtask

  static function bit [31:0] geom_word(type_entry_t e);
    bit [31:0] w = '0;
    w[3:0] = e.addr_bits;
    w[11:4] = e.width;
    w[14:12] = e.col_bits;
    w[17:16] = e.latency;
    w[22:20] = e.spare_rows;
    w[25:24] = e.spare_cols;
    w[27:26] = e.row_seg_bits;
    w[28] = e.col_high;
    return w;
  endfunction

  static function bit [31:0] aux_word(type_entry_t e);
    return {8'b0, e.weight, 5'b0, e.row_key};
  endfunction

  // RUN CONTROL
  task start(bit [31:0] phases, bit expect_error = 0);
    foreach (srams[num]) srams[num].ops.delete();
    run_start = cycle;
    apb.write(REG_CTRL, CTRL_START | (phases & CTRL_ALL), expect_error);
  endtask

  task wait_done(longint unsigned max_cycles, output bit done);
    bit [31:0] status;
    longint unsigned limit = cycle + max_cycles;
    done = 0;
    while (cycle < limit) begin
      apb.read(REG_STATUS, status);
      if (status[STATUS_DONE] && !status[STATUS_BUSY]) begin
        done = 1;
        return;
      end
      idle(20);
    end
    fail($sformatf("run not done after %0d cycles", max_cycles));
  endtask

  task run(bit [31:0] phases, longint unsigned max_cycles, output bit done);
    start(phases);
    wait_done(max_cycles, done);
  endtask

  task read_result(int num, output mem_result_t result);
    bit [31:0] word;
    apb.read(result_addr(num / MAX_MEMS, num % MAX_MEMS), word);
    result = mem_result_t'(word[RESULT_W-1:0]);
  endtask

  bit [31:0] last_results[int];

  // Outside a run nothing else waits for the link, so every read takes exactly its round trip.
  task read_results();
    bit [31:0] word;
    last_results.delete();
    for (int c = 0; c < N_CLUSTERS; c++)
      for (int m = 0; m < N_MEMS; m++) begin
        apb.read(result_addr(c, m), word);
        last_results[number(c, m)] = word;
        check_waits($sformatf("RESULT[%0d][%0d] read", c, m), 14 + round_trip(c));
      end
  endtask

  // WAIT STATES
  function int round_trip(int cluster);
    return stages_down(cluster) + stages_up(cluster);
  endfunction

  function void check_waits(string what, int expected, int seen = -1);
    if (seen < 0) seen = apb.last_wait;
    if (seen != expected)
      fail($sformatf("%s took %0d wait states, expected %0d with %0d+%0d link stages", what, seen, expected,
                     stages_down(), stages_up()));
  endfunction

  function mem_result_t result_of(int num);
    bit [31:0] word = last_results.exists(num) ? last_results[num] : '0;
    return mem_result_t'(word[RESULT_W-1:0]);
  endfunction

  static function mem_result_t as_result(bit [31:0] word);
    return mem_result_t'(word[RESULT_W-1:0]);
  endfunction

  task abort();
    apb.write(REG_CTRL, CTRL_ABORT);
  endtask

  // REPAIR CHAIN
  function int segment_length(int num);
    return int'(seg_len_of(entry_of(num)));
  endfunction

  function int chain_length(int cluster);
    int total = 0;
    for (int m = 0; m < N_MEMS; m++) total += segment_length(number(cluster, m));
    return total;
  endfunction

  // Chain stream of one cluster, slot 0 (the last collar) first.
  function void encode_chain(int cluster, repair_state_t states[int], ref bit stream[$]);
    stream.delete();
    for (int s = 0; s < N_MEMS; s++) begin
      int num = number(cluster, N_MEMS - 1 - s);
      type_entry_t e = entry_of(num);
      repair_state_t st = states.exists(num) ? states[num] : '0;
      for (int i = 0; i < int'(e.spare_rows); i++) begin
        stream.push_back(st.row_en[i]);
        for (int b = 0; b < int'(line_bits_of(e)); b++) stream.push_back(st.row_addr[i][b]);
      end
      for (int j = 0; j < int'(e.spare_cols); j++) begin
        stream.push_back(st.col_en[j]);
        for (int b = 0; b < BIT_W; b++) stream.push_back(st.col_bit[j][b]);
      end
      if (e.spare_rows == 0 && e.spare_cols == 0) stream.push_back(1'b0);  // pad flop
    end
  endfunction

  function void decode_chain(int cluster, bit stream[$], ref repair_state_t states[int]);
    int k = 0;
    for (int s = 0; s < N_MEMS; s++) begin
      int num = number(cluster, N_MEMS - 1 - s);
      type_entry_t e = entry_of(num);
      repair_state_t st = '0;
      for (int i = 0; i < int'(e.spare_rows); i++) begin
        st.row_en[i] = stream[k++];
        for (int b = 0; b < int'(line_bits_of(e)); b++) st.row_addr[i][b] = stream[k++];
      end
      for (int j = 0; j < int'(e.spare_cols); j++) begin
        st.col_en[j] = stream[k++];
        for (int b = 0; b < BIT_W; b++) st.col_bit[j][b] = stream[k++];
      end
      if (e.spare_rows == 0 && e.spare_cols == 0) k++;
      states[num] = st;
    end
  endfunction

  int chain_waits;  // wait states of the last chain write

  task chain_command(int cluster, int command, bit [31:0] data = 0);
    bit [31:0] status;
    int polls = 0;
    if (command < 0) apb.write(REG_CHAIN_DATA, data);
    else apb.write(REG_CHAIN_CTRL, 32'(command) | (32'(cluster) << 8));
    chain_waits = apb.last_wait;
    do begin
      apb.read(REG_CHAIN_CTRL, status);
      polls++;
    end while (status[0] && polls < 500);
    check(!status[0], $sformatf("chain of cluster %0d still busy", cluster));
  endtask

  // Shift the whole chain of one cluster. With update the new image is loaded and the
  // committed flags set; without it the chain is closed and the old image only read out.
  task chain_transfer(int cluster, bit [2:0] open_command, repair_state_t load[int], bit update,
                      output repair_state_t seen[int]);
    bit in_stream[$];
    bit out_stream[$];
    bit [31:0] status;
    bit [31:0] word;
    int length = chain_length(cluster);

    encode_chain(cluster, load, in_stream);
    chain_command(cluster, open_command);
    check_waits($sformatf("chain open %0d", open_command),
                N_MEMS + 2 * length + 93 + 2 * round_trip(cluster), chain_waits);
    apb.read(REG_CHAIN_CTRL, status);
    check(int'(status[27:16]) == length, $sformatf("cluster %0d chain length %0d, expected %0d", cluster,
                                                   status[27:16], length));
    check(status[1], $sformatf("cluster %0d chain not open", cluster));
    for (int k = 0; k < length; k += 32) begin
      bit [31:0] data = '0;
      for (int b = 0; b < 32 && k + b < length; b++) data[b] = in_stream[k+b];
      chain_command(cluster, -1, data);
      check_waits($sformatf("chain shift at bit %0d", k),
                  2 * (length - k < 32 ? length - k : 32) + 10 + round_trip(cluster), chain_waits);
      apb.read(REG_CHAIN_DATA, word);
      for (int b = 0; b < 32 && k + b < length; b++) out_stream.push_back(word[b]);
    end
    if (open_command == 3'd2) check_cleared(cluster, in_stream, out_stream);
    chain_command(cluster, update ? 4 : 5);
    check_waits(update ? "chain update" : "chain close", (update ? 23 : 16) + round_trip(cluster), chain_waits);
    apb.read(REG_CHAIN_CTRL, status);
    check(!status[2], $sformatf("cluster %0d chain error after %s", cluster, update ? "update" : "close"));
    check(!status[1], $sformatf("cluster %0d chain still open", cluster));
    decode_chain(cluster, out_stream, seen);
  endtask

  // A plain OPEN clears every shadow register first, so the intact chain reads back zeros.
  function void check_cleared(int cluster, bit in_stream[$], bit out_stream[$]);
    tj_chain_model wired = new();
    type_entry_t collars[$];
    bit expected[$];
    for (int m = 0; m < N_MEMS; m++) collars.push_back(TYPE_RESET[type_of(cluster, m)]);
    wired.build(collars, chain_length(cluster));
    void'(wired.open(LCH_OPEN, '{}));
    wired.shift_load(in_stream, expected);
    foreach (out_stream[k])
      if (out_stream[k] != expected[k]) begin
        fail($sformatf("cluster %0d chain bit %0d reads %0d after a plain OPEN, model %0d", cluster, k, out_stream[k],
                       expected[k]));
        return;
      end
  endfunction

  task chain_read(int cluster, output repair_state_t seen[int]);
    repair_state_t none[int];
    chain_transfer(cluster, 0, none, 0, seen);
  endtask

  // Load committed spares into one cluster's collars.
  task chain_load(int cluster, repair_state_t load[int]);
    repair_state_t seen[int];
    chain_transfer(cluster, 2, load, 1, seen);
    for (int m = 0; m < N_MEMS; m++) begin
      int num = number(cluster, m);
      repair_state_t st = load.exists(num) ? load[num] : '0;
      st.row_committed = st.row_en;
      st.col_committed = st.col_en;
      active[num] = state_clean(entry_of(num), st);
    end
  endtask

  // Repair state as the repair port shows it in mission mode (enables and addresses only).
  function repair_state_t port_state(int num);
    repair_state_t st = '0;
    tj_rport_t port = srams[num].repair_now;
    st.row_en = port.rr_en;
    st.col_en = port.rc_en;
    for (int i = 0; i < MAX_SPARE_ROWS; i++) if (port.rr_en[i]) st.row_addr[i] = port.rr_addr[i];
    for (int j = 0; j < MAX_SPARE_COLS; j++) if (port.rc_en[j]) st.col_bit[j] = port.rc_bit[j];
    return st;
  endfunction

  static function repair_state_t spares_only(repair_state_t st);
    repair_state_t out = '0;
    out.row_en = st.row_en;
    out.col_en = st.col_en;
    for (int i = 0; i < MAX_SPARE_ROWS; i++) if (st.row_en[i]) out.row_addr[i] = st.row_addr[i];
    for (int j = 0; j < MAX_SPARE_COLS; j++) if (st.col_en[j]) out.col_bit[j] = st.col_bit[j];
    return out;
  endfunction

  static function string state_text(repair_state_t st);
    string text = "";
    for (int i = 0; i < MAX_SPARE_ROWS; i++)
      if (st.row_en[i]) text = {text, $sformatf(" R%0d=%0d%s", i, st.row_addr[i], st.row_committed[i] ? "c" : "")};
    for (int j = 0; j < MAX_SPARE_COLS; j++)
      if (st.col_en[j]) text = {text, $sformatf(" C%0d=%0d%s", j, st.col_bit[j], st.col_committed[j] ? "c" : "")};
    return text == "" ? " none" : text;
  endfunction

  // END OF TEST
  task finish();
    foreach (srams[num])
      if (srams[num].port_errors != 0) fail(srams[num].port_error_text);
    if (apb.unexpected != 0) fail($sformatf("%0d unexpected APB responses, first: %s", apb.unexpected,
                                            apb.first_problem));
    if (board.problems.size() != 0)
      fail($sformatf("%0d port sequence mismatches, first: %s", board.problems.size(), board.problems[0]));
    if (tb_power_pkg::violations != 0)
      fail($sformatf("%0d cycles of real power above the budget, first at %s", tb_power_pkg::violations,
                     tb_power_pkg::first_violation));
    if (tb_link_pkg::payload_errors != 0)
      fail($sformatf("%0d downstream beats with payload bits above the payload width, first: %s",
                     tb_link_pkg::payload_errors, tb_link_pkg::first_payload_error));
    $display("[%0d] real power at the collars: peak %0d (budget %0d), %0d cycles with groups, %0d unreserved", cycle,
             tb_power_pkg::peak, tb_power_pkg::peak_budget, tb_power_pkg::active_cycles,
             tb_power_pkg::unreserved_cycles);
    $display("[%0d] checked %0d port sections (%0d operations), %0d APB transfers, %0d downstream beats by payload width",
             cycle, board.checked_sections, board.checked_ops, apb.transfers, tb_link_pkg::payload_checked);
    if (failures == 0) begin
      $display("TEST PASSED: %s", test_name);
      $finish;
      return;
    end
    $display("TEST FAILED: %s (%0d failures, first: %s)", test_name, failures, first_failure);
    $fatal(1, "test failed");
  endtask
endclass
