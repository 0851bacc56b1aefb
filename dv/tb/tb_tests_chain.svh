// CHAIN CAPTURE OF COMMITTED AND NEW SPARES
class test_chain_capture extends tb_test;
  int cluster = 1;

  virtual task body();
    int mixed = tb_env::number(1, 2);  // 256 x 33, committed row 0 and column 0
    int col_one = tb_env::number(1, 3);  // 256 x 33, committed column 1
    int no_free_row = tb_env::number(1, 0);  // 1,024 x 40, its only row and column 1 committed
    repair_state_t load[int];
    repair_state_t st;
    tj_fault_map map;
    type_entry_t e;

    standard_setup();

    // committed spares through the chain
    st = '0;
    st.row_en[0] = 1;
    st.row_addr[0] = 40;
    st.col_en[0] = 1;
    st.col_bit[0] = 5;
    load[mixed] = st;
    st = '0;
    st.col_en[1] = 1;
    st.col_bit[1] = 7;
    load[col_one] = st;
    st = '0;
    st.row_en[0] = 1;
    st.row_addr[0] = 20;
    st.col_en[1] = 1;
    st.col_bit[1] = 2;
    load[no_free_row] = st;
    env.chain_load(cluster, load);

    // faults that need new rows and columns
    e = env.entry_of(mixed);
    map = env.fault_map(mixed);
    map.add_column(e, STUCK1, 1, 20);
    void'(map.add_cell(STUCK0, phys_row_of(e, 12), 2, 3));
    e = env.entry_of(col_one);
    map = env.fault_map(col_one);
    map.add_column(e, STUCK0, 3, 30);
    e = env.entry_of(no_free_row);
    map = env.fault_map(no_free_row);
    void'(map.add_cell(STUCK1, phys_row_of(e, 7), 5, 30));

    env.enable_only('{mixed, col_one, no_free_row});
    run_and_check(CTRL_ALL);
    check_scenario();

    // all, new only, all again
    compare_capture(0);
    compare_capture(1);
    compare_capture(0);
  endtask

  // Without a committed and a new column side by side the captures prove little.
  function void check_scenario();
    int committed_cols = 0;
    int new_cols = 0;
    int new_rows = 0;
    for (int m = 0; m < N_MEMS; m++) begin
      repair_state_t fin = model.outcome[cluster][m].final_state;
      for (int j = 0; j < MAX_SPARE_COLS; j++)
        if (fin.col_en[j]) begin
          if (fin.col_committed[j]) committed_cols++;
          else new_cols++;
        end
      for (int i = 0; i < MAX_SPARE_ROWS; i++) if (fin.row_en[i] && !fin.row_committed[i]) new_rows++;
    end
    env.check(committed_cols > 0 && new_cols > 0 && new_rows > 0,
              $sformatf("model leaves %0d committed columns, %0d new columns and %0d new rows in cluster %0d",
                        committed_cols, new_cols, new_rows, cluster));
  endfunction

  task compare_capture(bit new_only);
    bit expected_stream[$];
    repair_state_t expected[int];
    repair_state_t seen[int];
    repair_state_t none[int];
    string what = new_only ? "OPEN_NEW" : "OPEN_ALL";

    model.cluster_chain(cluster, new_only, expected_stream);
    env.check(expected_stream.size() == env.chain_length(cluster),
              $sformatf("model chain of %0d bits, table gives %0d", expected_stream.size(), env.chain_length(cluster)));
    env.decode_chain(cluster, expected_stream, expected);
    env.chain_transfer(cluster, new_only ? 3'd1 : 3'd0, none, 0, seen);
    for (int m = 0; m < N_MEMS; m++) begin
      int num = tb_env::number(cluster, m);
      if (seen[num] != expected[num])
        env.fail($sformatf("%s: memory %s chain reads%s, model%s", what, tb_scoreboard::mem_name(num),
                           tb_env::state_text(seen[num]), tb_env::state_text(expected[num])));
    end

    // CLOSE leaves the active registers alone
    for (int m = 0; m < N_MEMS; m++) begin
      int num = tb_env::number(cluster, m);
      repair_state_t port = env.port_state(num);
      if (port != tb_env::spares_only(env.active_of(num)))
        env.fail($sformatf("memory %s repair port%s after %s and CLOSE, expected%s", tb_scoreboard::mem_name(num),
                           tb_env::state_text(port), what, tb_env::state_text(env.active_of(num))));
    end
  endtask
endclass

// REFUSED AND FAILED CHAIN COMMANDS
class test_chain_errors extends tb_test;
  int cluster = 1;

  virtual task body();
    repair_state_t load[int];
    repair_state_t st;
    bit in_stream[$];
    bit [31:0] status;
    bit [31:0] held_ctrl;
    bit [31:0] held_data;
    bit [31:0] word;
    int length = env.chain_length(cluster);

    // UPDATE with no chain open
    env.chain_command(0, 4);
    env.apb.read(REG_CHAIN_CTRL, status);
    env.check(status[2] && !status[1], $sformatf("CHAIN_CTRL 0x%08h after UPDATE with no chain open", status));
    env.apb.read(REG_ERROR, word);
    env.check(word[3:0] == ERR_CHAIN, $sformatf("ERROR %0d after UPDATE with no chain open, expected %0d", word[3:0],
                                                ERR_CHAIN));
    env.chain_command(0, 5);
    env.apb.read(REG_CHAIN_CTRL, status);
    env.check(status[2], "CLOSE cleared the chain error");
    env.chain_command(0, 2);
    env.apb.read(REG_CHAIN_CTRL, status);
    env.check(!status[2] && status[1], $sformatf("CHAIN_CTRL 0x%08h after OPEN, expected open without error", status));
    env.chain_command(0, 5);
    env.apb.write(REG_ERROR, 32'h0);

    // image for cluster 1
    st = '0;
    st.row_en[1] = 1;
    st.row_addr[1] = 45;
    st.col_en[1] = 1;
    st.col_bit[1] = 31;
    load[tb_env::number(cluster, 2)] = st;
    st = '0;
    st.col_en[0] = 1;
    st.col_bit[0] = 39;
    load[tb_env::number(cluster, 0)] = st;
    env.encode_chain(cluster, load, in_stream);

    // refused commands in the middle of an open load
    env.chain_command(cluster, 2);
    shift_word(in_stream, 0);
    env.apb.read(REG_CHAIN_CTRL, held_ctrl);
    env.apb.read(REG_CHAIN_DATA, held_data);
    for (int target = 0; target <= N_CLUSTERS; target++)
      for (int command = 6; command <= 7; command++) refused(32'(command) | (32'(target) << 8), held_ctrl, held_data);
    if (N_CLUSTERS < MAX_CLUSTERS) refused(32'h2 | (32'(N_CLUSTERS) << 8), held_ctrl, held_data);
    env.apb.read(REG_ERROR, word);
    env.check(word[3:0] == ERR_NONE, $sformatf("ERROR %0d after refused chain commands", word[3:0]));

    // the load goes on as if nothing had been written
    for (int k = 32; k < length; k += 32) shift_word(in_stream, k);
    env.chain_command(cluster, 4);
    env.apb.read(REG_CHAIN_CTRL, status);
    env.check(!status[2] && !status[1], $sformatf("CHAIN_CTRL 0x%08h after the update", status));
    for (int m = 0; m < N_MEMS; m++) begin
      int num = tb_env::number(cluster, m);
      repair_state_t want = load.exists(num) ? load[num] : '0;
      repair_state_t port = env.port_state(num);
      want.row_committed = want.row_en;
      want.col_committed = want.col_en;
      want = state_clean(env.entry_of(num), want);
      env.active[num] = want;
      if (port != tb_env::spares_only(want))
        env.fail($sformatf("memory %s repair port%s after the update, expected%s", tb_scoreboard::mem_name(num),
                           tb_env::state_text(port), tb_env::state_text(want)));
    end
  endtask

  task shift_word(bit in_stream[$], int k);
    bit [31:0] data = '0;
    for (int b = 0; b < 32 && k + b < in_stream.size(); b++) data[b] = in_stream[k+b];
    env.chain_command(cluster, -1, data);
  endtask

  task refused(bit [31:0] command, bit [31:0] held_ctrl, bit [31:0] held_data);
    bit slverr;
    bit [31:0] word;
    env.apb.write_status(REG_CHAIN_CTRL, command, slverr);
    env.check(slverr, $sformatf("CHAIN_CTRL write 0x%08h completed without PSLVERR", command));
    env.apb.read(REG_CHAIN_CTRL, word);
    env.check(word == held_ctrl, $sformatf("CHAIN_CTRL 0x%08h after refused write 0x%08h, was 0x%08h", word, command,
                                        held_ctrl));
    env.apb.read(REG_CHAIN_DATA, word);
    env.check(word == held_data, $sformatf("CHAIN_DATA 0x%08h after refused write 0x%08h, was 0x%08h", word,
                                             command, held_data));
  endtask
endclass
