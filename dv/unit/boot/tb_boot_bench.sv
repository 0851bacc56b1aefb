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
  localparam int STORE_RECORDS = 80;
  localparam int START_FREE = 9;  // the load may start with this many places free
  localparam int PASS_RECORDS[MAX_PASSES] = '{38, 38, 37, 37};  // records of a budget image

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
  logic [N_CLUSTERS-1:0] release_sent;
  logic [N_CLUSTERS-1:0] release_pend;
  int release_hold[N_CLUSTERS];
  int release_hold_max;  // +release_hold: DN_RELEASE of cluster c waits c mod (this + 1) cycles
  logic [N_CLUSTERS-1:0] shift;
  logic [N_CLUSTERS-1:0] shift_data;
  logic [N_CLUSTERS-1:0] link_ready;

  tj_fuse_rd_if fuse_rd ();
  tj_chain_port_if chain[N_CLUSTERS] ();

  function automatic int release_lag(int c);
    return c % (release_hold_max + 1);
  endfunction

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
    assign chain[c].release_sent = release_sent[c];
    // Like the hub's link port: DN_RELEASE leaves at the earliest in the cycle
    // after its request, may wait behind other messages (+release_hold), and is
    // dropped when the link is lost first.
    assign release_sent[c] = release_pend[c] && release_hold[c] == 0 && link_ready[c];
    always @(posedge clk) begin
      if (!rst_n || !link_ready[c] || release_sent[c]) release_pend[c] <= 1'b0;
      if (release_hold[c] != 0) release_hold[c] <= release_hold[c] - 1;
      if (rst_n && release_req[c] && link_ready[c]) begin
        release_pend[c] <= 1'b1;
        release_hold[c] <= release_lag(c);
      end
    end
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
  bit data_one[N_CLUSTERS];  // a 1 left the chain among out-stream bits 0 to L-1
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
  int seg_start[N_CLUSTERS][MAX_MEMS];  // chain position of each collar's bit 0
  int stuck_mem[N_CLUSTERS];  // collar whose shift enable is stuck, -1 none
  bit stuck_value[N_CLUSTERS];
  int first_at[N_CLUSTERS];  // cycle of the first shift of the first load, -1 none
  bit first_paced[N_CLUSTERS];  // the first OPEN was LCH_OPEN_PACED
  int release_at[N_CLUSTERS];  // cycles from reset release to DN_RELEASE, -1 none
  bit refuse_owed[N_CLUSTERS];  // the command was taken while the link was down
  int drop_cluster;  // cluster whose link drops near the end of the boot, -1 none
  int drop_start;  // first cycle without a ready link, counted like since_reset
  int drop_len;
  int since_reset;

  function automatic void cluster_reset(int c);
    chain_q[c].delete();
    for (int k = 0; k < phys_len[c]; k++) chain_q[c].push_back(1'b0);
    chain_open[c] = 0;
    updated[c] = 0;
    marker_ok[c] = 0;
  endfunction

  function automatic void chain_clear(int c);
    foreach (chain_q[c][k]) chain_q[c][k] = 1'b0;
  endfunction

  // One cycle of a chain with a stuck collar. The stuck collar shifts on its
  // stuck value and the others on the hub's shift, each taking the old bit 0
  // of the collar before it. Collar 0 takes 0 in idle cycles.
  function automatic bit stuck_step(int c, bit shift_now, bit data);
    bit out = chain_q[c][0];
    bit old_bits[$] = chain_q[c];
    for (int m = 0; m < N_MEMS; m++) begin
      int start = seg_start[c][m];
      int length = layout.seg_len(c, m);
      bit enable = m == stuck_mem[c] ? stuck_value[c] : shift_now;
      bit feed = m == 0 ? (shift_now ? data : 1'b0) : old_bits[seg_start[c][m-1]];
      if (enable) begin
        for (int k = 0; k < length - 1; k++) chain_q[c][start+k] = old_bits[start+k+1];
        chain_q[c][start+length-1] = feed;
      end
    end
    return out;
  endfunction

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
        refuse_owed[c] = 1'b0;
      end
    end else begin
      for (int c = 0; c < clusters; c++) begin
        bit losing;
        losing = !lost[c] && lose_at[c] >= 0 && shifts[c] == lose_at[c] && chain_open[c];

        // chain bits
        if (stuck_mem[c] >= 0 && !(shift[c] && link_ready[c] && !losing))
          void'(stuck_step(c, 1'b0, 1'b0));
        if (shift[c] && link_ready[c] && !losing) begin
          bit out;
          if (!chain_open[c]) fail($sformatf("cluster %0d: shift with no chain open", c));
          if (cmd_busy[c]) fail($sformatf("cluster %0d: shift with a command outstanding", c));
          if ($isunknown(shift_data[c])) fail($sformatf("cluster %0d: unknown shift data", c));
          if (stuck_mem[c] >= 0) begin
            out = stuck_step(c, 1'b1, shift_data[c]);
          end else begin
            out = chain_q[c].pop_front();
            chain_q[c].push_back(shift_data[c]);
          end
          if (broken[c]) out = 1'b0;
          if (opens[c] == 1 && shifts[c] == 0) first_at[c] = now;
          last_out[c] = {out, last_out[c][15:1]};
          if (out && shifts[c] < open_len[c]) data_one[c] = 1'b1;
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
          refuse_owed[c] = !link_ready[c];
          cmd_wait[c] <= !link_ready[c] ? 1 :
              round_trip[c] + (cmd[c] == LCH_OPEN ? 2 * (int'(cmd_length[c]) + MARKER_W) + 6 : 0);
          cmd_busy[c] <= 1'b1;
        end else if (cmd_wait[c] == 1) begin
          cmd_wait[c] <= 0;
          cmd_busy[c] <= 1'b0;
          cmd_ack[c]  <= 1'b1;
          if (!link_ready[c] || refuse_owed[c]) begin
            refuse_owed[c] = 1'b0;
            cmd_refused[c] <= 1'b1;
          end else if (cmd_q[c] inside {LCH_OPEN, LCH_OPEN_PACED}) begin
            chain_clear(c);
            chain_open[c] = 1'b1;
            shifts[c] = 0;
            paced[c] = cmd_q[c] == LCH_OPEN_PACED;
            if (opens[c] == 1) first_paced[c] = paced[c];
            pace_ok[c] = 1'b1;
            data_one[c] = 1'b0;
            check_ok[c] = paced[c] ||
                (!broken[c] && stuck_mem[c] < 0 && phys_len[c] == open_len[c]);
            cmd_marker_ok[c] <= check_ok[c];
          end else if (!chain_open[c]) begin
            cmd_refused[c] <= 1'b1;
          end else if (cmd_q[c] == LCH_CLOSE) begin
            chain_open[c] = 1'b0;
            closes[c]++;
          end else begin
            chain_open[c] = 1'b0;
            if (shifts[c] == open_len[c] + MARKER_W && last_out[c] == CHAIN_MARKER && !data_one[c] &&
                check_ok[c] && pace_ok[c]) begin
              cmd_marker_ok[c] <= 1'b1;
              marker_ok[c] = 1'b1;
              updated[c]   = 1'b1;
            end else if (!broken[c] && stuck_mem[c] < 0 && phys_len[c] == expected_len[c]) begin
              $display("%s cluster %0d: %0d shifts for length %0d, last 16 out 0x%04h, pace %0s", LABEL,
                       c, shifts[c], open_len[c], last_out[c], pace_ok[c] ? "kept" : "broken");
            end
          end
        end else if (cmd_wait[c] != 0) begin
          cmd_wait[c] <= cmd_wait[c] - 1;
        end

        // Link drop of the release window test. It acts like the hub port at
        // an UP_HELLO and comes after the commands, so that its refusal of the
        // command owed replaces an answer due in the same cycle.
        if (c == drop_cluster && since_reset + 1 >= drop_start &&
            since_reset + 1 < drop_start + drop_len) begin
          lost[c] = 1'b1;
          link_ready[c] <= 1'b0;
          if (since_reset + 1 == drop_start && (cmd_wait[c] != 0 || cmd_req[c])) begin
            refuse_owed[c] = 1'b0;
            cmd_wait[c] <= 0;
            cmd_busy[c] <= 1'b0;
            cmd_ack[c] <= 1'b1;
            cmd_refused[c] <= 1'b1;
            cmd_marker_ok[c] <= 1'b0;
          end
        end

        if (release_req[c] && release_at[c] < 0) release_at[c] = since_reset;
        if (release_sent[c]) releases[c]++;
      end
    end
  end

  // ERROR CODES AND TIMELINE
  int crc_errors;
  int chain_errors;
  int other_errors;
  int first_shift;
  int last_shift;
  int done_at;  // first cycle with done high
  int chain_error_at;  // cycle of the first ERR_CHAIN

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
      done_at <= -1;
      chain_error_at <= -1;
    end else begin
      since_reset <= since_reset + 1;
      if (done && done_at < 0) done_at <= since_reset;
      if (err_valid && err_code == ERR_CHAIN && chain_error_at < 0) chain_error_at <= since_reset;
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
  int expect_spares;  // distinct spares named by valid passes
  int boot_cycles;
  int reset_at;  // cycle after reset release for a mid-boot reset, -1 never
  int reset_len;
  bit reset_in_shift;  // the mid-boot reset came after the first shift
  int runs;
  int worst_cycles;
  int records_total;
  bit spares_only;  // random records name only spares that exist

  function automatic boot_record_t random_record();
    boot_record_t r;
    do begin
      r.cluster = $urandom_range(0, N_CLUSTERS - 1);
      r.mem = $urandom_range(0, N_MEMS - 1);
    end while (layout.spare_rows(
        r.cluster, r.mem
    ) + layout.spare_cols(
        r.cluster, r.mem
    ) == 0 && (spares_only || $urandom_range(
        0, 9
    ) != 0));
    r.col = layout.spare_cols(r.cluster, r.mem) != 0 &&
        (layout.spare_rows(r.cluster, r.mem) == 0 || $urandom_range(0, 2) == 0);
    r.spare = r.col ? $urandom_range(0, layout.spare_cols(r.cluster, r.mem) - 1) : $urandom_range(
        0, layout.spare_rows(r.cluster, r.mem) > 0 ? layout.spare_rows(r.cluster, r.mem) - 1 : 3);
    r.addr = r.col ? $urandom_range(0, 143) :
        $urandom_range(0, (1 << layout.line_bits(r.cluster, r.mem)) - 1);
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
    plan.records = sorted_records(plan.records, layout);
    if (bad) plan.flip = $urandom_range(0, fuse_image::pass_bits(plan.records.size()) - 1);
    plans.push_back(plan);
  endfunction

  function automatic string spare_name(boot_record_t r);
    return $sformatf("%0d.%0d.%0d.%0d", r.cluster, r.mem, r.col, r.spare);
  endfunction

  function automatic void build_expectation();
    bit named_spare[string];
    image = new();
    expect_found = 0;
    expect_bad = 0;
    expect_applied = 0;
    expect_spares = 0;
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
        if (!named_spare.exists(spare_name(r))) expect_spares++;
        named_spare[spare_name(r)] = 1'b1;
        if (r.col) begin
          expect_state[r.cluster][r.mem].col_en[r.spare]  = 1'b1;
          expect_state[r.cluster][r.mem].col_bit[r.spare] = r.addr & 8'hFF;
        end else begin
          expect_state[r.cluster][r.mem].row_en[r.spare] = 1'b1;
          expect_state[r.cluster][r.mem].row_addr[r.spare] = r.addr &
              ((1 << layout.line_bits(r.cluster, r.mem)) - 1);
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
      int total = 0;
      for (int m = N_MEMS - 1; m >= 0; m--) begin
        seg_start[c][m] = total;
        total += layout.seg_len(c, m);
      end
      expected_len[c] = layout.chain_len(c);
      if (phys_len[c] == 0) phys_len[c] = expected_len[c];
      if (stuck_mem[c] >= 0 && phys_len[c] != expected_len[c])
        fail($sformatf("cluster %0d: a stuck enable needs the chain at its own length", c));
      lost[c] = 1'b0;
      releases[c] = 0;
      release_at[c] = -1;
      opens[c] = 0;
      closes[c] = 0;
      first_at[c] = -1;
      first_paced[c] = 1'b0;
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
      reset_in_shift = first_shift >= 0 && !done;
      rst_n = 1'b0;
      repeat (reset_len) @(negedge clk);
      crc_errors   = 0;
      chain_errors = 0;
      other_errors = 0;
      for (int c = 0; c < clusters; c++) begin
        releases[c]  = 0;
        release_at[c] = -1;
        updated[c]   = 1'b0;
        marker_ok[c] = 1'b0;
        opens[c] = 0;
        first_at[c] = -1;
        first_paced[c] = 1'b0;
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

    // First load: every chain opened paced and started in one cycle
    begin
      int start = -1;
      for (int c = 0; c < clusters; c++) begin
        if (opens[c] == 0) continue;
        check(first_paced[c], $sformatf("cluster %0d: first OPEN not LCH_OPEN_PACED", c));
        if (first_at[c] < 0) continue;
        if (start < 0) start = first_at[c];
        check(first_at[c] == start, $sformatf(
              "cluster %0d: first shift in cycle %0d, another chain's in cycle %0d", c,
              first_at[c], start));
      end
    end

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

    // Single load
    // While the store keeps more than START_FREE places free the load waits
    // for every record, so none can be late and no chain is loaded twice,
    // however slow the array.
    if (expect_spares < STORE_RECORDS - START_FREE) begin
      single_loads++;
      for (int c = 0; c < clusters; c++)
      if (!lost[c])
        check(opens[c] == 1, $sformatf(
              "cluster %0d opened %0d times with %0d spares named, all of them stored before the start",
              c, opens[c], expect_spares));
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
      stuck_mem[c] = -1;
      stuck_value[c] = 1'b0;
    end
    drop_cluster = -1;
    drop_start = 0;
    drop_len = 0;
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
      stuck_mem[c] = -1;
      stuck_value[c] = 1'b0;
    end
    drop_cluster = -1;
    drop_start = 0;
    drop_len = 0;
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
  int single_loads;  // boots whose records all fit the store before the start
  int budget_cycles = 6000;
  int link_stages = 2;  // stages per direction of a budget case, +stages=
  int budget_latency = 4;  // fuse answer of a budget case, +fuse_latency=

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
      // A one-bit chain is made longer instead, because a length of 0 means
      // the chain's own length to the model.
      2: phys_len[victim] = layout.chain_len(victim) + (layout.chain_len(victim) == 1 ? 1 : -1);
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
    reset_at  = $urandom_range(0, 60 + 5 * 128 + 2 * layout.shift_cycles());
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
        plan.records = sorted_records(plan.records, layout);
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

  // Random types with row segments, random links and records
  function automatic void setup_segmented();
    layout.random_types(1);
    random_links();
    fuse_latency = $urandom_range(4, 7);
    fuse_stall_pct = $urandom_range(0, 1) ? 0 : $urandom_range(5, 40);
    reset_at = -1;
    random_plan(40, 1'b1);
  endfunction

  // Budget image on 66-bit segments of every row segment count
  function automatic void setup_budget_segmented();
    budget_defaults();
    layout.widest_types(1);
    plan_budget_passes();
  endfunction

  // Random records on the widest segments
  function automatic void setup_budget();
    budget_defaults();
    plan_budget_passes();
  endfunction

  // Slow fuse arrays with up to 90 spares named. A chain loses its pace only
  // when records overflow the store, and a faulty chain is never updated.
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
    budget_defaults();
    random_links();
    fuse_latency = $urandom_range(150, 200);
    fuse_stall_pct = $urandom_range(20, 60);
    foreach (PASS_RECORDS[p]) begin
      pass_plan_t plan;
      bit taken[string];
      plan.flip = -1;
      while (plan.records.size() < PASS_RECORDS[p]) begin
        boot_record_t r = random_record();
        string name;
        r.cluster = $urandom_range(0, 1);
        name = $sformatf("%0d.%0d.%0d.%0d", r.cluster, r.mem, r.col, r.spare);
        if (taken.exists(name)) continue;
        taken[name] = 1'b1;
        plan.records.push_back(r);
      end
      plan.records = sorted_records(plan.records, layout);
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
    budget_defaults();
    layout.types[1].spare_rows = 3'd0;
    layout.types[1].spare_cols = 2'd0;
    plan_budget_passes();
  endfunction

  // Budget layout with 60 of the 150 records in slot 1, two spare rows of
  // memory 30 in each of clusters 0 to 29, and the rest outside slot 1.
  function automatic void setup_crowded();
    budget_defaults();
    foreach (PASS_RECORDS[p]) begin
      pass_plan_t plan;
      bit taken[string];
      plan.flip = -1;
      for (int k = p; k < 60; k += MAX_PASSES)
      plan.records.push_back('{cluster: k / 2, mem: N_MEMS - 2, col: 0, spare: k % 2,
                             addr: $urandom_range(0, 2047)});
      while (plan.records.size() < PASS_RECORDS[p]) begin
        boot_record_t r = random_record();
        string name = $sformatf("%0d.%0d.%0d.%0d", r.cluster, r.mem, r.col, r.spare);
        if (r.mem == N_MEMS - 2 || taken.exists(name)) continue;
        taken[name] = 1'b1;
        plan.records.push_back(r);
      end
      plan.records = sorted_records(plan.records, layout);
      plans.push_back(plan);
    end
  endfunction

  // Many records on few memories, so the fuse reads outweigh the shifts.
  function automatic void setup_dense();
    budget_defaults();
    for (int p = 0; p < MAX_PASSES; p++) plan_pass(35, 1'b0, 1'b0, 1'b1);
  endfunction

  // BUDGET LAYOUTS
  // 150 records in four passes on the widest segments, fuse data
  // budget_latency cycles after the strobe, and link_stages stages on every
  // link in each direction.
  // A setup calls budget_defaults first and then changes what differs.
  function automatic void budget_defaults();
    layout.widest_types();
    default_links(link_stages);
    fuse_latency = budget_latency;
    fuse_stall_pct = 0;
    reset_at = -1;
    plans.delete();
    overlong = 1'b0;
  endfunction

  function automatic void plan_budget_passes();
    foreach (PASS_RECORDS[p]) plan_pass(PASS_RECORDS[p], 1'b0, 1'b0, 1'b1);
  endfunction

  function automatic boot_record_t spare_of(int c, int m, bit col, int spare);
    boot_record_t r;
    r.cluster = c;
    r.mem = m;
    r.col = col;
    r.spare = spare;
    r.addr = col ? $urandom_range(0, 143) : $urandom_range(0, (1 << layout.line_bits(c, m)) - 1);
    return r;
  endfunction

  function automatic void add_spares(ref boot_record_t pool[$], input int c, input int m);
    for (int i = 0; i < layout.spare_rows(c, m); i++) pool.push_back(spare_of(c, m, 1'b0, i));
    for (int j = 0; j < layout.spare_cols(c, m); j++) pool.push_back(spare_of(c, m, 1'b1, j));
  endfunction

  // Deals the records over four passes in turn, each pass in record order.
  function automatic void deal_passes(boot_record_t records[$]);
    pass_plan_t deal[MAX_PASSES];
    foreach (deal[p]) deal[p].flip = -1;
    foreach (records[k]) deal[k%MAX_PASSES].records.push_back(records[k]);
    foreach (deal[p]) begin
      deal[p].records = sorted_records(deal[p].records, layout);
      if (deal[p].records.size() != 0) plans.push_back(deal[p]);
    end
  endfunction

  function automatic void pick_clusters(ref int chosen[$], input int count);
    int all[$];
    for (int c = 0; c < clusters; c++) all.push_back(c);
    all.shuffle();
    chosen.delete();
    for (int k = 0; k < count; k++) chosen.push_back(all[k]);
  endfunction

  // Every type at random places, with two types without spares and two with
  // segments under 16 bits.
  function automatic void setup_types();
    budget_defaults();
    layout.random_types();
    layout.types[0].spare_rows = 3'd0;
    layout.types[0].spare_cols = 2'd0;
    layout.types[1].spare_rows = 3'd0;
    layout.types[1].spare_cols = 2'd0;
    layout.types[2].spare_rows = 3'd1;
    layout.types[2].spare_cols = 2'd0;
    layout.types[3].spare_rows = 3'd0;
    layout.types[3].spare_cols = 2'd1;
    plan_budget_passes();
  endfunction

  // Cluster 0 of 32 widest memories, the others with two of them among pads.
  // Records go into both kinds of chain.
  function automatic void setup_one_long();
    boot_record_t long_pool[$];
    boot_record_t short_pool[$];
    boot_record_t records[$];
    budget_defaults();
    layout.types[1].spare_rows = 3'd0;
    layout.types[1].spare_cols = 2'd0;
    for (int m = 0; m < N_MEMS; m++) add_spares(long_pool, 0, m);
    for (int c = 1; c < clusters; c++) for (int m = 0; m < N_MEMS; m++) add_spares(short_pool, c, m);
    long_pool.shuffle();
    short_pool.shuffle();
    for (int k = 0; k < 60; k++) records.push_back(long_pool[k]);
    for (int k = 0; k < 90; k++) records.push_back(short_pool[k]);
    records.shuffle();
    deal_passes(records);
  endfunction

  // 25 clusters with spare row 0 of slot 0 and the other five spares of slot 1
  function automatic void setup_sparse_first();
    int chosen[$];
    boot_record_t records[$];
    budget_defaults();
    pick_clusters(chosen, 25);
    foreach (chosen[k]) begin
      boot_record_t slot1[$];
      records.push_back(spare_of(chosen[k], N_MEMS - 1, 1'b0, 0));
      add_spares(slot1, chosen[k], N_MEMS - 2);
      void'(slot1.pop_front());
      foreach (slot1[i]) records.push_back(slot1[i]);
    end
    deal_passes(records);
  endfunction

  // Every spare of one slot in 25 clusters
  function automatic void setup_full_slot(int slot);
    int chosen[$];
    boot_record_t records[$];
    budget_defaults();
    pick_clusters(chosen, 25);
    foreach (chosen[k]) add_spares(records, chosen[k], N_MEMS - 1 - slot);
    deal_passes(records);
  endfunction

  function automatic void setup_one_cluster();
    boot_record_t pool[$];
    boot_record_t records[$];
    int c = $urandom_range(0, clusters - 1);
    budget_defaults();
    for (int m = 0; m < N_MEMS; m++) add_spares(pool, c, m);
    pool.shuffle();
    for (int k = 0; k < 150; k++) records.push_back(pool[k]);
    deal_passes(records);
  endfunction

  // Four passes drawn from 50 spares, so they rewrite each other's spares
  function automatic void setup_rewrites();
    boot_record_t pool[$];
    bit taken[string];
    budget_defaults();
    while (pool.size() < 50) begin
      boot_record_t r = random_record();
      string key = $sformatf("%0d.%0d.%0d.%0d", r.cluster, r.mem, r.col, r.spare);
      if (taken.exists(key)) continue;
      taken[key] = 1'b1;
      pool.push_back(r);
    end
    foreach (PASS_RECORDS[p]) begin
      pass_plan_t plan;
      plan.flip = -1;
      pool.shuffle();
      for (int k = 0; k < PASS_RECORDS[p]; k++)
      plan.records.push_back(
          spare_of(pool[k].cluster, pool[k].mem, pool[k].col, pool[k].spare));
      plan.records = sorted_records(plan.records, layout);
      plans.push_back(plan);
    end
  endfunction

  // 256 words with a mux of 16 and four spare rows, so every field is 5 bits
  // and records fill the first fields of every chain.
  function automatic void setup_dense_fields();
    boot_record_t records[$];
    type_entry_t e = '0;
    e.addr_bits = 4'd8;
    e.col_bits = 3'd4;
    e.width = 8'd32;
    e.latency = 2'd1;
    e.spare_rows = 3'd4;
    e.spare_cols = 2'd0;
    e.weight = 8'd1;
    budget_defaults();
    foreach (layout.types[t]) layout.types[t] = e;
    for (int field = 0; records.size() < 150; field++) begin
      int order[$];
      pick_clusters(order, clusters);
      foreach (order[k])
      if (records.size() < 150)
        records.push_back(spare_of(order[k], N_MEMS - 1 - field / 4, 1'b0, field % 4));
    end
    deal_passes(records);
  endfunction

  // Budget layout with one collar's shift enable stuck
  function automatic void setup_stuck(int n, bit value);
    budget_defaults();
    plan_budget_passes();
    case (n % 4)
      0: begin
        victim = 9 % clusters;
        stuck_mem[victim] = 5 % N_MEMS;
      end
      1: begin
        victim = $urandom_range(0, clusters - 1);
        stuck_mem[victim] = 0;
      end
      2: begin
        victim = $urandom_range(0, clusters - 1);
        stuck_mem[victim] = N_MEMS - 1;
      end
      default: begin
        victim = $urandom_range(0, clusters - 1);
        stuck_mem[victim] = $urandom_range(0, N_MEMS - 1);
      end
    endcase
    stuck_value[victim] = value;
  endfunction

  // Even cases boot once, and odd ones boot the same image with a reset
  // inside the shift window of the boot before.
  bit saved_chain[N_CLUSTERS][$];
  int window_first;
  int window_last;

  function automatic void setup_budget_reset(int n);
    if (n % 2 == 0) begin
      setup_budget();
      return;
    end
    reset_at  = $urandom_range(window_first + 10, window_last - 10);
    reset_len = $urandom_range(1, 10);
  endfunction

  // Confirms that a budget case built the layout and records it names.
  function automatic void check_layout(string name);
    int in_slot[MAX_MEMS];
    int rewrites = 0;
    int widest_offset = 0;
    bit cluster_seen[MAX_CLUSTERS];
    bit named[string];
    foreach (in_slot[s]) in_slot[s] = 0;
    foreach (cluster_seen[c]) cluster_seen[c] = 1'b0;
    foreach (plans[p]) begin
      bit in_pass[string];
      foreach (plans[p].records[k]) begin
        boot_record_t r = plans[p].records[k];
        string key = $sformatf("%0d.%0d.%0d.%0d", r.cluster, r.mem, r.col, r.spare);
        in_slot[N_MEMS-1-r.mem]++;
        cluster_seen[r.cluster] = 1'b1;
        if (named.exists(key) && !in_pass.exists(key)) rewrites++;
        in_pass[key] = 1'b1;
        if (layout.field_offset(r.cluster, r.mem, r.col, r.spare) > widest_offset)
          widest_offset = layout.field_offset(r.cluster, r.mem, r.col, r.spare);
      end
      foreach (in_pass[key]) named[key] = 1'b1;
    end

    case (name)
      "budget_types": begin
        int no_spares = 0;
        int short_segments = 0;
        for (int t = 0; t < TYPES; t++) begin
          int length = layout.types[t].spare_rows * (1 + layout.types[t].addr_bits -
                                                     layout.types[t].col_bits + layout.types[t].row_seg_bits) +
              layout.types[t].spare_cols * 9;
          if (length == 0) no_spares++;
          else if (length < 16) short_segments++;
        end
        check(no_spares >= 2 && short_segments >= 2, $sformatf(
              "%0d types without spares and %0d with short segments", no_spares, short_segments));
        for (int c = 0; c < clusters; c++) begin
          bit has[TYPES];
          foreach (has[t]) has[t] = 1'b0;
          for (int m = 0; m < N_MEMS; m++) has[layout.type_map[c][m]] = 1'b1;
          check(has.and() == 1'b1, $sformatf("cluster %0d lacks a type", c));
          for (int other = 0; other < c; other++) begin
            bit same = 1'b1;
            for (int m = 0; m < N_MEMS; m++)
            if (layout.type_map[c][m] != layout.type_map[other][m]) same = 1'b0;
            check(!same, $sformatf("clusters %0d and %0d have one type order", other, c));
          end
        end
      end
      "budget_pr1": begin
        check(layout.chain_len(0) == 2112, $sformatf("cluster 0 chain of %0d bits",
                                                     layout.chain_len(0)));
        for (int c = 1; c < clusters; c++)
        check(layout.chain_len(c) == 162, $sformatf(
              "cluster %0d chain of %0d bits, expected 162", c, layout.chain_len(c)));
        check(cluster_seen[0] && cluster_seen.sum() with (int'(item)) > 1,
              "records not in both kinds of chain");
      end
      "budget_pr2": begin
        int first_rows = 0;
        foreach (plans[p])
        foreach (plans[p].records[k])
        if (plans[p].records[k].mem == N_MEMS - 1 && !plans[p].records[k].col &&
            plans[p].records[k].spare == 0)
          first_rows++;
        check(in_slot[0] == 25 && first_rows == 25 && in_slot[1] == 125, $sformatf(
              "%0d records in slot 0 (%0d on spare row 0) and %0d in slot 1", in_slot[0],
              first_rows, in_slot[1]));
      end
      "budget_pr3a":
      check(in_slot[0] == 150, $sformatf("%0d records in slot 0, expected 150", in_slot[0]));
      "budget_pr3b":
      check(in_slot[1] == 150, $sformatf("%0d records in slot 1, expected 150", in_slot[1]));
      "budget_one_cluster":
      check(cluster_seen.sum() with (int'(item)) == 1, "records in more than one cluster");
      "budget_four_passes":
      check(plans.size() == 4 && rewrites >= 20, $sformatf(
            "%0d passes with %0d rewritten spares", plans.size(), rewrites));
      "budget_segmented": begin
        int segment_counts[3] = '{0, 0, 0};
        for (int c = 0; c < clusters; c++)
        for (int m = 0; m < N_MEMS; m++) segment_counts[layout.entry(c, m).row_seg_bits]++;
        check(segment_counts[1] != 0 && segment_counts[2] != 0, $sformatf(
              "%0d memories with two row segments and %0d with four", segment_counts[1],
              segment_counts[2]));
      end
      "budget_dense_fields": begin
        for (int c = 0; c < clusters; c++)
        check(layout.chain_len(c) == 640, $sformatf("cluster %0d chain of %0d bits", c,
                                                    layout.chain_len(c)));
        check(widest_offset < 25, $sformatf("a record at offset %0d", widest_offset));
      end
      default: ;
    endcase

    // Widest chains, and the 25 clusters of the review cases
    if (name == "budget_pr2" || name == "budget_pr3a" || name == "budget_pr3b" ||
        name == "budget_one_cluster" || name == "budget_four_passes" || name == "budget_segmented")
      for (int c = 0; c < clusters; c++)
      check(layout.chain_len(c) == 2112, $sformatf(
            "cluster %0d chain of %0d bits, expected 2,112", c, layout.chain_len(c)));
    if (name == "budget_pr2" || name == "budget_pr3a" || name == "budget_pr3b")
      check(cluster_seen.sum() with (int'(item)) == 25, $sformatf(
            "records in %0d clusters, expected 25", cluster_seen.sum() with (int'(item))));

    if (name == "budget_four_passes" || name == "budget_pr3a" || name == "budget_pr3b")
      $display("%s %s: %0d rewritten spares, records at offsets up to %0d", LABEL, name, rewrites,
               widest_offset);
  endfunction

  // RELEASE WINDOW
  // The end of a DN_RELEASE as the bench drives it: it leaves release_lag
  // cycles after the cycle following its request, or is dropped in the first
  // cycle of a link loss before then. -1 when it was never requested.
  function automatic int release_end(int c);
    int leave;
    if (release_at[c] < 0) return -1;
    leave = release_at[c] + 1 + release_lag(c);
    if (c == drop_cluster && drop_start <= leave && drop_start + drop_len > release_at[c])
      return drop_start > release_at[c] ? drop_start : release_at[c];
    return leave;
  endfunction

  // Returns 1 when the cluster failed the boot, 0 when it was released, -1
  // for neither.
  function automatic int check_window(int cluster, bit expect_fail, string where);
    bit [31:0] chain_err = status[63:32];
    bit [31:0] want_err = expect_fail ? 32'(1) << cluster : 32'(0);
    int last_end = -1;
    bit failed;
    bit released;
    check(done && !busy, {where, ": busy or done wrong after boot"});
    check(chain_err == want_err && status[3] == expect_fail, $sformatf(
          "%s: BOOT_CHAIN_ERR 0x%0h, expected 0x%0h", where, chain_err, want_err));
    check(crc_errors == 0 && other_errors == 0, {where, ": unexpected error code"});
    check(chain_errors == int'(expect_fail), $sformatf(
          "%s: %0d ERR_CHAIN, expected %0d", where, chain_errors, expect_fail));
    if (expect_fail)
      check(chain_error_at == done_at, $sformatf(
            "%s: ERR_CHAIN in cycle %0d, done rose in cycle %0d", where, chain_error_at, done_at));
    for (int c = 0; c < clusters; c++) begin
      int want = c == cluster && expect_fail ? 0 : 1;
      check(releases[c] == want, $sformatf(
            "%s: cluster %0d released %0d times, expected %0d", where, c, releases[c], want));
      if (release_end(c) > last_end) last_end = release_end(c);
    end
    check(last_end >= 0 && done_at == last_end + 1, $sformatf(
          "%s: done rose in cycle %0d, the last DN_RELEASE left or was dropped in cycle %0d",
          where, done_at, last_end));
    if (cluster < 0) return -1;

    failed = chain_err[cluster] && releases[cluster] == 0 && chain_errors == 1 &&
        chain_error_at == done_at;
    released = !chain_err[cluster] && releases[cluster] == 1;
    check(failed || released, $sformatf(
          "%s: cluster %0d neither failed nor released (BOOT_CHAIN_ERR 0x%0h, %0d DN_RELEASE, %0d ERR_CHAIN)",
          where, cluster, chain_err, releases[cluster], chain_errors));
    return failed ? 1 : released ? 0 : -1;
  endfunction

  // A healthy boot, then one cluster's link down for 1 to 3 cycles at every
  // cycle from shortly before its release request to shortly after done, at
  // each DN_RELEASE hold. The cluster fails when the loss starts before its
  // DN_RELEASE has left, and is released otherwise.
  task automatic release_window();
    layout.random_types();
    default_links(link_stages);
    fuse_latency = 4;
    fuse_stall_pct = 0;
    reset_at = -1;
    plans.delete();
    overlong = 1'b0;
    for (int p = 0; p < 2; p++) plan_pass($urandom_range(4, 12), 1'b0, 1'b0, 1'b1);
    build_expectation();

    for (int hold = 0; hold <= 2; hold++) begin
      int request_at[N_CLUSTERS];
      int done_ref;
      int shift_ref;
      release_hold_max = hold;

      // reference boot
      drop_cluster = -1;
      run_boot();
      check_boot('0);
      void'(check_window(-1, 1'b0, $sformatf("hold %0d, boot without loss", hold)));
      for (int c = 0; c < clusters; c++) request_at[c] = release_at[c];
      done_ref  = done_at;
      shift_ref = first_shift;

      for (int cluster = 0; cluster < clusters; cluster++) begin
        int leave = request_at[cluster] + 1 + release_lag(cluster);
        int outcomes[2] = '{0, 0};
        int wrong_boots = 0;
        string wrong = "";
        string wrong_outcome = "";
        check(request_at[cluster] >= 0 && request_at[cluster] - 4 > shift_ref, $sformatf(
              "hold %0d: cluster %0d release request in cycle %0d, first shift in cycle %0d",
              hold, cluster, request_at[cluster], shift_ref));

        for (int start = request_at[cluster] - 4; start <= done_ref + 3; start++) begin
          for (int length = 1; length <= 3; length++) begin
            int errors_before = errors;
            int outcome;
            bit expect_fail = start <= leave;
            string where = $sformatf(
                "hold %0d, cluster %0d down in cycles %0d to %0d, request in %0d",
                hold, cluster, start, start + length - 1, request_at[cluster]);
            drop_cluster = cluster;
            drop_start = start;
            drop_len = length;
            run_boot();
            while (since_reset < start + length + 2) @(negedge clk);
            outcome = check_window(cluster, expect_fail, where);
            if (outcome >= 0) outcomes[outcome]++;
            if (errors != errors_before) begin
              wrong_boots++;
              wrong = {wrong, $sformatf(" %0d/%0d", start - request_at[cluster], length)};
            end
            if (outcome != int'(expect_fail))
              wrong_outcome = {wrong_outcome, $sformatf(" %0d/%0d %0s", start - request_at[cluster],
                                length, outcome > 0 ? "failed" : outcome == 0 ? "released" : "neither")};
          end
        end
        check(outcomes[0] != 0 && outcomes[1] != 0, $sformatf(
              "hold %0d, cluster %0d: %0d boots failed the cluster and %0d released it",
              hold, cluster, outcomes[1], outcomes[0]));

        $display("%s release_window: hold %0d, cluster %0d held %0d, request in cycle %0d, done in %0d without loss, %0d boots failed it, %0d released it",
                 LABEL, hold, cluster, release_lag(cluster), request_at[cluster], done_ref,
                 outcomes[1], outcomes[0]);
        if (wrong_boots != 0)
          $display("%s release_window: hold %0d, cluster %0d, %0d boots wrong, loss start after the request/length:%s",
                   LABEL, hold, cluster, wrong_boots, wrong);
        if (wrong_outcome != "")
          $display("%s release_window: hold %0d, cluster %0d, outcome wrong, loss start after the request/length seen:%s",
                   LABEL, hold, cluster, wrong_outcome);
      end
    end
    drop_cluster = -1;
  endtask

  initial begin
    string name;
    int cases;
    bit budget;
    bit [N_CLUSTERS-1:0] faulty;
    finished = 1'b0;
    errors = 0;
    checks = 0;
    runs = 0;
    worst_cycles = 0;
    reloads = 0;
    single_loads = 0;
    rst_n = 1'b0;
    layout = new(N_CLUSTERS, N_MEMS, TYPE_MAP);
    image = new();
    default_links(0);
    foreach (type_table[t]) type_table[t] = '0;
    if (!$value$plusargs("test=%s", name)) name = "random";
    if (!$value$plusargs("cases=%d", cases)) cases = 40;
    if (!$value$plusargs("release_hold=%d", release_hold_max)) release_hold_max = 0;
    if (!$value$plusargs("stages=%d", link_stages)) link_stages = 2;
    if (!$value$plusargs("fuse_latency=%d", budget_latency)) budget_latency = 4;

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
      "shuffled:budget_types": cases = 2;
      "lopsided:budget_pr1", "full:budget_pr2", "full:budget_pr3a", "full:budget_pr3b": cases = 1;
      "full:budget_one_cluster", "full:budget_four_passes", "full:budget_dense_fields": cases = 1;
      "small:segmented", "tiny:segmented": cases = 20;
      "full:segmented", "shuffled:segmented", "full:budget_segmented": cases = 2;
      "full:stuck_enable", "full:stuck_enable_high", "full:budget_reset": cases = 4;
      default: cases = 0;
    endcase
    if (!(link_stages inside {[0 : 4]})) begin
      fail($sformatf("%0d link stages asked, the links take 0 to 4", link_stages));
      cases = 0;
    end
    if (budget_latency < 4) begin
      fail($sformatf("fuse answer after %0d cycles asked, the array takes at least 4", budget_latency));
      cases = 0;
    end

    budget = name.substr(0, 5) == "budget" || name.substr(0, 11) == "stuck_enable";
    for (int n = 0; n < cases; n++) begin
      faulty = '0;
      spares_only = budget;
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
        "budget_types": setup_types();
        "budget_pr1": setup_one_long();
        "budget_pr2": setup_sparse_first();
        "budget_pr3a": setup_full_slot(0);
        "budget_pr3b": setup_full_slot(1);
        "budget_one_cluster": setup_one_cluster();
        "budget_four_passes": setup_rewrites();
        "budget_dense_fields": setup_dense_fields();
        "budget_reset": setup_budget_reset(n);
        "segmented": setup_segmented();
        "budget_segmented": setup_budget_segmented();
        "stuck_enable", "stuck_enable_high": begin
          setup_stuck(n, name == "stuck_enable_high");
          faulty[victim] = 1'b1;
        end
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
      if (name != "budget_reset" || n % 2 == 0) build_expectation();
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
      check_layout(name);
      if (name == "stuck_enable" || name == "stuck_enable_high")
        $display("%s %s: collar %0d of cluster %0d stuck at %0d, BOOT_CHAIN_ERR 0x%08h, %0d OPEN",
                 LABEL, name, stuck_mem[victim], victim, stuck_value[victim], status[63:32],
                 opens[victim]);
      if (name == "budget_reset") begin
        if (n % 2 == 0) begin
          window_first = first_shift;
          window_last  = last_shift;
          for (int c = 0; c < clusters; c++) saved_chain[c] = chain_q[c];
        end else begin
          check(reset_in_shift, $sformatf("reset %0d cycles after release came outside shifting",
                                          reset_at));
          for (int c = 0; c < clusters; c++)
          check(saved_chain[c] == chain_q[c], $sformatf(
                "cluster %0d chain differs from the boot without reset", c));
          $display("%s budget_reset: reset %0d cycles after release for %0d cycles, shifts from %0d to %0d before",
                   LABEL, reset_at, reset_len, window_first, window_last);
        end
      end
      if (budget) begin
        int slowest;
        slowest = -1;
        check(records_total == 150, $sformatf("%0d records in the budget image", records_total));
        check(boot_cycles <= budget_cycles, $sformatf(
              "repair-done after %0d cycles, budget %0d", boot_cycles, budget_cycles));
        for (int c = 0; c < clusters; c++) begin
          if (faulty[c]) continue;
          check(release_at[c] >= 0 && release_at[c] <= budget_cycles, $sformatf(
                "cluster %0d released after %0d cycles, budget %0d", c, release_at[c],
                budget_cycles));
          if (release_at[c] > slowest) slowest = release_at[c];
        end
        $display(
            "%s %s: %0d memories, %0d records in %0d passes, %0d fuse bits, %0d link stages, fuse answer after %0d, repair-done after %0d cycles",
            LABEL, name, N_CLUSTERS * N_MEMS, records_total, plans.size(), image.next_free,
            link_stages, fuse_latency, boot_cycles);
        $display("%s %s: %0d fuse reads, %0d shifts on the longest chain, last release after %0d cycles",
                 LABEL, name, fuse_count, layout.shift_cycles(), slowest);
        $display(
            "%s %s: first shift in cycle %0d, last in cycle %0d (%0d cycles spent in shifting)",
            LABEL, name, first_shift, last_shift, last_shift - first_shift + 1);
        if (name == "budget_mixed" || name == "budget_crowded") begin
          int reopened;
          reopened = 0;
          for (int c = 0; c < clusters; c++) if (opens[c] > 1) reopened++;
          $display("%s %s: %0d chains opened more than once", LABEL, name, reopened);
        end else begin
          for (int c = 0; c < clusters; c++)
          check(opens[c] == 1, $sformatf(
                "cluster %0d opened %0d times, the paced load was not kept", c, opens[c]));
        end
      end
    end

    if (name == "release_window" && LABEL == "small") release_window();

    if (name == "paced" && runs != 0 && LABEL == "full") begin
      check(reloads != 0, "no paced load had to be repeated, so the second load went untried");
      $display("%s paced: %0d healthy chains loaded a second time", LABEL, reloads);
    end
    if (name == "paced" && runs != 0 && LABEL == "small") begin
      check(single_loads != 0, "no slow-array boot had all its records stored before the start");
      $display("%s paced: %0d of %0d boots checked for a single load, %0d healthy chains loaded twice",
               LABEL, single_loads, runs, reloads);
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
