// SHARED CHECK
function automatic void expect_result(tb_env env, int num, verdict_e verdict, int retries = 0,
                                      bit [3:0] new_rows = 0, bit [1:0] new_cols = 0, bit [3:0] bad_rows = 0,
                                      bit [1:0] bad_cols = 0);
  mem_result_t seen;
  mem_result_t expected = '0;
  expected.verdict = verdict;
  expected.retries = 3'(retries);
  expected.new_rows = new_rows;
  expected.new_cols = new_cols;
  expected.bad_rows = bad_rows;
  expected.bad_cols = bad_cols;
  seen = env.result_of(num);
  if (seen != expected)
    env.fail($sformatf("memory %s: %s retries %0d new %b/%b bad %b/%b, worked out by hand %s retries %0d new %b/%b bad %b/%b",
                       tb_scoreboard::mem_name(num), seen.verdict.name(), seen.retries, seen.new_rows, seen.new_cols,
                       seen.bad_rows, seen.bad_cols, verdict.name(), retries, new_rows, new_cols, bad_rows, bad_cols));
endfunction

// NONZERO ROW KEY
class test_dr1_row_key extends tb_test;
  virtual task body();
    int keyed = tb_env::number(1, 1);  // 512 x 72, key 0x3F, four rows, no columns
    int high = tb_env::number(0, 2);  // 512 x 144, column bits high, key 0x2A
    tj_fault_map map;

    standard_setup();
    env.enable_only('{keyed, high});

    // Physical rows 0 to 3 sit at the keyed port rows, which a spare-row walk must not touch.
    map = env.fault_map(keyed);
    void'(map.add_spare_row_cell(STUCK1, 2, 6, 40));
    void'(map.add_cell(STUCK0, 0, 3, 1));
    void'(map.add_cell(STUCK1, 1, 7, 71));

    map = env.fault_map(high);
    void'(map.add_spare_row_cell(STUCK0, 3, 0, 143));
    for (int r = 0; r < 3; r++) for (int b = 0; b < 3; b++) void'(map.add_cell(STUCK1, r, r, 50 * b + r));

    run_and_check(CTRL_ALL);
    env.read_results();
    expect_result(env, keyed, VERDICT_REPAIRED, 0, 4'b0011, 2'b00, 4'b0100, 2'b00);
    expect_result(env, high, VERDICT_REPAIRED, 0, 4'b0111, 2'b00, 4'b1000, 2'b00);
  endtask
endclass

// COMMITTED SPARES
class test_dr2_committed extends tb_test;
  virtual task body();
    int row_in_committed = tb_env::number(0, 2);  // every row committed, defect in row 0
    int col0_committed = tb_env::number(0, 3);  // committed column 0 goes bad, column 1 free
    int only_col = tb_env::number(0, 0);  // committed column 0 goes bad, no column 1
    int col1_committed = tb_env::number(1, 2);  // committed column 1 goes bad
    int row_replaced = tb_env::number(1, 3);  // committed row 0 goes bad on three bits
    repair_state_t load[int];
    repair_state_t st;
    tj_fault_map map;
    type_entry_t e;

    standard_setup();

    // committed images
    st = '0;
    for (int i = 0; i < 4; i++) begin
      st.row_en[i] = 1;
      st.row_addr[i] = ROW_W'(40 + i);
    end
    load[row_in_committed] = st;
    st = '0;
    st.col_en[0] = 1;
    st.col_bit[0] = 5;
    load[col0_committed] = st;
    st = '0;
    st.col_en[0] = 1;
    st.col_bit[0] = 2;
    load[only_col] = st;
    env.chain_load(0, load);
    load.delete();
    st = '0;
    st.col_en[1] = 1;
    st.col_bit[1] = 7;
    load[col1_committed] = st;
    st = '0;
    st.row_en[0] = 1;
    st.row_addr[0] = 40;
    load[row_replaced] = st;
    env.chain_load(1, load);

    // defects inside the committed spares
    map = env.fault_map(row_in_committed);
    void'(map.add_spare_row_cell(STUCK1, 0, 3, 9));
    map = env.fault_map(col0_committed);
    void'(map.add_spare_col_cell(STUCK1, 0, 12, 2));
    map = env.fault_map(only_col);
    void'(map.add_spare_col_cell(STUCK0, 0, 33, 1));
    map = env.fault_map(col1_committed);
    void'(map.add_spare_col_cell(STUCK1, 1, 50, 3));
    map = env.fault_map(row_replaced);
    for (int b = 0; b < 3; b++) void'(map.add_spare_row_cell(STUCK0, 0, 1, 10 + b));

    env.enable_only('{row_in_committed, col0_committed, only_col, col1_committed, row_replaced});
    run_and_check(CTRL_ALL);
    env.read_results();
    expect_result(env, row_in_committed, VERDICT_REPAIRED, 0, 4'b0000, 2'b01);
    expect_result(env, col0_committed, VERDICT_REPAIRED, 0, 4'b0000, 2'b10);
    expect_result(env, only_col, VERDICT_UNREPAIRABLE);
    expect_result(env, col1_committed, VERDICT_UNREPAIRABLE);
    expect_result(env, row_replaced, VERDICT_REPAIRED, 0, 4'b0010, 2'b00);

    // the replacement spare must supply the cell, above the committed one
    check_port(row_in_committed, "column 0 on bit 9", port_has_col(row_in_committed, 0, 9));
    check_port(col0_committed, "column 1 on bit 5", port_has_col(col0_committed, 1, 5));
    check_port(row_replaced, "row 1 on row 40", port_has_row(row_replaced, 1, 40));
  endtask

  function bit port_has_col(int num, int j, int b);
    tj_rport_t port = srams[num].repair_now;
    return port.rc_en[j] && int'(port.rc_bit[j]) == b;
  endfunction

  function bit port_has_row(int num, int i, int r);
    tj_rport_t port = srams[num].repair_now;
    return port.rr_en[i] && int'(port.rr_addr[i]) == r;
  endfunction

  function void check_port(int num, string what, bit ok);
    env.check(ok, $sformatf("memory %s: repair port lacks %s", tb_scoreboard::mem_name(num), what));
  endfunction
endclass

// RETRY ROUNDS
class test_dr3_retry extends tb_test;
  int rows_of_fail[3] = '{10, 20, 30};  // port rows with bit 9 failing

  virtual task body();
    int num = tb_env::number(1, 2);  // 256 x 33, key 0x05, three rows, two columns
    type_entry_t e = env.entry_of(num);
    tj_fault_map map;

    standard_setup();
    env.enable_only('{num});
    map = env.fault_map(num);
    foreach (rows_of_fail[k]) void'(map.add_cell(STUCK1, phys_row_of(e, rows_of_fail[k]), 1, 9));
    map.add_spare_col(e, STUCK0, 0, 1, 9);
    map.add_spare_col(e, STUCK0, 1, 1, 9);

    run_and_check(CTRL_ALL);
    env.read_results();
    expect_result(env, num, VERDICT_REPAIRED, 2, 4'b0111, 2'b00, 4'b0000, 2'b11);
  endtask
endclass

// LOCKED REGISTERS
class test_dr5_locks extends tb_test;
  virtual task body();
    int list[$];
    bit [31:0] original[bit [15:0]];
    bit [31:0] word;
    bit [15:0] locked[$];
    bit done;

    standard_setup(500);
    for (int c = 0; c < N_CLUSTERS; c++)
      for (int m = 0; m < N_MEMS; m++)
        if (env.entry_of(tb_env::number(c, m)).addr_bits <= 11) list.push_back(tb_env::number(c, m));
    env.enable_only(list);
    process::self().srandom(env.seed);
    foreach (list[k]) random_faults(list[k]);

    locked.push_back(REG_BUDGET);
    locked.push_back(REG_SEC_SPARE);
    locked.push_back(REG_SEC_ARRAY);
    locked.push_back(REG_SEC_VERIFY);
    locked.push_back(REG_POLICY);
    for (int k = 0; k < BACKGROUNDS; k++) begin
      locked.push_back(REG_BG_TILE + 16'(4 * k));
      locked.push_back(REG_BG_FLAGS + 16'(4 * k));
    end
    for (int k = 0; k < ELEMENTS; k++) locked.push_back(REG_ELEM + 16'(4 * k));
    for (int t = 0; t < TYPES; t++) begin
      locked.push_back(REG_TYPE_GEOM + 16'(8 * t));
      locked.push_back(REG_TYPE_AUX + 16'(8 * t));
    end
    foreach (locked[k]) begin
      env.apb.read(locked[k], word);
      original[locked[k]] = word;
    end

    foreach (srams[num]) srams[num].scramble_contents();
    build_model();
    model.predict_all(phase_sel(CTRL_ALL));
    env.start(CTRL_ALL);
    env.idle(30);

    // every locked register, a second START and a chain command while busy
    foreach (locked[k]) begin
      env.apb.write(locked[k], ~original[locked[k]] & legal_mask(locked[k]), 1);
      env.apb.read(REG_STATUS, word);
      if (!word[STATUS_BUSY]) begin
        env.fail($sformatf("run ended before the lock test reached 0x%04h; make the run longer", locked[k]));
        break;
      end
    end
    env.apb.write(REG_CTRL, CTRL_START | CTRL_ALL, 1);
    env.apb.read(REG_ERROR, word);
    env.check(word[3:0] == ERR_BUSY, $sformatf("ERROR code %0d after START while busy, expected %0d", word[3:0], ERR_BUSY));
    env.apb.read(REG_STATUS, word);
    env.check(word[STATUS_ERROR], "STATUS.error clear after START while busy");
    env.apb.write(REG_ERROR, 32'h0);
    env.apb.read(REG_ERROR, word);
    env.check(word[3:0] == ERR_NONE, $sformatf("ERROR code %0d after the clearing write", word[3:0]));
    env.apb.write(REG_CHAIN_CTRL, 32'h0, 1);
    env.apb.read(REG_STATUS, word);
    env.check(word[STATUS_BUSY], "run ended during the lock test");

    foreach (locked[k]) begin
      env.apb.read(locked[k], word);
      env.check(word == original[locked[k]], $sformatf("locked register 0x%04h changed to 0x%08h from 0x%08h", locked[k],
                                                     word, original[locked[k]]));
    end

    env.wait_done(2_000_000, done);
    if (done) check_results(CTRL_ALL);

    // unlocked again
    env.apb.write(REG_BUDGET, 32'd77);
    env.apb.read(REG_BUDGET, word);
    env.check(word[15:0] == 77, "BUDGET not writable after the run");
    env.set_budget(500);
  endtask

  // Writable bits of each register, so a refused write cannot hide behind a read-only bit.
  function bit [31:0] legal_mask(bit [15:0] addr);
    if (addr == REG_BUDGET) return 32'h0000_FFFF;
    if (addr inside {REG_SEC_SPARE, REG_SEC_ARRAY, REG_SEC_VERIFY}) return 32'h0000_1F1F;
    if (addr >= REG_BG_FLAGS && addr < REG_ELEM) return 32'h3;
    if (addr >= REG_TYPE_GEOM && addr < REG_ENABLE) return addr[2] ? 32'h00FF_07FF : 32'h1137_7FFF;
    return 32'hFFFF_FFFF;
  endfunction
endclass

// FUNCTIONAL BUSY
class test_dr10_busy extends tb_test;
  virtual task body();
    int num = tb_env::number(0, 2);
    int other = tb_env::number(1, 2);
    virtual tb_func_if func = func_vifs[num];
    bit [143:0] data;
    bit done;

    if (HAS_OPTIONS) begin
      // with fuses the loader has released every collar by the time boot ends
      check_released("after boot");
      check_status_repair_done(1);
    end else begin
      // busy from reset until RELEASE, and requests meanwhile never reach the memory
      foreach (func_vifs[n]) env.check(func_vifs[n].busy === 1'b1, $sformatf("memory %s not busy after reset",
                                                                            tb_scoreboard::mem_name(n)));
      env.check(env.sys.repair_done === 1'b0, "repair_done high after reset");
      srams[num].ops.delete();
      functional_write(func, 5, 144'h1234);
      functional_write(func, 6, 144'h5678);
      env.idle(10);
      env.check(srams[num].ops.size() == 0, $sformatf("%0d functional operations reached a busy memory",
                                                     srams[num].ops.size()));

      release_repair();
      check_released("after RELEASE");
      check_status_repair_done(1);
    end

    // functional traffic passes
    data = {16{9'h1a5}};
    functional_write(func, 77, data);
    functional_read(func, 77, int'(env.entry_of(num).latency), data & width_mask_of(env.entry_of(num)));

    // busy while in a group, free again after
    standard_setup();
    env.enable_only('{num});
    fork
      begin
        run_and_check(CTRL_ARRAY);
      end
      begin
        bit seen_busy = 0;
        while (!seen_busy) begin
          @(func.cb);
          if (srams[num].ops.size() != 0 && func.cb.busy === 1'b1) seen_busy = 1;
          if (srams[num].ops.size() != 0 && srams[num].ops[$].in_group && func.cb.busy !== 1'b1) begin
            env.fail("functional side not busy while the memory is in a group");
            break;
          end
        end
        env.check(func_vifs[other].busy === 1'b0, "a memory outside the group is busy");
      end
    join
    env.idle(3);
    env.check(func.busy === 1'b0, "busy after the run");

    // a clk reset brings busy back until the next RELEASE, or until boot ends
    if (HAS_OPTIONS) begin
      env.reset();
      check_released("after a second boot");
      return;
    end
    env.reset();
    env.check(func.busy === 1'b1 && env.sys.repair_done === 1'b0, "busy or repair_done wrong after a second reset");
    check_status_repair_done(0);
    release_repair();
    check_released("after the second RELEASE");
  endtask

  // RELEASE raises repair_done at once, and DN_RELEASE frees the collars once it has crossed
  // the downstream link and the cluster.
  task check_released(string when);
    int limit = 16 + env.stages_down();
    int waited = 0;
    bit any_busy = 1;
    while (any_busy && waited <= limit) begin
      any_busy = 0;
      foreach (func_vifs[n]) if (func_vifs[n].busy !== 1'b0) any_busy = 1;
      if (any_busy) begin
        env.idle(1);
        waited++;
      end
    end
    env.check(env.sys.repair_done === 1'b1, {"repair_done low ", when});
    foreach (func_vifs[n]) env.check(func_vifs[n].busy === 1'b0, $sformatf("memory %s still busy %0d cycles %s",
                                                                          tb_scoreboard::mem_name(n), limit, when));
    $display("[%0d] collars released %0d cycles %s", cycle, waited, when);
  endtask

  task check_status_repair_done(bit value);
    bit [31:0] word;
    env.apb.read(REG_STATUS, word);
    env.check(word[STATUS_REPAIR_DONE] == value, $sformatf("STATUS.repair_done %0d, expected %0d",
                                                           word[STATUS_REPAIR_DONE], value));
  endtask

  task functional_write(virtual tb_func_if func, int addr, bit [143:0] data);
    @(func.cb);
    func.ce <= 1;
    func.we <= 1;
    func.addr <= 13'(addr);
    func.wdata <= data;
    @(func.cb);
    func.ce <= 0;
    func.we <= 0;
  endtask

  // The read data must show up within a few cycles of the memory latency, since the collar may
  // register the functional path.
  task functional_read(virtual tb_func_if func, int addr, int latency, bit [143:0] expected);
    bit found = 0;
    @(func.cb);
    func.ce <= 1;
    func.we <= 0;
    func.addr <= 13'(addr);
    @(func.cb);
    func.ce <= 0;
    for (int k = 0; k < latency + 3 && !found; k++) begin
      @(func.cb);
      if ((func.cb.rdata & width_mask_of(env.entry_of(tb_env::number(0, 2)))) === expected) found = 1;
    end
    env.check(found, $sformatf("functional read of %0d never returned %h", addr, expected));
  endtask
endclass
