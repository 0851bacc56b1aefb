// One loader with its fuse array and a link and chain model per cluster.
module tb_boot_bench
  import tj_pkg::*;
  import tb_boot_pkg::*;
#(
    parameter string LABEL = "small",
    parameter int N_CLUSTERS = 3,
    parameter int N_MEMS = 5,
    parameter logic [MAX_CLUSTERS*MAX_MEMS*TYPE_W-1:0] TYPE_MAP = '0
) (
    input  logic clk,
    output bit   finished,
    output int   errors,
    output int   checks
);

  localparam int BOOT_TIMEOUT = 200_000;

  // A variable loop bound keeps the per-cluster model loops rolled up, which
  // keeps the compile short at 32 clusters.
  int clusters = N_CLUSTERS;

  // DUT
  logic rst_n;
  type_entry_t [TYPES-1:0] type_table;
  logic busy;
  logic done;
  logic [63:0] status;
  logic err_valid;
  error_e err_code;

  logic fuse_req;
  logic [6:0] fuse_addr;
  logic fuse_busy;
  logic fuse_ack;
  logic [31:0] fuse_data;

  logic [N_CLUSTERS-1:0] cmd_req;
  link_chain_e [N_CLUSTERS-1:0] cmd;
  logic [N_CLUSTERS-1:0][CHAIN_LEN_W-1:0] cmd_length;
  logic [N_CLUSTERS-1:0] cmd_busy;
  logic [N_CLUSTERS-1:0] cmd_ack;
  logic [N_CLUSTERS-1:0] cmd_refused;
  logic [N_CLUSTERS-1:0] cmd_marker_ok;
  logic [N_CLUSTERS-1:0] release_req;
  logic [N_CLUSTERS-1:0] shift;
  logic [N_CLUSTERS-1:0] shift_data;
  logic [N_CLUSTERS-1:0] link_ready;

  tj_fuse_rd_if fuse_rd ();
  tj_chain_port_if chain[N_CLUSTERS] ();

  assign fuse_req = fuse_rd.req;
  assign fuse_addr = fuse_rd.addr;
  assign fuse_rd.busy = fuse_busy;
  assign fuse_rd.ack = fuse_ack;
  assign fuse_rd.data = fuse_data;

  for (genvar c = 0; c < N_CLUSTERS; c++) begin : g_port
    assign cmd_req[c] = chain[c].cmd_req;
    assign cmd[c] = chain[c].cmd;
    assign cmd_length[c] = chain[c].cmd_length;
    assign chain[c].cmd_busy = cmd_busy[c];
    assign chain[c].cmd_ack = cmd_ack[c];
    assign chain[c].cmd_refused = cmd_refused[c];
    assign chain[c].cmd_marker_ok = cmd_marker_ok[c];
    assign release_req[c] = chain[c].release_req;
    assign shift[c] = chain[c].shift;
    assign shift_data[c] = chain[c].shift_data;
    assign chain[c].out_valid = 1'b0;
    assign chain[c].out_data = 1'b0;
    assign chain[c].ready = link_ready[c];
  end

  tj_boot #(
      .N_CLUSTERS(N_CLUSTERS),
      .N_MEMS    (N_MEMS),
      .TYPE_MAP  (TYPE_MAP)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .fuse_rd     (fuse_rd),
      .chain       (chain),
      .type_table_i(type_table),
      .busy_o      (busy),
      .done_o      (done),
      .status_o    (status),
      .err_valid_o (err_valid),
      .err_code_o  (err_code)
  );

  // CHECK BOOKKEEPING
  string first_error = "";

  function automatic void fail(string text);
    errors++;
    if (errors <= 10) $display("%s ERROR: %s", LABEL, text);
    if (first_error == "") first_error = text;
  endfunction

  function automatic void check(bit ok, string text);
    checks++;
    if (!ok) fail(text);
  endfunction

  // FUSE ARRAY
  // One word four cycles after the strobe, plus optional random busy cycles
  // before a strobe is taken.
  fuse_image image;
  int fuse_latency = 4;
  int fuse_stall_pct = 0;
  int fuse_count;
  bit fuse_hold;
  int fuse_wait;

  assign fuse_busy = fuse_wait != 0 || fuse_hold;

  always @(posedge clk) begin
    fuse_ack  <= 1'b0;
    fuse_hold <= fuse_stall_pct != 0 && $urandom_range(0, 99) < fuse_stall_pct;
    if (!rst_n) begin
      fuse_wait <= 0;
    end else if (fuse_req) begin
      if (fuse_busy) fail("fuse read while busy");
      if (fuse_wait != 0) fail("second fuse read outstanding");
      fuse_wait <= fuse_latency - 1;
      fuse_data <= image.word(int'(fuse_addr));
      fuse_count++;
    end else if (fuse_wait == 1) begin
      fuse_wait <= 0;
      fuse_ack  <= 1'b1;
    end else if (fuse_wait != 0) begin
      fuse_wait <= fuse_wait - 1;
    end
  end

  // LINK AND CHAIN MODEL
  // A command is answered after its round trip. The chain is a bit queue of
  // its physical length with the out end at the front.
  int ready_delay[N_CLUSTERS];
  int round_trip[N_CLUSTERS];
  int phys_len[N_CLUSTERS];
  bit broken[N_CLUSTERS];
  int lose_at[N_CLUSTERS];  // shift count at which the cluster resets, -1 never
  int lose_for[N_CLUSTERS];
  bit lost[N_CLUSTERS];  // the cluster reset during this boot

  int ready_wait[N_CLUSTERS];
  int cmd_wait[N_CLUSTERS];
  link_chain_e cmd_q[N_CLUSTERS];
  int open_len[N_CLUSTERS];
  bit chain_open[N_CLUSTERS];
  int shifts[N_CLUSTERS];
  bit [15:0] last_out[N_CLUSTERS];
  bit chain_q[N_CLUSTERS][$];
  bit updated[N_CLUSTERS];
  bit marker_ok[N_CLUSTERS];
  bit paced[N_CLUSTERS];  // opened with LCH_OPEN_PACED
  bit pace_ok[N_CLUSTERS];  // every shift up to L+16 two cycles after the last
  bit check_ok[N_CLUSTERS];  // length check of LCH_OPEN, or none
  int last_shift_at[N_CLUSTERS];
  int opens[N_CLUSTERS];
  int closes[N_CLUSTERS];
  int now;
  int releases[N_CLUSTERS];
  int expected_len[N_CLUSTERS];
  int slot_end[N_CLUSTERS][MAX_MEMS];  // shift count at the end of each slot, marker included

  // Slot of a cluster's next shift, from its own segment lengths.
  function automatic int slot_at(int c, int count);
    int slot = count < MARKER_W ? -1 : 0;
    while (slot >= 0 && slot < N_MEMS - 1 && count >= slot_end[c][slot]) slot++;
    return slot;
  endfunction

  function automatic void cluster_reset(int c);
    chain_q[c].delete();
    for (int k = 0; k < phys_len[c]; k++) chain_q[c].push_back(1'b0);
    chain_open[c] = 0;
    updated[c] = 0;
    marker_ok[c] = 0;
  endfunction

  int lockstep_slot;

  always @(posedge clk) begin
    cmd_ack <= '0;
    cmd_refused <= '0;
    cmd_marker_ok <= '0;
    now++;
    if (!rst_n) begin
      for (int c = 0; c < clusters; c++) begin
        ready_wait[c] <= ready_delay[c];
        link_ready[c] <= 1'b0;
        cmd_wait[c]   <= 0;
        cmd_busy[c]   <= 1'b0;
        chain_open[c] = 1'b0;
      end
    end else begin
      for (int c = 0; c < clusters; c++) begin
        bit losing;
        losing = !lost[c] && lose_at[c] >= 0 && shifts[c] == lose_at[c] && chain_open[c];

        // chain bits
        if (shift[c] && link_ready[c] && !losing) begin
          bit out;
          if (!chain_open[c]) fail($sformatf("cluster %0d: shift with no chain open", c));
          if (cmd_busy[c]) fail($sformatf("cluster %0d: shift with a command outstanding", c));
          if ($isunknown(shift_data[c])) fail($sformatf("cluster %0d: unknown shift data", c));
          out = chain_q[c].pop_front();
          if (broken[c]) out = 1'b0;
          chain_q[c].push_back(shift_data[c]);
          last_out[c] = {out, last_out[c][15:1]};
          if (paced[c] && shifts[c] != 0 && shifts[c] < open_len[c] + MARKER_W && now - last_shift_at[c] != 2)
            pace_ok[c] = 1'b0;
          last_shift_at[c] = now;
          shifts[c]++;
        end

        // cluster reset and link restart
        if (losing) begin
          lost[c] = 1'b1;
          cluster_reset(c);
          ready_wait[c] <= lose_for[c];
          link_ready[c] <= 1'b0;
          if (cmd_wait[c] != 0) begin
            cmd_wait[c] <= 0;
            cmd_busy[c] <= 1'b0;
            cmd_ack[c] <= 1'b1;
            cmd_refused[c] <= 1'b1;
          end
        end else if (ready_wait[c] != 0) begin
          ready_wait[c] <= ready_wait[c] - 1;
        end else begin
          link_ready[c] <= 1'b1;
        end

        // commands
        if (cmd_req[c]) begin
          if (cmd_busy[c]) fail($sformatf("cluster %0d: command while busy", c));
          if (!link_ready[c] && !lost[c])
            fail($sformatf("cluster %0d: command before the link was ready", c));
          if (cmd[c] inside {LCH_OPEN, LCH_OPEN_PACED} && int'(cmd_length[c]) != expected_len[c])
            fail($sformatf(
                 "cluster %0d: OPEN length %0d, expected %0d", c, cmd_length[c], expected_len[c]));
          if (!(cmd[c] inside {LCH_OPEN, LCH_OPEN_PACED, LCH_UPDATE, LCH_CLOSE}))
            fail($sformatf("cluster %0d: command %0d", c, cmd[c]));
          cmd_q[c] <= cmd[c];
          if (cmd[c] inside {LCH_OPEN, LCH_OPEN_PACED}) begin
            open_len[c] <= int'(cmd_length[c]);
            opens[c]++;
          end
          // The length check of LCH_OPEN shifts the chain every other cycle
          // before the answer.
          cmd_wait[c] <= !link_ready[c] ? 1 :
              round_trip[c] + (cmd[c] == LCH_OPEN ? 2 * (int'(cmd_length[c]) + MARKER_W) + 6 : 0);
          cmd_busy[c] <= 1'b1;
        end else if (cmd_wait[c] == 1) begin
          cmd_wait[c] <= 0;
          cmd_busy[c] <= 1'b0;
          cmd_ack[c]  <= 1'b1;
          if (!link_ready[c]) begin
            cmd_refused[c] <= 1'b1;
          end else if (cmd_q[c] inside {LCH_OPEN, LCH_OPEN_PACED}) begin
            chain_open[c] = 1'b1;
            shifts[c] = 0;
            paced[c] = cmd_q[c] == LCH_OPEN_PACED;
            pace_ok[c] = 1'b1;
            check_ok[c] = paced[c] || (!broken[c] && phys_len[c] == open_len[c]);
            cmd_marker_ok[c] <= check_ok[c];
          end else if (!chain_open[c]) begin
            cmd_refused[c] <= 1'b1;
          end else if (cmd_q[c] == LCH_CLOSE) begin
            chain_open[c] = 1'b0;
            closes[c]++;
          end else begin
            chain_open[c] = 1'b0;
            if (shifts[c] == open_len[c] + MARKER_W && last_out[c] == CHAIN_MARKER && check_ok[c] &&
                pace_ok[c]) begin
              cmd_marker_ok[c] <= 1'b1;
              marker_ok[c] = 1'b1;
              updated[c]   = 1'b1;
            end else if (!broken[c] && phys_len[c] == expected_len[c]) begin
              $display("%s cluster %0d: %0d shifts for length %0d, last 16 out 0x%04h, pace %0s", LABEL,
                       c, shifts[c], open_len[c], last_out[c], pace_ok[c] ? "kept" : "broken");
            end
          end
        end else if (cmd_wait[c] != 0) begin
          cmd_wait[c] <= cmd_wait[c] - 1;
        end


        if (release_req[c]) releases[c]++;
      end
    end
  end

  // ERROR CODES AND TIMELINE
  int crc_errors;
  int chain_errors;
  int other_errors;
  int since_reset;
  int first_shift;
  int last_shift;

  always @(posedge clk) begin
    if (rst_n && err_valid) begin
      if (err_code == ERR_FUSE_CRC) crc_errors++;
      else if (err_code == ERR_CHAIN) chain_errors++;
      else other_errors++;
    end
    if (!rst_n) begin
      since_reset <= 0;
      first_shift <= -1;
      last_shift  <= -1;
    end else begin
      since_reset <= since_reset + 1;
      if (shift != '0) begin
        if (first_shift < 0) first_shift <= since_reset;
        last_shift <= since_reset;
      end
    end
  end

  // ONE BOOT
  // Expected contents come from the passes as generated, merged in pass order.
  typedef struct {
    boot_record_t records[$];
    int flip;  // -1 for a good pass
  } pass_plan_t;

  boot_layout layout;
  pass_plan_t plans[$];
  bit overlong;
  mem_state_t expect_state[MAX_CLUSTERS][MAX_MEMS];
  int expect_found;
  int expect_bad;
  int expect_applied;
  int boot_cycles;
  int reset_at;  // cycle after reset release for a mid-boot reset, -1 never
  int reset_len;
  int runs;
  int worst_cycles;
  int records_total;

  function automatic boot_record_t random_record();
    boot_record_t r;
    do begin
      r.cluster = $urandom_range(0, N_CLUSTERS - 1);
      r.mem = $urandom_range(0, N_MEMS - 1);
    end while (layout.spare_rows(
        r.cluster, r.mem
    ) + layout.spare_cols(
        r.cluster, r.mem
    ) == 0 && $urandom_range(
        0, 9
    ) != 0);
    r.col = layout.spare_cols(r.cluster, r.mem) != 0 &&
        (layout.spare_rows(r.cluster, r.mem) == 0 || $urandom_range(0, 2) == 0);
    r.spare = r.col ? $urandom_range(0, layout.spare_cols(r.cluster, r.mem) - 1) : $urandom_range(
        0, layout.spare_rows(r.cluster, r.mem) > 0 ? layout.spare_rows(r.cluster, r.mem) - 1 : 3);
    r.addr = r.col ? $urandom_range(0, 143) :
        $urandom_range(0, (1 << layout.row_bits(r.cluster, r.mem)) - 1);
    return r;
  endfunction

  // Records that name no spare of this chip: an absent memory or cluster, or a
  // spare index past the type's count.
  function automatic boot_record_t stray_record();
    boot_record_t r = random_record();
    case ($urandom_range(
        0, 2
    ))
      0: if (N_MEMS < MAX_MEMS) r.mem = $urandom_range(N_MEMS, MAX_MEMS - 1);
      1: if (N_CLUSTERS < MAX_CLUSTERS) r.cluster = $urandom_range(N_CLUSTERS, MAX_CLUSTERS - 1);
      default: begin
        r.col   = 1'b0;
        r.spare = 3;
      end
    endcase
    return r;
  endfunction

  function automatic void plan_pass(int count, bit strays, bit bad, bit reuse);
    pass_plan_t plan;
    bit taken[string];
    plan.flip = -1;
    for (int k = 0; k < count; k++) begin
      boot_record_t r;
      string name;
      int tries = 0;
      do begin
        int from = plans.size() == 0 ? 0 : $urandom_range(0, plans.size() - 1);
        if (reuse && plans.size() != 0 && plans[from].records.size() != 0 && $urandom_range(
                0, 2
            ) == 0) begin
          r = plans[from].records[$urandom_range(0, plans[from].records.size()-1)];
          if (r.col) r.addr = $urandom_range(0, 143);
          else r.addr = $urandom_range(0, 2047);
        end else begin
          r = strays && $urandom_range(0, 7) == 0 ? stray_record() : random_record();
        end
        name = $sformatf("%0d.%0d.%0d.%0d", r.cluster, r.mem, r.col, r.spare);
        tries++;
      end while (taken.exists(
          name
      ) && tries < 50);
      if (taken.exists(name)) continue;
      taken[name] = 1'b1;
      plan.records.push_back(r);
    end
    layout.sort_records(plan.records);
    if (bad) plan.flip = $urandom_range(0, fuse_image::pass_bits(plan.records.size()) - 1);
    plans.push_back(plan);
  endfunction

  function automatic void build_expectation();
    image = new();
    expect_found = 0;
    expect_bad = 0;
    expect_applied = 0;
    records_total = 0;
    foreach (expect_state[c, m]) begin
      for (int i = 0; i < MAX_SPARE_ROWS; i++) begin
        expect_state[c][m].row_en[i]   = 1'b0;
        expect_state[c][m].row_addr[i] = 0;
      end
      for (int j = 0; j < MAX_SPARE_COLS; j++) begin
        expect_state[c][m].col_en[j]  = 1'b0;
        expect_state[c][m].col_bit[j] = 0;
      end
    end
    foreach (plans[p]) begin
      image.add_pass(plans[p].records, plans[p].flip);
      expect_found++;
      if (plans[p].flip >= 0) begin
        expect_bad++;
        continue;
      end
      foreach (plans[p].records[k]) begin
        boot_record_t r = plans[p].records[k];
        records_total++;
        if (!layout.loadable(r)) continue;
        expect_applied++;
        if (r.col) begin
          expect_state[r.cluster][r.mem].col_en[r.spare]  = 1'b1;
          expect_state[r.cluster][r.mem].col_bit[r.spare] = r.addr & 8'hFF;
        end else begin
          expect_state[r.cluster][r.mem].row_en[r.spare] = 1'b1;
          expect_state[r.cluster][r.mem].row_addr[r.spare] = r.addr &
              ((1 << layout.row_bits(r.cluster, r.mem)) - 1);
        end
      end
    end
    if (overlong && expect_found < MAX_PASSES && image.next_free + HEADER_BITS <= FUSE_BITS) begin
      image.add_overlong();
      expect_found++;
      expect_bad++;
    end
  endfunction

  task automatic run_boot();
    int limit;
    foreach (type_table[t]) type_table[t] = layout.types[t];
    for (int c = 0; c < clusters; c++) begin
      int total = MARKER_W;
      for (int slot = 0; slot < N_MEMS; slot++) begin
        total += layout.seg_len(c, N_MEMS - 1 - slot);
        slot_end[c][slot] = total;
      end
      expected_len[c] = layout.chain_len(c);
      if (phys_len[c] == 0) phys_len[c] = expected_len[c];
      lost[c] = 1'b0;
      releases[c] = 0;
      opens[c] = 0;
      closes[c] = 0;
      cluster_reset(c);
    end
    crc_errors   = 0;
    chain_errors = 0;
    other_errors = 0;
    fuse_count   = 0;

    @(negedge clk) rst_n = 1'b0;
    repeat ($urandom_range(2, 6)) @(negedge clk);
    rst_n = 1'b1;

    // Optional hub reset in mid-boot: the link restarts and the clusters keep
    // their chains, closed without update.
    if (reset_at >= 0) begin
      repeat (reset_at) @(negedge clk);
      rst_n = 1'b0;
      repeat (reset_len) @(negedge clk);
      crc_errors   = 0;
      chain_errors = 0;
      other_errors = 0;
      for (int c = 0; c < clusters; c++) begin
        releases[c]  = 0;
        updated[c]   = 1'b0;
        marker_ok[c] = 1'b0;
      end
      rst_n = 1'b1;
    end

    check(busy && !done, "busy low in the first cycle after reset");
    boot_cycles = 0;
    limit = BOOT_TIMEOUT;
    while (!done && boot_cycles < limit) begin
      @(negedge clk);
      boot_cycles++;
      if (!busy && !done) fail("busy dropped before done");
    end
    check(done, $sformatf("no done within %0d cycles", limit));
    repeat (2) @(negedge clk);
    runs++;
    if (boot_cycles > worst_cycles) worst_cycles = boot_cycles;
  endtask

  task automatic check_boot(bit [N_CLUSTERS-1:0] expect_fail);
    bit [31:0] boot_status = status[31:0];
    bit [31:0] chain_err = status[63:32];
    check(!busy && done, "busy or done wrong after boot");
    check(boot_status[0] == 1'b0 && boot_status[1] == 1'b1, "BOOT_STATUS busy or done");
    check(int'(boot_status[6:4]) == expect_found, $sformatf(
          "passes found %0d, expected %0d", boot_status[6:4], expect_found));
    check(int'(boot_status[10:8]) == expect_bad, $sformatf(
          "bad passes %0d, expected %0d", boot_status[10:8], expect_bad));
    check(boot_status[2] == (expect_bad != 0), "bad CRC flag");
    check(int'(boot_status[31:16]) == expect_applied, $sformatf(
          "records applied %0d, expected %0d", boot_status[31:16], expect_applied));
    check(boot_status[3] == (expect_fail != '0), "chain error flag");
    check(chain_err == 32'(expect_fail), $sformatf(
          "BOOT_CHAIN_ERR 0x%0h, expected 0x%0h", chain_err, expect_fail));
    check((crc_errors != 0) == (expect_bad != 0), $sformatf(
          "%0d ERR_FUSE_CRC for %0d bad passes", crc_errors, expect_bad));
    check((chain_errors != 0) == (expect_fail != '0), $sformatf("%0d ERR_CHAIN", chain_errors));
    check(other_errors == 0, "unexpected error code");
    for (int c = 0; c < clusters; c++) begin
      if (expect_fail[c]) begin
        check(!updated[c], $sformatf("cluster %0d updated though its chain is faulty", c));
        check(releases[c] == 0, $sformatf("cluster %0d released though its chain is faulty", c));
      end else begin
        bit want[$];
        string where = "";
        check(updated[c] && marker_ok[c], $sformatf("cluster %0d not updated", c));
        check(releases[c] == 1, $sformatf("cluster %0d released %0d times", c, releases[c]));
        layout.chain_bits(c, expect_state, want);
        if (want.size() != chain_q[c].size()) begin
          fail($sformatf(
               "cluster %0d chain holds %0d bits, expected %0d", c, chain_q[c].size(), want.size()
               ));
        end else begin
          for (int k = 0; k < want.size(); k++)
          if (want[k] != chain_q[c][k] && where == "") where = $sformatf("bit %0d", k);
          check(where == "", $sformatf("cluster %0d chain differs at %s", c, where));
        end
      end
    end
  endtask

  function automatic void default_links(int stages);
    for (int c = 0; c < clusters; c++) begin
      ready_delay[c] = 32 + 2 * stages + 6;
      round_trip[c] = 2 * stages + 6;
      phys_len[c] = 0;
      broken[c] = 1'b0;
      lose_at[c] = -1;
      lose_for[c] = 0;
    end
  endfunction

  function automatic void random_links();
    for (int c = 0; c < clusters; c++) begin
      int stages_dn = $urandom_range(0, 4);
      int stages_up = $urandom_range(0, 4);
      ready_delay[c] = 32 + stages_dn + stages_up + $urandom_range(3, 40);
      round_trip[c] = stages_dn + stages_up + $urandom_range(3, 12);
      phys_len[c] = 0;
      broken[c] = 1'b0;
      lose_at[c] = -1;
      lose_for[c] = 0;
    end
  endfunction

  function automatic void random_plan(int max_records, bit strays);
    int passes = $urandom_range(0, MAX_PASSES);
    plans.delete();
    overlong = $urandom_range(0, 5) == 0;
    for (int p = 0; p < passes; p++) begin
      int count = $urandom_range(1, max_records);
      if (fuse_image::pass_bits(count) > FUSE_BITS / MAX_PASSES)
        count = (FUSE_BITS / MAX_PASSES - 48) / RECORD_BITS;
      plan_pass(count, strays, $urandom_range(0, 4) == 0, 1'b1);
    end
  endfunction

  // TESTS
  // Each test only prepares a case, and one loop runs and checks them all.
  int victim;
  int reloads;  // healthy chains loaded a second time
  int budget_cycles = 6000;

  function automatic void setup_random(int n);
    layout.random_types();
    random_links();
    fuse_latency = $urandom_range(4, 7);
    fuse_stall_pct = $urandom_range(0, 1) ? 0 : $urandom_range(5, 40);
    reset_at = -1;
    random_plan(n % 3 == 0 ? 60 : 12, 1'b1);
  endfunction

  function automatic void setup_faults(int n);
    victim = $urandom_range(0, N_CLUSTERS - 1);
    layout.random_types();
    random_links();
    fuse_latency = 4;
    fuse_stall_pct = 0;
    reset_at = -1;
    random_plan(20, 1'b0);
    case (n % 4)
      0: broken[victim] = 1'b1;
      1: phys_len[victim] = layout.chain_len(victim) + 1;
      2: phys_len[victim] = layout.chain_len(victim) - 1;
      default: begin
        // The cluster resets in mid-load, so its chain is closed and cannot
        // be updated.
        lose_at[victim]  = $urandom_range(1, layout.chain_len(victim) + MARKER_W - 1);
        lose_for[victim] = $urandom_range(40, 120);
      end
    endcase
  endfunction

  function automatic void setup_reset();
    layout.random_types();
    random_links();
    fuse_latency   = 4;
    fuse_stall_pct = 0;
    random_plan(25, 1'b0);
    reset_at  = $urandom_range(0, 60 + 5 * 128 + layout.shift_cycles());
    reset_len = $urandom_range(1, 10);
  endfunction

  function automatic void setup_edges(int n);
    layout.random_types();
    default_links(0);
    fuse_latency = 4;
    fuse_stall_pct = 0;
    reset_at = -1;
    plans.delete();
    overlong = 1'b0;
    case (n)
      0: ;  // blank array
      1: for (int p = 0; p < MAX_PASSES; p++) plan_pass(5, 1'b0, 1'b1, 1'b0);
      2: overlong = 1'b1;
      default: begin
        // every spare of the chip in one pass, then the same spares again
        pass_plan_t plan;
        plan.flip = -1;
        for (int c = 0; c < clusters; c++)
        for (int m = 0; m < N_MEMS; m++) begin
          for (int i = 0; i < layout.spare_rows(c, m); i++)
          plan.records.push_back('{cluster: c, mem: m, col: 0, spare: i,
                                 addr: $urandom_range(0, 2047)});
          for (int j = 0; j < layout.spare_cols(c, m); j++)
          plan.records.push_back('{cluster: c, mem: m, col: 1, spare: j,
                                 addr: $urandom_range(0, 143)});
        end
        layout.sort_records(plan.records);
        while (fuse_image::pass_bits(
            plan.records.size()
        ) > FUSE_BITS / 2)
        void'(plan.records.pop_back());
        // A pass without records is never written.
        if (plan.records.size() != 0) begin
          plans.push_back(plan);
          foreach (plan.records[k]) plan.records[k].addr = plan.records[k].addr ^ 1;
          plans.push_back(plan);
        end
      end
    endcase
  endfunction

  // Repair-done budget: 150 records in four passes on the widest segments,
  // two link stages each way.
  function automatic void setup_budget();
    int per_pass[MAX_PASSES] = '{38, 38, 37, 37};
    layout.widest_types();
    default_links(2);
    fuse_latency = 4;
    fuse_stall_pct = 0;
    reset_at = -1;
    plans.delete();
    overlong = 1'b0;
    foreach (per_pass[p]) plan_pass(per_pass[p], 1'b0, 1'b0, 1'b1);
  endfunction

  // Every slot as long in every cluster, so every chain is opened paced. A
  // slow fuse array makes slots wait, so paced loads fail and are loaded
  // again after a length check, and a faulty chain fails both loads.
  function automatic void setup_paced(int n);
    layout.widest_types();
    random_links();
    fuse_latency = n % 2 == 0 ? $urandom_range(4, 7) : $urandom_range(30, 60);
    fuse_stall_pct = n % 2 == 0 ? 0 : $urandom_range(20, 60);
    reset_at = -1;
    random_plan(60, 1'b0);
    if (n % 3 == 2) begin
      victim = $urandom_range(0, N_CLUSTERS - 1);
      if (n % 2 == 0) broken[victim] = 1'b1;
      else phys_len[victim] = layout.chain_len(victim) + 1;
    end
  endfunction

  // 150 records in two clusters and a slow fuse array. The store fills
  // before the start, the records behind it come late, and their chains are
  // closed and loaded again after a length check. Case 1 adds a chain with a
  // stuck bit, which fails its paced update and is not loaded again.
  function automatic void setup_crowd_slow(int n);
    int per_pass[MAX_PASSES] = '{38, 38, 37, 37};
    layout.widest_types();
    random_links();
    fuse_latency = $urandom_range(150, 200);
    fuse_stall_pct = $urandom_range(20, 60);
    reset_at = -1;
    plans.delete();
    overlong = 1'b0;
    foreach (per_pass[p]) begin
      pass_plan_t plan;
      bit taken[string];
      plan.flip = -1;
      while (plan.records.size() < per_pass[p]) begin
        boot_record_t r = random_record();
        string name;
        r.cluster = $urandom_range(0, 1);
        name = $sformatf("%0d.%0d.%0d.%0d", r.cluster, r.mem, r.col, r.spare);
        if (taken.exists(name)) continue;
        taken[name] = 1'b1;
        plan.records.push_back(r);
      end
      layout.sort_records(plan.records);
      plans.push_back(plan);
    end
    if (n == 1) begin
      victim = $urandom_range(2, N_CLUSTERS - 1);
      broken[victim] = 1'b1;
    end
  endfunction

  // Budget layout with one memory without spares (memory 0 of cluster 5), so
  // that cluster has a one-bit pad slot and a chain of 2,047 bits.
  function automatic void setup_mixed();
    int per_pass[MAX_PASSES] = '{38, 38, 37, 37};
    layout.widest_types();
    layout.types[1].spare_rows = 3'd0;
    layout.types[1].spare_cols = 2'd0;
    default_links(2);
    fuse_latency = 4;
    fuse_stall_pct = 0;
    reset_at = -1;
    plans.delete();
    overlong = 1'b0;
    foreach (per_pass[p]) plan_pass(per_pass[p], 1'b0, 1'b0, 1'b1);
  endfunction

  // Budget layout with 60 of the 150 records in slot 1, two spare rows of
  // memory 30 in each of clusters 0 to 29, and the rest outside slot 1.
  function automatic void setup_crowded();
    int per_pass[MAX_PASSES] = '{38, 38, 37, 37};
    layout.widest_types();
    default_links(2);
    fuse_latency = 4;
    fuse_stall_pct = 0;
    reset_at = -1;
    plans.delete();
    overlong = 1'b0;
    foreach (per_pass[p]) begin
      pass_plan_t plan;
      bit taken[string];
      plan.flip = -1;
      for (int k = p; k < 60; k += MAX_PASSES)
      plan.records.push_back('{cluster: k / 2, mem: N_MEMS - 2, col: 0, spare: k % 2,
                             addr: $urandom_range(0, 2047)});
      while (plan.records.size() < per_pass[p]) begin
        boot_record_t r = random_record();
        string name = $sformatf("%0d.%0d.%0d.%0d", r.cluster, r.mem, r.col, r.spare);
        if (r.mem == N_MEMS - 2 || taken.exists(name)) continue;
        taken[name] = 1'b1;
        plan.records.push_back(r);
      end
      layout.sort_records(plan.records);
      plans.push_back(plan);
    end
  endfunction

  // Many records on few memories, so the fuse reads outweigh the shifts.
  function automatic void setup_dense();
    layout.widest_types();
    default_links(2);
    fuse_latency = 4;
    fuse_stall_pct = 0;
    reset_at = -1;
    plans.delete();
    overlong = 1'b0;
    for (int p = 0; p < MAX_PASSES; p++) plan_pass(35, 1'b0, 1'b0, 1'b1);
  endfunction

  initial begin
    string name;
    int cases;
    bit [N_CLUSTERS-1:0] faulty;
    finished = 1'b0;
    errors = 0;
    checks = 0;
    runs = 0;
    worst_cycles = 0;
    reloads = 0;
    rst_n = 1'b0;
    layout = new(N_CLUSTERS, N_MEMS, TYPE_MAP);
    image = new();
    default_links(0);
    foreach (type_table[t]) type_table[t] = '0;
    if (!$value$plusargs("test=%s", name)) name = "random";
    if (!$value$plusargs("cases=%d", cases)) cases = 40;

    case ({
      LABEL, ":", name
    })
      "small:random", "small:faults", "small:reset": ;
      "tiny:random", "tiny:faults", "tiny:reset": cases = cases / 2;
      "full:random", "full:reset": cases = cases / 10 + 1;
      "small:edges", "tiny:edges": cases = 4;
      "small:dense": cases = 1;
      "small:paced": cases = 12;
      "full:paced": cases = 2;
      "full:budget": cases = 1;
      "mixed:budget_mixed", "full:budget_crowded": cases = 1;
      default: cases = 0;
    endcase

    for (int n = 0; n < cases; n++) begin
      faulty = '0;
      case (name)
        "random": setup_random(n);
        "faults": begin
          setup_faults(n);
          faulty[victim] = 1'b1;
        end
        "reset":  setup_reset();
        "edges":  setup_edges(n);
        "dense":  setup_dense();
        "budget_mixed": setup_mixed();
        "budget_crowded": setup_crowded();
        "paced": begin
          if (LABEL == "full") begin
            setup_crowd_slow(n);
            if (n == 1) faulty[victim] = 1'b1;
          end else begin
            setup_paced(n);
            if (n % 3 == 2) faulty[victim] = 1'b1;
          end
        end
        default:  setup_budget();
      endcase
      build_expectation();
      run_boot();
      check_boot(faulty);
      if (name == "faults" && n % 4 == 3) check(lost[victim], "cluster reset did not happen");
      if (name == "paced")
        for (int c = 0; c < clusters; c++) if (opens[c] > 1 && !faulty[c]) reloads++;
      if (name == "paced" && LABEL == "full")
        $display("%s paced: fuse latency %0d, %0d fuse reads, first shift in cycle %0d, last in cycle %0d, done after %0d",
                 LABEL, fuse_latency, fuse_count, first_shift, last_shift, boot_cycles);
      if (name == "dense") begin
        $display(
            "%s dense: %0d records in %0d passes, %0d fuse reads, %0d shift cycles, repair-done after %0d cycles",
            LABEL, records_total, plans.size(), fuse_count, layout.shift_cycles(), boot_cycles);
        $display("%s dense: first shift in cycle %0d, last in cycle %0d", LABEL, first_shift,
                 last_shift);
      end
      if (name == "budget_mixed") begin
        check(layout.seg_len(5, 0) == 1 && layout.chain_len(5) == 2047, $sformatf(
              "cluster 5 chain of %0d bits, expected 2,047", layout.chain_len(5)));
        for (int c = 0; c < clusters; c++)
        if (c != 5)
          check(layout.chain_len(c) == 2112, $sformatf(
                "cluster %0d chain of %0d bits, expected 2,112", c, layout.chain_len(c)));
      end
      if (name == "budget_crowded") begin
        int crowded = 0;
        foreach (plans[p])
        foreach (plans[p].records[k]) if (plans[p].records[k].mem == N_MEMS - 2) crowded++;
        check(crowded == 60, $sformatf("%0d records in slot 1, expected 60", crowded));
      end
      if (name == "budget" || name == "budget_mixed" || name == "budget_crowded") begin
        check(records_total == 150, $sformatf("%0d records in the budget image", records_total));
        check(boot_cycles <= budget_cycles, $sformatf(
              "repair-done after %0d cycles, budget %0d", boot_cycles, budget_cycles));
        $display(
            "%s budget: %0d memories, %0d records in %0d passes, %0d fuse bits, repair-done after %0d cycles",
            LABEL, N_CLUSTERS * N_MEMS, records_total, plans.size(), image.next_free, boot_cycles);
        $display("%s budget: %0d fuse reads, %0d shift cycles on every chain", LABEL, fuse_count,
                 layout.shift_cycles());
        $display(
            "%s budget: first shift in cycle %0d, last in cycle %0d (%0d cycles spent in shifting)",
            LABEL, first_shift, last_shift, last_shift - first_shift + 1);
        if (name == "budget") begin
          for (int c = 0; c < clusters; c++)
          check(opens[c] == 1, $sformatf(
                "cluster %0d opened %0d times, the paced load was not kept", c, opens[c]));
        end else begin
          int reopened = 0;
          for (int c = 0; c < clusters; c++) if (opens[c] > 1) reopened++;
          $display("%s %s: %0d chains opened more than once", LABEL, name, reopened);
        end
      end
    end

    if (name == "paced" && runs != 0 && LABEL == "full") begin
      check(reloads != 0, "no paced load had to be repeated, so the second load went untried");
      $display("%s paced: %0d healthy chains loaded a second time", LABEL, reloads);
    end

    if (runs != 0)
      $display(
          "%s %s: %0d boots, longest %0d cycles, %0d checks, %0d errors",
          LABEL,
          name,
          runs,
          worst_cycles,
          checks,
          errors
      );
    finished = 1'b1;
  end

endmodule
