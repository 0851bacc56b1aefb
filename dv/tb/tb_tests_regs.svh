// REGISTER ACCESS RULES
class test_regs_access extends tb_test;
  bit [15:0] left_out[$] = '{16'h0400, 16'h0404, 16'h0500, 16'h0504};  // fuse and diagnosis

  virtual task body();
    bit [31:0] word;
    bit [31:0] expected;
    bit [15:0] read_only[$] = '{REG_ID, REG_BUILD, REG_STATUS, REG_POWER, REG_CYCLES, REG_LINK_READY, REG_LINK_FAULT,
                                REG_LINK_STATUS, result_addr(0, 0)};
    bit [15:0] unmapped[$] = '{16'h0180, 16'h0308, 16'h0800, 16'hF000};
    bit done;

    // identity
    env.apb.read(REG_ID, word);
    env.check(word == 32'h544A_0100, $sformatf("ID 0x%08h", word));
    expected = '0;
    expected[2:0] = HAS_OPTIONS ? 3'b111 : 3'b000;
    expected[12:8] = 5'(N_CLUSTERS - 1);
    expected[20:16] = 5'(N_MEMS - 1);
    env.apb.read(REG_BUILD, word);
    env.check(word == expected, $sformatf("BUILD 0x%08h, expected 0x%08h", word, expected));

    // refused accesses
    foreach (read_only[k]) env.apb.write(read_only[k], 32'h1, 1);
    foreach (unmapped[k]) begin
      env.apb.read(unmapped[k], word, 1);
      env.apb.write(unmapped[k], 32'h1, 1);
    end
    if (N_MEMS < MAX_MEMS) env.apb.read(result_addr(0, N_MEMS), word, 1);
    if (N_CLUSTERS < MAX_CLUSTERS) begin
      env.apb.read(result_addr(N_CLUSTERS, 0), word, 1);
      env.apb.write(REG_ENABLE + 16'(4 * N_CLUSTERS), 32'h1, 1);
    end

    // left-out fuse and diagnosis registers read zero and refuse writes
    if (!HAS_OPTIONS) begin
      foreach (left_out[k]) begin
        env.apb.read(left_out[k], word);
        env.check(word == 0, $sformatf("left-out register 0x%04h reads 0x%08h", left_out[k], word));
        env.apb.write(left_out[k], 32'hFFFF_FFFF, 1);
      end
    end
    env.apb.write(REG_CTRL, 32'h1000);
    env.apb.read(REG_CTRL, word);
    env.check(word[12] == HAS_OPTIONS, $sformatf("CTRL.DIAG reads %0b in the %s build", word[12], BUILD));
    env.apb.write(REG_CTRL, 32'h0000);

    // byte strobes
    env.apb.write(REG_BUDGET, 32'h0000_1234);
    env.apb.write(REG_BUDGET, 32'h0000_ABCD, 0, 4'b0001);
    env.apb.read(REG_BUDGET, word);
    env.check(word[15:0] == 16'h12CD, $sformatf("BUDGET 0x%04h after a low-byte write, expected 0x12cd", word[15:0]));

    // configuration errors refuse START
    env.load_program(tb_program::standard());
    env.set_budget(1000);
    env.apb.write(REG_SEC_ARRAY, 32'h0000_0309);
    refused_start("array section with first above last");
    env.load_program(tb_program::standard());
    env.apb.write(REG_ELEM + 16'(4 * 10), 32'h8000_0000);
    refused_start("pause of zero cycles in the verify section");
    env.load_program(tb_program::standard());
    env.apb.write(REG_ELEM + 16'(4 * 4), 32'h0000_0000);
    refused_start("march element with no operations");
    env.load_program(tb_program::standard());
    begin
      type_entry_t e = env.types[type_of(0, 0)];
      type_entry_t broken = e;
      broken.latency = 0;
      env.write_type(type_of(0, 0), broken);
      refused_start("type entry with read latency 0");
      env.write_type(type_of(0, 0), e);
    end
    env.apb.write(REG_ERROR, 32'h0);

    // done interrupt
    env.apb.write(REG_IRQ_EN, 32'h1);
    env.enable_only('{tb_env::number(0, 0)});
    env.check(env.sys.irq === 1'b0, "irq high before the run");
    run_and_check(CTRL_ARRAY);
    env.idle(2);
    env.check(env.sys.irq === 1'b1, "no irq at done");
    env.apb.read(REG_IRQ_STATUS, word);
    env.check(word[0], "IRQ_STATUS.done clear at done");
    env.apb.write(REG_IRQ_STATUS, 32'h1);
    env.idle(2);
    env.apb.read(REG_IRQ_STATUS, word);
    env.check(!word[0] && env.sys.irq === 1'b0, "irq not cleared by writing one to IRQ_STATUS.done");
    env.apb.read(REG_CYCLES, word);
    env.check(word != 0, "CYCLES zero after a run");

    if (N_CLUSTERS > 1) link_refusals();
  endtask

  // REQUESTS TO A CLUSTER WHOSE LINK IS DOWN
  // The upstream half of cluster 1 is cut before a reset of the hub alone, so its link never
  // comes up. Requests for it are refused at once, and cluster 0 is served as usual.
  task link_refusals();
    bit [31:0] word;
    int down = N_CLUSTERS - 1;

    env.links.up_drop[down] = 1'b1;
    env.drive_reset(BLOCK_HUB, 0, 1'b0);
    env.idle(3);
    env.drive_reset(BLOCK_HUB, 0, 1'b1);
    env.idle(LINK_DRAIN + 4 * LINK_RETRY);
    env.check(!tb_link_pkg::ready[down] && tb_link_pkg::ready[0], "link states not as cut for the refusal test");
    env.apb.read(REG_LINK_READY, word);
    env.check(word == 32'(((64'd1 << N_CLUSTERS) - 1) & ~(64'd1 << down)),
              $sformatf("LINK_READY 0x%08h with the link of cluster %0d cut", word, down));

    env.apb.read(result_addr(down, 0), word, 1);
    env.check_waits("refused RESULT read", 2);
    expect_error(ERR_LINK, "a RESULT read of a cluster whose link is down");
    env.apb.read(result_addr(0, 0), word);
    expect_error(ERR_NONE, "a RESULT read of a cluster whose link is up");
    if (!HAS_OPTIONS) begin
      // with fuses the loader waits for the link and the busy refusal comes first
      env.apb.write(REG_CHAIN_CTRL, 32'h2 | (32'(down) << 8), 1);
      env.check_waits("refused chain write", 2);
      expect_error(ERR_LINK, "a CHAIN_CTRL write to a cluster whose link is down");
      env.load_program(tb_program::standard());
      env.set_budget(1000);
      env.apb.write(REG_CTRL, CTRL_START | CTRL_ARRAY, 1);
      expect_error(ERR_LINK, "START while a link is down");
      env.apb.read(REG_STATUS, word);
      env.check(!word[STATUS_BUSY], "a run started while a link was down");
    end

    // once the cut is mended the next DN_SYNC brings the link up
    env.links.up_drop[down] = 1'b0;
    env.wait_ready();
    env.apb.read(result_addr(down, 0), word);
    expect_error(ERR_NONE, "a RESULT read after the link came up");

    // a reset of that cluster alone is seen as UP_HELLO on a ready link
    env.pulse_reset(BLOCK_CLUSTER, down, 0, 3);
    env.idle(40);
    env.wait_ready();
    env.apb.read(REG_ERROR, word);
    env.check(word[3:0] == ERR_LINK, $sformatf("ERROR %0d after a reset of cluster %0d alone, expected %0d", word[3:0],
                                               down, ERR_LINK));
    env.apb.write(REG_ERROR, 32'h0);
    env.apb.read(REG_LINK_FAULT, word);
    env.check(word == 32'(64'd1 << down), $sformatf("LINK_FAULT 0x%08h after a reset of cluster %0d alone", word, down));
    env.apb.read(REG_LINK_STATUS + 16'(4 * down), word);
    env.check(word[0] && word[2], $sformatf("LINK_STATUS[%0d] 0x%04h after its reset, expected ready and fault", down,
                                            word[15:0]));
  endtask

  task expect_error(error_e code, string what);
    bit [31:0] word;
    env.apb.read(REG_ERROR, word);
    env.check(word[3:0] == code, $sformatf("ERROR %0d after %s, expected %0d", word[3:0], what, code));
    env.apb.write(REG_ERROR, 32'h0);
  endtask

  task refused_start(string why);
    bit [31:0] word;
    env.apb.write(REG_ERROR, 32'h0);
    env.apb.write(REG_CTRL, CTRL_START | CTRL_ALL, 1);
    env.idle(5);
    env.apb.read(REG_STATUS, word);
    env.check(!word[STATUS_BUSY], $sformatf("run started with %s", why));
    env.apb.read(REG_ERROR, word);
    env.check(word[3:0] == ERR_CONFIG, $sformatf("ERROR %0d after START with %s, expected %0d", word[3:0], why,
                                                 ERR_CONFIG));
  endtask
endclass

// CHAIN LENGTH MISMATCH
class test_chain_mismatch extends tb_test;
  virtual task body();
    int num = tb_env::number(0, 2);
    int t = type_of(0, 2);
    type_entry_t e = env.types[t];
    type_entry_t wrong = e;
    repair_state_t load[int];
    repair_state_t seen[int];
    repair_state_t st = '0;
    bit in_stream[$];
    bit [31:0] word;
    int length;

    // a table entry with one spare row fewer than the collars hold
    wrong.spare_rows = e.spare_rows - 1;
    env.write_type(t, wrong);
    length = env.chain_length(0);
    st.row_en[0] = 1;
    st.row_addr[0] = 9;
    load[num] = st;
    env.encode_chain(0, load, in_stream);
    env.chain_command(0, 2);
    env.apb.read(REG_CHAIN_CTRL, word);
    env.check(int'(word[27:16]) == length, $sformatf("chain length %0d with the edited table, expected %0d",
                                                     word[27:16], length));
    for (int k = 0; k < length; k += 32) begin
      bit [31:0] data = '0;
      for (int b = 0; b < 32 && k + b < length; b++) data[b] = in_stream[k+b];
      env.chain_command(0, -1, data);
    end
    env.chain_command(0, 4);
    env.apb.read(REG_CHAIN_CTRL, word);
    env.check(word[2], "no chain error with a table that disagrees with the collars");
    env.apb.read(REG_ERROR, word);
    env.check(word[3:0] == ERR_CHAIN, $sformatf("ERROR %0d after the failed update, expected %0d", word[3:0], ERR_CHAIN));
    for (int m = 0; m < N_MEMS; m++)
      env.check(env.port_state(tb_env::number(0, m)) == '0, $sformatf("memory 0.%0d updated despite the chain error", m));

    // with the table restored the same image loads
    env.write_type(t, e);
    env.apb.write(REG_ERROR, 32'h0);
    env.chain_load(0, load);
    env.check(env.port_state(num) == tb_env::spares_only(st), $sformatf("memory 0.2 port%s after a good load",
                                                                          tb_env::state_text(env.port_state(num))));
    env.chain_read(0, seen);
    env.check(seen[num] == tb_env::spares_only(st), $sformatf("memory 0.2 chain reads%s", tb_env::state_text(seen[num])));

    // the committed row must now hold through a run
    standard_setup();
    env.enable_only('{num});
    void'(env.fault_map(num).add_cell(STUCK1, phys_row_of(e, 9), 1, 4));
    run_and_check(CTRL_ALL);
  endtask
endclass
