// DIAGNOSIS REGISTERS
localparam bit [15:0] REG_DIAG_CTRL = 16'h0500;
localparam bit [15:0] REG_DIAG_COUNT = 16'h0504;
localparam bit [15:0] REG_DIAG_OVERFLOW = 16'h0508;
localparam bit [15:0] REG_DIAG_INDEX = 16'h050C;
localparam bit [15:0] REG_DIAG_DATA = 16'h0510;
localparam bit [15:0] REG_DIAG_COLLIDE = 16'h0528;
localparam bit [31:0] CTRL_DIAG = 32'h1000;

// DIAGNOSIS TEST BASE
// Runs with DIAG set are checked by verdict and by log, not cycle by cycle, because the
// march engine may hold in a diagnosis group.
class tb_diag_test extends tb_tap_test;
  tj_diag_model expected = new();
  tj_log_entry_t log[$];
  longint unsigned log_overflow;
  longint unsigned log_collide;

  // READOUT
  task read_entry_apb(int index, output bit [31:0] words[LOG_WORDS]);
    env.apb.write(REG_DIAG_INDEX, 32'(index));
    for (int k = 0; k < LOG_WORDS; k++) env.apb.read(REG_DIAG_DATA + 16'(4 * k), words[k]);
  endtask

  task read_entry_tap(int index, output bit [31:0] words[LOG_WORDS]);
    jtag.write(REG_DIAG_INDEX, 32'(index));
    for (int k = 0; k < LOG_WORDS; k++) jtag.read(REG_DIAG_DATA + 16'(4 * k), words[k]);
  endtask

  task read_log();
    bit [31:0] word;
    bit [31:0] words[LOG_WORDS];
    int count;

    env.apb.read(REG_DIAG_COUNT, word);
    count = int'(word[9:0]);
    env.check(word[31:10] == 0 && count <= LOG_ENTRIES, $sformatf("DIAG_COUNT 0x%08h", word));
    env.apb.read(REG_DIAG_OVERFLOW, word);
    log_overflow = word;
    env.apb.read(REG_DIAG_COLLIDE, word);
    log_collide = word;
    log.delete();
    for (int i = 0; i < count && i < LOG_ENTRIES; i++) begin
      read_entry_apb(i, words);
      env.check(words[0][15:12] == 0 && words[0][31:29] == 0 && words[5][31:16] == 0,
                $sformatf("entry %0d has bits set outside its fields: 0x%08h 0x%08h", i, words[0], words[5]));
      log.push_back(tj_diag_model::entry_of(words));
    end
    if (count < LOG_ENTRIES) begin
      read_entry_apb(count, words);
      foreach (words[k])
        env.check(words[k] == 0, $sformatf("DIAG_DATA[%0d] of entry %0d at DIAG_COUNT reads 0x%08h", k, count,
                                           words[k]));
    end
  endtask

  // RUN
  // Every memory's result must match the model; the active registers follow the model.
  task diag_run(bit [31:0] phases, output bit done, input bit diag = 1);
    foreach (srams[num]) srams[num].scramble_contents();
    build_model();
    model.predict_all(phase_sel(phases));
    foreach (srams[num]) srams[num].ops.delete();
    env.run_start = cycle;
    env.apb.write(REG_CTRL, CTRL_START | (phases & CTRL_ALL) | (diag ? CTRL_DIAG : 32'h0));
    env.wait_done(4_000_000, done);
    if (!done) return;
    for (int c = 0; c < N_CLUSTERS; c++)
      for (int m = 0; m < N_MEMS; m++) begin
        int num = tb_env::number(c, m);
        tj_mem_outcome out = model.outcome[c][m];
        mem_result_t seen;
        env.read_result(num, seen);
        env.check(seen == out.result, $sformatf("memory %s result %s retries %0d, model %s retries %0d",
                                                tb_scoreboard::mem_name(num), seen.verdict.name(), seen.retries,
                                                out.result.verdict.name(), out.result.retries));
        env.active[num] = out.final_state;
      end
  endtask

  // EXPECTED LOG
  // Memories are added in the order their first word shows in the log from entry from, then
  // any memory with words that never showed, so a missing memory is caught too.
  function void expect_run(int from);
    bit listed[int];
    int order[$];
    for (int i = from; i < log.size(); i++)
      if (!listed.exists(log[i].number)) begin
        listed[log[i].number] = 1;
        order.push_back(log[i].number);
      end
    for (int c = 0; c < N_CLUSTERS; c++)
      for (int m = 0; m < N_MEMS; m++) begin
        int num = tb_env::number(c, m);
        tj_log_entry_t words[$];
        if (listed.exists(num) || model.outcome[c][m] == null) continue;
        tj_diag_model::memory_words(model.outcome[c][m], words);
        if (words.size() != 0) order.push_back(num);
      end
    foreach (order[k])
      if (model.outcome[order[k]/MAX_MEMS][order[k]%MAX_MEMS] != null)
        expected.add_memory(model.outcome[order[k]/MAX_MEMS][order[k]%MAX_MEMS]);
      else env.fail($sformatf("log holds memory %0d, which did not run", order[k]));
  endfunction

  function void compare_log(string when);
    int shown = 0;
    env.check(log.size() == expected.entries.size(), $sformatf("%s: DIAG_COUNT %0d, model %0d", when, log.size(),
                                                              expected.entries.size()));
    env.check(log_overflow == expected.overflow, $sformatf("%s: DIAG_OVERFLOW %0d, model %0d", when, log_overflow,
                                                          expected.overflow));
    env.check(log_collide == 0, $sformatf("%s: DIAG_COLLIDE %0d in a diagnosis run", when, log_collide));
    for (int i = 0; i < log.size() && i < expected.entries.size(); i++) begin
      tj_log_entry_t seen = log[i];
      tj_log_entry_t want = expected.entries[i];
      if (seen.number == want.number && seen.phase == want.phase && seen.addr == want.addr && seen.vec == want.vec)
        continue;
      if (shown++ < 5)
        env.fail($sformatf("%s: entry %0d is %s, model %s", when, i, tj_diag_model::entry_text(seen),
                           tj_diag_model::entry_text(want)));
    end
  endfunction

  task clear_log();
    env.apb.write(REG_DIAG_CTRL, 32'h1);
    expected.clear();
  endtask

  // A data bit stuck at one in every word of a memory, so every read of zero fails.
  function void stuck_bit(int num, int bit_index);
    tj_fault_map map = env.fault_map(num);
    type_entry_t e = env.entry_of(num);
    for (int col = 0; col < mux_count(e); col++) map.add_column(e, STUCK1, col, bit_index);
  endfunction

  // Fast-column program: array and verify are W0, the read elements given, W1 and R1.
  function tb_program column_program(int reads_per_word[$]);
    tb_program p = new();
    int next = 0;
    p.bg[0] = '{invert_odd_col: 1'b0, invert_odd_row: 1'b0, tile: 32'h0000_0000};
    p.elem[next++] = tb_program::march(0, 1, 0, '{OP_W0});
    foreach (reads_per_word[k]) begin
      march_op_e ops[$];
      repeat (reads_per_word[k]) ops.push_back(OP_R0);
      p.elem[next++] = tb_program::march(k % 2, 1, 0, ops);
    end
    p.elem[next++] = tb_program::march(1, 1, 0, '{OP_W1});
    p.elem[next++] = tb_program::march(0, 1, 0, '{OP_R1});
    p.set_section(SEC_SPARE, 0, 1);
    p.set_section(SEC_ARRAY, 0, next - 1);
    p.set_section(SEC_VERIFY, 0, next - 1);
    return p;
  endfunction

  function int array_words(int num);
    tj_mem_outcome out = model.outcome[num/MAX_MEMS][num%MAX_MEMS];
    int count = 0;
    foreach (out.fails[n]) if (out.fails[n].phase == FAIL_ARRAY) count++;
    return count;
  endfunction
endclass

// LOG ORDER
// Random faults on several memories, every phase, log against the model word by word.
class test_diag_order extends tb_diag_test;
  virtual task body();
    int list[$];
    bit done;
    process::self().srandom(env.seed);
    standard_setup();
    open_tap();
    clear_log();
    pick_memories(5, list);
    env.enable_only(list);
    foreach (list[k]) random_faults(list[k]);
    diag_run(CTRL_ALL, done);
    if (!done) return;
    read_log();
    expect_run(0);
    compare_log("random faults");
    env.check(expected.received > 0, "no failing word in the whole run");
    close_tap();
  endtask
endclass

// FAILING COLUMN
// A data bit stuck in every word of two 256-word memories, walked fast-column by a single-read
// element: a failing word on every cycle of that element, 512 words in all, so the log is
// exactly full with no overflow.
class test_diag_column extends tb_diag_test;
  virtual task body();
    int list[$];
    bit done;
    process::self().srandom(env.seed);
    env.set_budget(1000);
    env.load_program(column_program('{1}));
    open_tap();
    clear_log();
    for (int c = 0; c < N_CLUSTERS && list.size() < 2; c++)
      for (int m = 0; m < N_MEMS && list.size() < 2; m++) begin
        int num = tb_env::number(c, m);
        type_entry_t e = env.entry_of(num);
        if (e.addr_bits == 8 && e.spare_cols != 0 && (list.size() == 0 || c != list[0] / MAX_MEMS)) list.push_back(num);
      end
    env.enable_only(list);
    foreach (list[k]) stuck_bit(list[k], $urandom_range(int'(env.entry_of(list[k]).width) - 1));
    diag_run(CTRL_ALL, done);
    if (!done) return;
    foreach (list[k])
      env.check(array_words(list[k]) == 256, $sformatf("model gives memory %s %0d array words, expected one per word",
                                                        tb_scoreboard::mem_name(list[k]), array_words(list[k])));
    read_log();
    expect_run(0);
    compare_log("failing column");
    env.check(log.size() == LOG_ENTRIES && log_overflow == 0, $sformatf("log holds %0d words, overflow %0d",
                                                                       log.size(), log_overflow));
    close_tap();
  endtask
endclass

// OVERFLOW
// 768 array words from one memory: 512 stored and 256 counted. A second run without a clear
// only counts, and DIAG_CLEAR empties the log and zeroes the counters.
class test_diag_overflow extends tb_diag_test;
  virtual task body();
    int num = -1;
    bit done;
    bit [31:0] word;
    process::self().srandom(env.seed);
    env.set_budget(1000);
    env.load_program(column_program('{1, 2}));
    open_tap();
    clear_log();
    for (int n = 0; n < N_CLUSTERS * MAX_MEMS && num < 0; n++)
      if (n % MAX_MEMS < N_MEMS && env.entry_of(n).addr_bits == 8 && env.entry_of(n).spare_cols != 0) num = n;
    env.enable_only('{num});
    stuck_bit(num, $urandom_range(int'(env.entry_of(num).width) - 1));
    if ($urandom_range(1) && env.entry_of(num).spare_rows != 0)
      void'(env.fault_map(num).add_spare_row_cell(STUCK1, $urandom_range(env.entry_of(num).spare_rows - 1),
                                                  $urandom_range(mux_count(env.entry_of(num)) - 1),
                                                  $urandom_range(int'(env.entry_of(num).width) - 1)));

    for (int run = 0; run < 2; run++) begin
      diag_run(CTRL_ALL, done);
      if (!done) return;
      read_log();
      expect_run(run == 0 ? 0 : LOG_ENTRIES);
      compare_log($sformatf("run %0d past the end of the log", run));
    end
    env.check(expected.overflow > LOG_ENTRIES, $sformatf("model overflow %0d after two runs", expected.overflow));

    clear_log();
    read_log();
    compare_log("after DIAG_CLEAR");
    env.apb.read(REG_DIAG_OVERFLOW, word);
    env.check(word == 0, $sformatf("DIAG_OVERFLOW %0d after DIAG_CLEAR", word));
    close_tap();
  endtask
endclass

// UNREPAIRABLE MEMORY
// More failing rows and bits than the spares cover, so every sub-analyzer fails early in the
// array pass. Diagnosis disables early exit, so every later word is logged too.
class test_diag_unrepairable extends tb_diag_test;
  virtual task body();
    int list[$];
    int num;
    bit done;
    type_entry_t e;
    tj_mem_outcome out;
    process::self().srandom(env.seed);
    standard_setup();
    open_tap();
    clear_log();
    pick_memories(2, list);
    num = list[0];
    e = env.entry_of(num);
    env.enable_only(list);
    for (int k = 0; k <= int'(e.spare_rows) + int'(e.spare_cols); k++)
      void'(env.fault_map(num).add_cell(STUCK1, k * 3 % row_count(e), $urandom_range(mux_count(e) - 1),
                                        k % int'(e.width)));
    random_faults(list[1]);
    diag_run(CTRL_ALL, done);
    if (!done) return;
    out = model.outcome[num/MAX_MEMS][num%MAX_MEMS];
    env.check(out.verdict == VERDICT_UNREPAIRABLE, $sformatf("model verdict %s", out.verdict.name()));
    env.check(out.all_failed_after.size() > 0 && out.all_failed_after[0] > 0 &&
              out.all_failed_after[0] < array_words(num),
              $sformatf("early exit would not cut the log: %0d array words, every sub-analyzer failed after %0d",
                        array_words(num), out.all_failed_after.size() > 0 ? out.all_failed_after[0] : -1));
    read_log();
    expect_run(0);
    compare_log("unrepairable memory");
    close_tap();
  endtask
endclass

// CLEAR AND READOUT
// START does not clear the log, a run without DIAG adds nothing, DIAG_CLEAR over APB and over
// REGACC empties it, and entries read over APB and over REGACC agree.
class test_diag_clear extends tb_diag_test;
  virtual task body();
    int list[$];
    bit done;
    bit [31:0] word;
    bit [31:0] apb_words[LOG_WORDS];
    bit [31:0] tap_words[LOG_WORDS];
    int stored;
    process::self().srandom(env.seed);
    standard_setup();
    open_tap();
    clear_log();
    pick_memories(2, list);
    env.enable_only(list);
    foreach (list[k]) begin
      random_faults(list[k]);
      void'(env.fault_map(list[k]).add_cell(STUCK0, 1, 0, 0));
    end

    // two runs accumulate
    diag_run(CTRL_ALL, done);
    if (!done) return;
    read_log();
    expect_run(0);
    compare_log("first run");
    stored = log.size();
    diag_run(CTRL_ALL, done);
    if (!done) return;
    read_log();
    expect_run(stored);
    compare_log("second run without a clear");

    // a run without DIAG sends nothing to the log
    diag_run(CTRL_ALL, done, 0);
    if (!done) return;
    read_log();
    compare_log("run without DIAG");

    // readout over REGACC against APB, counters included
    tap_expect(REG_DIAG_COUNT, log.size(), "DIAG_COUNT");
    tap_expect(REG_DIAG_OVERFLOW, 32'(log_overflow), "DIAG_OVERFLOW");
    tap_expect(REG_DIAG_COLLIDE, 32'(log_collide), "DIAG_COLLIDE");
    for (int n = 0; n < 3 && log.size() > 0; n++) begin
      int index = n == 0 ? 0 : n == 1 ? log.size() - 1 : $urandom_range(log.size() - 1);
      read_entry_tap(index, tap_words);
      read_entry_apb(index, apb_words);
      for (int k = 0; k < LOG_WORDS; k++)
        env.check(tap_words[k] == apb_words[k] && apb_words[k] == tj_diag_model::data_word(expected.entries[index], k),
                  $sformatf("entry %0d word %0d: REGACC 0x%08h, APB 0x%08h, model 0x%08h", index, k, tap_words[k],
                            apb_words[k], tj_diag_model::data_word(expected.entries[index], k)));
    end
    jtag.write(REG_DIAG_INDEX, 32'hFFFF_FFFF);
    apb_expect(REG_DIAG_INDEX, 32'h1FF, "DIAG_INDEX after writing every bit");

    // refused writes carry no ERROR code
    env.apb.write(REG_DIAG_COUNT, 32'h1, 1);
    env.apb.write(REG_DIAG_DATA, 32'h1, 1);
    env.apb.write(16'h052C, 32'h1, 1);
    jtag.write(REG_DIAG_OVERFLOW, 32'h1, 1);
    apb_expect(REG_ERROR, 32'h0, "ERROR after refused diagnosis writes");

    // clear over REGACC, then a run fills from entry 0
    jtag.write(REG_DIAG_CTRL, 32'h1);
    expected.clear();
    read_log();
    compare_log("after DIAG_CLEAR over REGACC");
    diag_run(CTRL_ALL, done);
    if (!done) return;
    read_log();
    expect_run(0);
    compare_log("run after the clear");
    close_tap();
  endtask
endclass

// LIVE READS AND CLEAR
// Two memories run in diagnosis while entries are read as they arrive, each against the model.
// DIAG_CLEAR then lands in the middle of the word stream, so the log must end as an exact tail
// of the model's words, with nothing lost or stored twice.
class test_diag_live extends tb_diag_test;
  // One entry read takes about 90 cycles. A stuck cell in every eighth row of one mux column,
  // read six times in a row by each of five elements, gives 240 words per memory at about one
  // word in 32 cycles, so the log grows by about three entries per read.
  localparam int READS_PER_WORD = 6;
  localparam int READ_ELEMENTS = 5;
  localparam int ROW_STEP = 8;

  virtual task body();
    int list[$];
    int reads[$];
    tj_log_entry_t words[$];
    bit done;
    bit cleared;
    int live_reads;
    int cut;
    process::self().srandom(env.seed);
    env.set_budget(1000);
    repeat (READ_ELEMENTS) reads.push_back(READS_PER_WORD);
    env.load_program(column_program(reads));
    open_tap();
    clear_log();
    for (int c = 0; c < N_CLUSTERS && list.size() < 2; c++)
      for (int m = 0; m < N_MEMS && list.size() < 2; m++) begin
        int num = tb_env::number(c, m);
        if (env.entry_of(num).addr_bits == 8 && env.entry_of(num).spare_cols != 0) list.push_back(num);
      end
    env.enable_only(list);
    foreach (list[k]) begin
      tj_fault_map map = env.fault_map(list[k]);
      type_entry_t e = env.entry_of(list[k]);
      int bit_index = $urandom_range(int'(e.width) - 1);
      for (int row = 0; row < row_count(e); row += ROW_STEP) void'(map.add_cell(STUCK1, row, 0, bit_index));
    end

    // words of both memories in launch order, which the log shows first
    foreach (srams[num]) srams[num].scramble_contents();
    build_model();
    model.predict_all(phase_sel(CTRL_ALL));
    foreach (srams[num]) srams[num].ops.delete();
    env.run_start = cycle;
    env.apb.write(REG_CTRL, CTRL_START | CTRL_ALL | CTRL_DIAG);

    fork
      env.wait_done(4_000_000, done);
      begin
        // newest entry read while words are stored, then a clear after the first 100
        int threshold = $urandom_range(60, 140);
        while (!cleared) begin
          bit [31:0] word;
          bit [31:0] data[LOG_WORDS];
          int count;
          env.apb.read(REG_DIAG_COUNT, word);
          count = int'(word[9:0]);
          if (count > 0 && count < 256) begin
            read_entry_apb(count - 1, data);
            if (words.size() == 0) begin
              tj_diag_model::memory_words(model.outcome[list[0]/MAX_MEMS][list[0]%MAX_MEMS], words);
              if (tj_diag_model::entry_of(data).number != list[0]) begin
                list.reverse();
                tj_diag_model::memory_words(model.outcome[list[0]/MAX_MEMS][list[0]%MAX_MEMS], words);
              end
            end
            live_reads++;
            for (int k = 0; k < LOG_WORDS; k++)
              env.check(data[k] == tj_diag_model::data_word(words[count-1], k),
                        $sformatf("entry %0d word %0d read during the run: 0x%08h, model 0x%08h", count - 1, k,
                                  data[k], tj_diag_model::data_word(words[count-1], k)));
          end
          if (count >= threshold) begin
            env.apb.write(REG_DIAG_CTRL, 32'h1);
            cleared = 1;
          end
        end
      end
    join
    if (!done) return;

    // the log is the tail of the model's words from the clear on
    begin
      tj_log_entry_t more[$];
      tj_diag_model::memory_words(model.outcome[list[1]/MAX_MEMS][list[1]%MAX_MEMS], more);
      foreach (more[n]) words.push_back(more[n]);
    end
    read_log();
    cut = words.size() - log.size();
    $display("[%0d] %0d entries read during the run, %0d of %0d words cleared", cycle, live_reads, cut, words.size());
    env.check(live_reads > 10, $sformatf("only %0d entries read during the run", live_reads));
    env.check(cut >= 60 && cut <= 256, $sformatf("%0d of %0d words cleared", cut, words.size()));
    expected.clear();
    for (int n = cut; n < words.size() && n >= 0; n++) expected.add(words[n]);
    compare_log("clear during the run");
    close_tap();
  endtask
endclass

// READS DURING CAPTURE
// Register reads race the arriving words, and each must see exactly the words that reached
// tj_diag at least two cycles before its request, the third cycle of the access phase. The
// cycles from a word's last beat at the hub's link input to tj_diag are not given, so the check
// looks for one latency that explains every read: the counters, entries at and above the count,
// the DIAG_DATA wait states with a same-bank store, where a clear cuts, and six reads of one
// entry across a clear. Words come from injected pairs that collide, then from two diagnosis
// runs, the second past the end of the log. The log as it ends must fit the same latency.
class test_diag_capture extends tb_diag_test;
  localparam int READS_PER_WORD = 6;
  localparam int READ_ELEMENTS = 5;
  localparam int ROW_STEP = 8;
  localparam int PAIRS = 8;  // injected pairs of words in one cycle
  localparam int MAX_LATENCY = 16;

  typedef enum int {
    PROBE_COUNT,
    PROBE_OVERFLOW,
    PROBE_COLLIDE,
    PROBE_DATA,
    PROBE_CLEAR
  } probe_e;

  typedef struct {
    longint unsigned request;  // third cycle of the access phase
    probe_e          kind;
    int              index;
    int              word;
    bit [31:0]       value;
    int              waits;
  } probe_t;

  typedef struct {
    longint unsigned cycle;  // last beat at the hub's input
    int              cluster;
    tj_log_entry_t   entry;
  } arrival_t;

  typedef struct {
    longint unsigned overflow;
    longint unsigned collide;
    int              stored[$];  // arrival of each entry
  } log_state_t;

  probe_t probes[$];
  arrival_t arrivals[$];
  bit probing;
  bit quiet;  // random reads paused
  int last_count;
  int index_now = -1;
  int clear_threshold = -1;  // count at which the six reads across a clear are made
  int span_index;
  int span_probes[$];
  int list[$];
  tj_log_entry_t injected[MAX_CLUSTERS][$];
  tj_log_entry_t run_words[2][2][$];
  longint unsigned run_start[2];
  longint unsigned run_end[2];

  // reached cases for the latency found
  int racing_reads;
  int zero_reads;
  int stored_while_waiting;
  int delayed_reads;
  int overflow_reads;
  int collide_reads;
  int span_zero;
  int span_new;
  int cut_cleared;
  int cut_kept;

  virtual task body();
    int reads[$];
    bit done;
    int latencies[$];
    int wrong_at[int];
    int best = -1;
    int best_wrong = -1;
    string first_wrong;
    string text;
    log_state_t final_state;

    process::self().srandom(env.seed);
    env.set_budget(1000);
    repeat (READ_ELEMENTS) reads.push_back(READS_PER_WORD);
    env.load_program(column_program(reads));
    clear_log();
    pick_two();
    if (list.size() < 2) return;
    env.enable_only(list);
    foreach (list[k]) begin
      tj_fault_map map = env.fault_map(list[k]);
      type_entry_t e = env.entry_of(list[k]);
      int bit_index = $urandom_range(int'(e.width) - 1);
      for (int row = 0; row < row_count(e); row += ROW_STEP) void'(map.add_cell(STUCK1, row, 0, bit_index));
    end
    tb_link_pkg::clear_logs();

    // colliding pairs, a run with the six reads across a clear, a run past the end of the log
    probing = 1;
    fork
      probe_loop();
      begin
        clear_trials();
        inject_pairs();
        clear_threshold = $urandom_range(60, 140);
        span_index = $urandom_range(0, 1);
        for (int r = 0; r < 2; r++) begin
          run_start[r] = cycle;
          diag_run(CTRL_ALL, done);
          run_end[r] = cycle;
          if (!done) break;
          foreach (list[k])
            tj_diag_model::memory_words(model.outcome[list[k]/MAX_MEMS][list[k]%MAX_MEMS], run_words[r][k]);
          clear_threshold = -1;
        end
        env.idle(100);
        probing = 0;
      end
    join
    if (!done) return;
    collect_arrivals();
    if (env.failures != 0) return;

    // one latency must explain every read
    for (int latency = 1; latency <= MAX_LATENCY; latency++) begin
      int wrong = replay(latency, final_state, text);
      wrong_at[latency] = wrong;
      if (wrong == 0) latencies.push_back(latency);
      if (best < 0 || wrong < best_wrong) begin
        best = latency;
        best_wrong = wrong;
        first_wrong = text;
      end
    end
    text = "";
    foreach (latencies[k]) text = {text, $sformatf(" %0d", latencies[k])};
    $display("[%0d] %0d reads during capture, %0d words; latencies that explain every read:%s", cycle, probes.size(),
             arrivals.size(), latencies.size() ? text : " none");
    if (latencies.size() == 0) begin
      env.fail($sformatf("no latency from 1 to %0d cycles explains every read; at %0d, %0d reads differ:%s",
                         MAX_LATENCY, best, best_wrong, first_wrong));
      return;
    end
    $display("[%0d] reads that differ at one cycle less and one more: %0d and %0d", cycle,
             wrong_at.exists(latencies[0] - 1) ? wrong_at[latencies[0]-1] : -1,
             wrong_at.exists(latencies[$] + 1) ? wrong_at[latencies[$]+1] : -1);
    void'(replay(latencies[0], final_state, text));
    $display("[%0d] reads racing a store %0d, entry at the count reading zero %0d, stored while the read waited %0d, delayed by a same-bank store %0d, overflow seen %0d, collisions seen %0d, reads after the clear zero %0d and new entry %0d",
             cycle, racing_reads, zero_reads, stored_while_waiting, delayed_reads, overflow_reads, collide_reads,
             span_zero, span_new);
    env.check(span_probes.size() == LOG_WORDS, $sformatf("%0d of six reads made across the clear", span_probes.size()));
    text = "";
    foreach (probes[p])
      if (probes[p].kind == PROBE_CLEAR) begin
        longint offset = 1000;
        foreach (arrivals[a]) begin
          longint d = longint'(arrivals[a].cycle) + latencies[0] - longint'(probes[p].request);
          if ((d < 0 ? -d : d) < (offset < 0 ? -offset : offset)) offset = d;
        end
        text = {text, $sformatf(" %0d", offset)};
      end
    $display("[%0d] words that reached the log in the cycle of a clear %0d, in the cycle after it %0d (nearest word to each clear:%s)",
             cycle, cut_cleared, cut_kept, text);
    env.check(racing_reads > 0 && zero_reads > 0 && delayed_reads > 0 && overflow_reads > 0 && collide_reads > 0 &&
              cut_cleared > 0 && cut_kept > 0 && span_zero > 0 && span_new > 0,
              "a case of reads during capture was not reached");

    // the log as it ends
    read_log();
    expected.clear();
    foreach (final_state.stored[i]) expected.entries.push_back(arrivals[final_state.stored[i]].entry);
    expected.overflow = final_state.overflow;
    log_collide -= final_state.collide;
    compare_log("after capture");
    env.check(log_collide == 0, $sformatf("DIAG_COLLIDE %0d at the end, expected %0d", log_collide + final_state.collide,
                                          final_state.collide));
    apb_expect(REG_ERROR, 32'h0, "ERROR after injected diagnosis words");
    apb_expect(REG_LINK_FAULT, 32'h0, "LINK_FAULT after injected diagnosis words");
  endtask

  // Two memories of 256 words with a spare column, one per cluster where the layout allows.
  function void pick_two();
    for (int pass = 0; pass < 2 && list.size() < 2; pass++)
      for (int c = 0; c < N_CLUSTERS && list.size() < 2; c++)
        for (int m = 0; m < N_MEMS && list.size() < 2; m++) begin
          int num = tb_env::number(c, m);
          if (env.entry_of(num).addr_bits != 8 || env.entry_of(num).spare_cols == 0) continue;
          if (list.size() == 1 && (list[0] == num || (pass == 0 && list[0] / MAX_MEMS == c))) continue;
          list.push_back(num);
        end
    if (list.size() < 2) env.fail("the layout has no two memories of 256 words with a spare column");
  endfunction

  // STIMULUS
  // One word on cluster 0's link against a clear written 0 to 15 cycles later, so for any
  // latency up to 14 one word reaches the log in the clear's cycle and one in the cycle after.
  // The random reads stop meanwhile, because one of them would delay the clear.
  task clear_trials();
    quiet = 1;
    env.idle(40);
    for (int delay = 0; delay < 16; delay++) begin
      link_beat_t beats[$];
      tj_log_entry_t word;
      word.number = $urandom_range(N_MEMS - 1);
      word.phase = section_e'($urandom_range(2));
      word.addr = ADDR_W'($urandom);
      word.vec = DATA_W'({$urandom, $urandom, $urandom, $urandom, $urandom});
      injected[0].push_back(word);
      diag_beats(word, beats);
      fork
        env.inject_beats(1, 0, beats);
        begin
          env.idle(delay);
          probe(PROBE_CLEAR, REG_DIAG_CTRL, 1);
        end
      join
      env.idle(30);
      probe(PROBE_COUNT, REG_DIAG_COUNT);
      set_index(0);
      probe(PROBE_DATA, REG_DIAG_DATA);
    end
    last_count = 0;
    quiet = 0;
  endtask

  // A pair of words whose beats reach the hub on both links in the same cycles.
  task inject_pairs();
    for (int p = 0; p < PAIRS; p++) begin
      link_beat_t beats[2][$];
      env.idle($urandom_range(20, 90));
      for (int c = 0; c < 2; c++) begin
        tj_log_entry_t word;
        word.number = c * MAX_MEMS + $urandom_range(N_MEMS - 1);
        word.phase = section_e'($urandom_range(2));
        word.addr = ADDR_W'($urandom);
        word.vec = DATA_W'({$urandom, $urandom, $urandom, $urandom, $urandom});
        injected[c].push_back(word);
        diag_beats(word, beats[c]);
      end
      fork
        env.inject_beats(1, 0, beats[0]);
        env.inject_beats(1, 1, beats[1]);
      join
    end
    env.idle(100);
  endtask

  static function void diag_beats(tj_log_entry_t entry, ref link_beat_t beats[$]);
    up_diag_t d = '0;
    bit [LINK_PAYLOAD_W-1:0] payload = '0;
    d.vec = entry.vec;
    d.addr = entry.addr;
    d.phase = entry.phase;
    d.mem = MEM_IDX_W'(entry.number % MAX_MEMS);
    payload[$bits(up_diag_t)-1:0] = d;
    beats.delete();
    for (int k = 0; k < 5; k++) begin
      link_beat_t b;
      b.first = k == 0;
      if (k == 0) begin
        b.data = LINK_DATA_W'(payload[LINK_HEAD_W-1:0]);
        b.data[LINK_DATA_W-1-:LINK_OP_W] = LINK_OP_W'(UP_DIAG);
      end else b.data = payload[LINK_HEAD_W+LINK_BODY_W*(k-1)+:LINK_BODY_W];
      beats.push_back(b);
    end
  endfunction

  // Reads at random spacing until probing ends, the six reads across a clear once the count
  // reaches the threshold.
  task probe_loop();
    while (probing) begin
      int pick = $urandom_range(99);
      env.idle($urandom_range(0, 24));
      if (quiet) continue;
      if (clear_threshold >= 0 && last_count >= clear_threshold && span_probes.size() == 0) begin
        reads_across_clear();
        continue;
      end
      if (pick < 30) probe(PROBE_COUNT, REG_DIAG_COUNT);
      else if (pick < 40) probe(PROBE_OVERFLOW, REG_DIAG_OVERFLOW);
      else if (pick < 50) probe(PROBE_COLLIDE, REG_DIAG_COLLIDE);
      else begin
        int choice = $urandom_range(2);
        int index = choice == 0 ? last_count : choice == 1 ? last_count - 1 : $urandom_range(last_count);
        if (index < 0) index = 0;
        if (index > LOG_ENTRIES - 1) index = LOG_ENTRIES - 1;
        set_index(index);
        probe(PROBE_DATA, REG_DIAG_DATA + 16'(4 * $urandom_range(LOG_WORDS - 1)));
      end
    end
  endtask

  // The read right after the clear finds the entry gone, and the last two come after enough
  // words for the same index to be stored again.
  task reads_across_clear();
    set_index(span_index);
    for (int k = 0; k < LOG_WORDS; k++) begin
      if (k == 3) probe(PROBE_CLEAR, REG_DIAG_CTRL, 1);
      if (k == 4) env.idle(200);
      span_probes.push_back(probes.size());
      probe(PROBE_DATA, REG_DIAG_DATA + 16'(4 * k));
    end
    last_count = 0;
  endtask

  task set_index(int index);
    if (index == index_now) return;
    env.apb.write(REG_DIAG_INDEX, 32'(index));
    index_now = index;
  endtask

  // One transfer whose setup phase is the cycle after the calling edge, so its request is four
  // cycles after that edge.
  task probe(probe_e kind, bit [15:0] addr, bit write = 0);
    probe_t p;
    bit slverr;
    longint unsigned edge_cycle;
    env.apb.bus.get();
    @(env.apb.vif.cb);
    edge_cycle = cycle;
    env.apb.transfer(write, addr, 32'(write), write ? 4'hF : 4'h0, p.value, slverr);
    p.waits = env.apb.last_wait;
    env.apb.bus.put();
    env.check(!slverr, $sformatf("PSLVERR on the access to 0x%04h", addr));
    p.request = edge_cycle + 4;
    p.kind = kind;
    p.index = index_now;
    p.word = kind == PROBE_DATA ? int'(addr - REG_DIAG_DATA) / 4 : 0;
    probes.push_back(p);
    if (kind == PROBE_COUNT) last_count = int'(p.value[9:0]);
  endtask

  // ARRIVALS
  // Every UP_DIAG at the hub's input, in cycle and cluster order. Each cluster must send the
  // injected words and then, per run, the model's words of its memories in the order they ran.
  function void collect_arrivals();
    arrival_t by_key[longint unsigned];
    for (int c = 0; c < N_CLUSTERS; c++) begin
      tb_link_pkg::tb_message_t seen[$];
      tj_log_entry_t want[$];
      int n = 0;
      tb_link_pkg::messages(tb_link_pkg::up_log[c], seen);
      expected_words(c, seen, want);
      foreach (seen[k]) begin
        arrival_t a;
        up_diag_t d;
        if (seen[k].op != int'(UP_DIAG)) continue;
        d = up_diag_t'(seen[k].payload[$bits(up_diag_t)-1:0]);
        a.cycle = seen[k].cycle + 4;
        a.cluster = c;
        a.entry.number = c * MAX_MEMS + int'(d.mem);
        a.entry.phase = d.phase;
        a.entry.addr = d.addr;
        a.entry.vec = d.vec;
        if (seen[k].beats != 5 || n >= want.size() || !same(a.entry, want[n])) begin
          env.fail($sformatf("cluster %0d word %0d on the link is %s with %0d beats, expected %s", c, n,
                             tj_diag_model::entry_text(a.entry), seen[k].beats,
                             n < want.size() ? tj_diag_model::entry_text(want[n]) : "none"));
          return;
        end
        a.entry = want[n++];
        by_key[a.cycle*MAX_CLUSTERS+longint'(c)] = a;
      end
      env.check(n == want.size(), $sformatf("cluster %0d sent %0d diagnosis words, expected %0d", c, n, want.size()));
    end
    arrivals.delete();
    foreach (by_key[key]) arrivals.push_back(by_key[key]);
  endfunction

  // The memories of one cluster run one at a time, in the order their first word shows.
  function void expected_words(int cluster, tb_link_pkg::tb_message_t seen[$], ref tj_log_entry_t want[$]);
    want = injected[cluster];
    for (int r = 0; r < 2; r++) begin
      int order[$];
      foreach (seen[k])
        if (seen[k].op == int'(UP_DIAG) && seen[k].cycle >= run_start[r] && seen[k].cycle <= run_end[r]) begin
          up_diag_t d = up_diag_t'(seen[k].payload[$bits(up_diag_t)-1:0]);
          foreach (list[i])
            if (list[i] == cluster * MAX_MEMS + int'(d.mem) && !(i inside {order})) order.push_back(i);
        end
      foreach (list[i]) if (list[i] / MAX_MEMS == cluster && !(i inside {order})) order.push_back(i);
      foreach (order[o]) foreach (run_words[r][order[o]][n]) want.push_back(run_words[r][order[o]][n]);
    end
  endfunction

  static function bit same(tj_log_entry_t a, tj_log_entry_t b);
    return a.number == b.number && a.phase == b.phase && a.addr == b.addr && a.vec == b.vec;
  endfunction

  // REPLAY
  // The log as it stands for every read, with words reaching tj_diag latency cycles after their
  // last beat at the hub. Returns the reads that differ.
  function int replay(int latency, output log_state_t state, output string text);
    int next = 0;
    int wrong = 0;
    longint unsigned group = 0;
    bit started = 0;
    state.overflow = 0;
    state.collide = 0;
    state.stored.delete();
    text = "";
    racing_reads = 0;
    zero_reads = 0;
    stored_while_waiting = 0;
    delayed_reads = 0;
    overflow_reads = 0;
    collide_reads = 0;
    span_zero = 0;
    span_new = 0;
    cut_cleared = 0;
    cut_kept = 0;
    foreach (probes[p]) begin
      probe_t q = probes[p];
      longint unsigned limit = q.kind == PROBE_CLEAR ? q.request : q.request - 2;
      bit [31:0] value = 0;
      int waits = 4;
      int count;
      while (next < arrivals.size() && arrivals[next].cycle + latency <= limit) begin
        take(state, next, group, started);
        next++;
      end
      count = state.stored.size();
      if (next < arrivals.size() && arrivals[next].cycle + latency + 1 <= q.request + 4) racing_reads++;
      case (q.kind)
        PROBE_CLEAR: begin
          foreach (arrivals[a]) begin
            if (arrivals[a].cycle + latency == q.request) cut_cleared++;
            if (arrivals[a].cycle + latency == q.request + 1) cut_kept++;
          end
          state.overflow = 0;
          state.collide = 0;
          state.stored.delete();
          value = q.value;
        end
        PROBE_COUNT: value = 32'(count);
        PROBE_OVERFLOW: begin
          value = 32'(state.overflow);
          if (state.overflow != 0) overflow_reads++;
        end
        PROBE_COLLIDE: begin
          value = 32'(state.collide);
          if (state.collide != 0) collide_reads++;
        end
        default: begin
          if (q.index < count) begin
            value = tj_diag_model::data_word(arrivals[state.stored[q.index]].entry, q.word);
            waits = 6;
            if (same_bank_store(state, next, latency, q.request, q.index)) begin
              waits = 7;
              delayed_reads++;
            end
          end else begin
            zero_reads++;
            if (q.index == count && count < LOG_ENTRIES && next < arrivals.size() &&
                arrivals[next].cycle + latency + 1 <= q.request + 4)
              stored_while_waiting++;
          end
          if (p inside {span_probes} && p > span_probes[2]) begin
            if (q.index < count) span_new++;
            else span_zero++;
          end
        end
      endcase
      if (value != q.value || waits != q.waits) begin
        if (wrong < 4)
          text = {text, $sformatf(" [%s index %0d word %0d, request in cycle %0d: 0x%08h after %0d wait states, expected 0x%08h after %0d]",
                                  q.kind.name(), q.index, q.word, q.request, q.value, q.waits, value, waits)};
        wrong++;
      end
    end
    while (next < arrivals.size()) begin
      take(state, next, group, started);
      next++;
    end
    return wrong;
  endfunction

  // A word of a new cycle is stored or counted as overflow, and any other word of the same
  // cycle collides with it.
  function void take(ref log_state_t state, input int index, ref longint unsigned group, ref bit started);
    if (started && arrivals[index].cycle == group) state.collide++;
    else if (state.stored.size() < LOG_ENTRIES) state.stored.push_back(index);
    else state.overflow++;
    group = arrivals[index].cycle;
    started = 1;
  endfunction

  // A word stored in the cycle after the request, in the bank of the entry read. The words
  // handled in the request cycle itself come first.
  function bit same_bank_store(log_state_t state, int next, int latency, longint unsigned request, int index);
    int count = state.stored.size();
    int k = next;
    if (k < arrivals.size() && arrivals[k].cycle + latency == request - 1) begin
      longint unsigned group = arrivals[k].cycle;
      if (count < LOG_ENTRIES) count++;
      while (k < arrivals.size() && arrivals[k].cycle == group) k++;
    end
    return k < arrivals.size() && arrivals[k].cycle + latency == request && count < LOG_ENTRIES &&
           count % 2 == index % 2;
  endfunction
endclass

// ABORT WITH A FULL DIAGNOSIS BUFFER
// A failing column read every cycle fills the cluster's diagnosis buffer, so the march holds.
// ABORT then leaves the longest abort answer: the group's UP_DONE waits for every buffered word.
// It must leave the cluster within LINK_ABORT_MAX cycles of DN_ABORT reaching it, with the lane
// ABORTED, at the stage counts given.
class test_abort_diag extends tb_diag_test;
  virtual task body();
    int num = -1;
    int cluster;
    int rounds = 6;
    int worst = 0;
    int most_words = 0;
    bit done;
    process::self().srandom(env.seed);
    void'($value$plusargs("rounds=%d", rounds));
    env.set_budget(1000);
    env.load_program(column_program('{1, 1, 1}));
    clear_log();
    for (int n = 0; n < N_CLUSTERS * MAX_MEMS && num < 0; n++)
      if (n % MAX_MEMS < N_MEMS && env.entry_of(n).addr_bits == 8) num = n;
    cluster = num / MAX_MEMS;
    env.enable_only('{num});
    stuck_bit(num, $urandom_range(int'(env.entry_of(num).width) - 1));

    for (int round = 0; round < rounds; round++) begin
      longint unsigned written;
      longint unsigned abort_at = 0;
      longint unsigned done_at = 0;
      int words = 0;
      int threshold = $urandom_range(300, 900);
      tb_link_pkg::tb_message_t down[$];
      tb_link_pkg::tb_message_t up[$];
      mem_result_t seen;

      tb_link_pkg::clear_logs();
      foreach (srams[n]) srams[n].ops.delete();
      // array only, so the abort comes in one of the three read elements
      env.apb.write(REG_CTRL, CTRL_START | CTRL_ARRAY | CTRL_REPAIR | CTRL_DIAG);
      while (srams[num].ops.size() < threshold) @(env.sys.cb);
      written = cycle;
      env.abort();
      env.wait_done(20_000, done);
      if (!done) return;

      // both logs taken to the cluster's port
      tb_link_pkg::messages(tb_link_pkg::down_log[cluster], down);
      tb_link_pkg::messages(tb_link_pkg::up_log[cluster], up);
      foreach (down[k]) if (abort_at == 0 && down[k].cycle > written && down[k].op == int'(DN_ABORT))
        abort_at = down[k].cycle;
      foreach (up[k]) begin
        longint unsigned left = up[k].cycle - longint'(env.stages_up(cluster));
        if (abort_at == 0 || left < abort_at || done_at != 0) continue;
        if (up[k].op == int'(UP_DIAG)) words++;
        if (up[k].op == int'(UP_DONE)) done_at = left;
      end
      env.check(abort_at != 0 && done_at != 0, $sformatf("round %0d: DN_ABORT in cycle %0d, UP_DONE in cycle %0d",
                                                          round, abort_at, done_at));
      if (abort_at == 0 || done_at == 0) return;
      $display("[%0d] round %0d: UP_DONE %0d cycles after DN_ABORT at the cluster, after %0d UP_DIAG", cycle, round,
               done_at - abort_at, words);
      env.check(done_at - abort_at <= LINK_ABORT_MAX, $sformatf(
                "round %0d: UP_DONE %0d cycles after DN_ABORT at the cluster, LINK_ABORT_MAX is %0d", round,
                done_at - abort_at, LINK_ABORT_MAX));
      worst = int'(done_at - abort_at) > worst ? int'(done_at - abort_at) : worst;
      most_words = words > most_words ? words : most_words;
      env.read_result(num, seen);
      env.check(seen.verdict == VERDICT_ABORTED, $sformatf("round %0d: verdict %s after ABORT", round,
                                                           seen.verdict.name()));
      clear_log();
    end
    $display("[%0d] longest abort answer %0d cycles, most UP_DIAG before it %0d", cycle, worst, most_words);
    env.check(most_words >= 12, $sformatf("at most %0d words were buffered at an abort, so the buffer was not full",
                                          most_words));
  endtask
endclass
