// Formal harness of one cluster's repair chain: chain controller and three tiny collars.
module fv_chain
  import tj_pkg::*;
#(
    parameter int ADDR_BITS = 8,
    parameter int COL_BITS = 4,
    parameter int LAYOUT = 0,  // 1: one spare row and two pads, 2: three pads
    parameter bit ENABLE_FAULTS = 0,
    parameter bit PLAIN_ONLY = 0  // every OPEN is LCH_OPEN with L = LENGTH
) (
    input logic                          clk,
    input logic                          rst_n,
    // link side of the chain controller
    input logic                          cmd_valid,
    input link_chain_e                   cmd,
    input logic        [CHAIN_LEN_W-1:0] length,
    input logic                          refuse,
    input logic                          close,
    input logic                          shift,
    input logic                          shift_data,
    // management commands of the group sequencer
    input mg_op_e                        seq_mg_op,
    input logic                          seq_mg_all,
    input logic        [  MEM_IDX_W-1:0] seq_mg_mem,
    input logic                          seq_mg_col,
    input logic        [            1:0] seq_mg_spare,
    input logic                          seq_mg_en,
    input logic        [      ROW_W-1:0] seq_mg_addr,
    input logic                          repair_done,
    // stuck chain wire: into collar fault_at, or into the controller for N_MEMS
    input logic                          fault_en,
    input logic        [            1:0] fault_at,
    input logic                          fault_value,
    input logic                          fault_enable      // the fault is collar fault_at's chain_en_i
);

  // COLLARS
  // Two spare rows, no spares (pad segment) and one spare column.
  localparam int N_MEMS = 3;
  localparam int ROWS[N_MEMS] = LAYOUT == 2 ? '{0, 0, 0} : LAYOUT == 1 ? '{1, 0, 0} : '{2, 0, 0};
  localparam int COLS[N_MEMS] = LAYOUT == 0 ? '{0, 0, 1} : '{0, 0, 0};
  localparam int COUNT_W = CHAIN_LEN_W + 1;

  // Segment length as the chain layout gives it
  function automatic int segment_length(int spare_rows, int spare_cols);
    int row_bits;
    row_bits = ADDR_BITS - COL_BITS;
    if (spare_rows == 0 && spare_cols == 0) begin
      return 1;
    end
    return spare_rows * (1 + row_bits) + spare_cols * (1 + BIT_W);
  endfunction

  // Chain bits ahead of collar m, counted from the input end
  function automatic int position_of(int m);
    int total;
    total = 0;
    for (int k = 0; k < m; k++) begin
      total += segment_length(ROWS[k], COLS[k]);
    end
    return total;
  endfunction

  localparam int LENGTH = position_of(N_MEMS);

  // CHAIN CONTROLLER
  logic answer_valid;
  up_chain_t answer;
  logic idle;
  logic open;
  logic out_valid;
  logic out_data;
  logic mg_valid;
  mg_op_e mg_op;
  logic chain_en;
  logic chain_si;
  logic [N_MEMS:0] chain_link;
  logic [N_MEMS:0] chain_in;  // each wire as the flop behind it sees it
  logic [N_MEMS-1:0] collar_en;
  logic wire_fault;
  logic enable_fault;

  assign wire_fault   = fault_en && !fault_enable;
  assign enable_fault = fault_en && fault_enable;

  for (genvar m = 0; m <= N_MEMS; m++) begin : g_wire
    assign chain_in[m] = wire_fault && int'(fault_at) == m ? fault_value : chain_link[m];
  end

  for (genvar m = 0; m < N_MEMS; m++) begin : g_enable
    assign collar_en[m] = enable_fault && int'(fault_at) == m ? fault_value : chain_en;
  end

  tj_rchain u_rchain (
      .clk           (clk),
      .rst_n         (rst_n),
      .cmd_valid_i   (cmd_valid),
      .cmd_i         (cmd),
      .length_i      (length),
      .refuse_i      (refuse),
      .close_i       (close),
      .answer_valid_o(answer_valid),
      .answer_o      (answer),
      .idle_o        (idle),
      .open_o        (open),
      .shift_i       (shift),
      .shift_data_i  (shift_data),
      .out_valid_o   (out_valid),
      .out_data_o    (out_data),
      .mg_valid_o    (mg_valid),
      .mg_op_o       (mg_op),
      .chain_en_o    (chain_en),
      .chain_si_o    (chain_si),
      .chain_so_i    (chain_in[N_MEMS])
  );

  // Command bus register as in the cluster: chain commands take the bus over
  // the sequencer's, which never issues a capture, clear or update. With
  // stuck enables the sequencer is left out to keep the search short, so
  // captured contents are zero.
  cmd_t cmd_d;
  cmd_t cmd_q;

  always_comb begin
    cmd_d = '0;
    if (mg_valid) begin
      cmd_d.mg_op  = mg_op;
      cmd_d.mg_all = 1'b1;
    end else if (!ENABLE_FAULTS) begin
      cmd_d.mg_op = seq_mg_op;
      cmd_d.mg_all = seq_mg_all;
      cmd_d.mg_mem = seq_mg_mem;
      cmd_d.mg_col = seq_mg_col;
      cmd_d.mg_spare = seq_mg_spare;
      cmd_d.mg_en = seq_mg_en;
      cmd_d.mg_addr = seq_mg_addr;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cmd_q <= '0;
    end else begin
      cmd_q <= cmd_d;
    end
  end

  assign chain_link[0] = chain_si;

  for (genvar m = 0; m < N_MEMS; m++) begin : g_collar
    logic [RESP_W-1:0] resp;
    logic [7:0] func_rdata;
    logic func_busy;
    logic mem_ce;
    logic mem_we;
    logic [ADDR_BITS-1:0] mem_addr;
    logic [7:0] mem_wdata;
    logic [MAX_SPARE_ROWS-1:0] rr_en;
    logic [MAX_SPARE_ROWS-1:0][ROW_W-1:0] rr_addr;
    logic [MAX_SPARE_COLS-1:0] rc_en;
    logic [MAX_SPARE_COLS-1:0][BIT_W-1:0] rc_bit;

    tj_collar #(
        .ADDR_BITS (ADDR_BITS),
        .WIDTH     (8),
        .LATENCY   (1),
        .SPARE_ROWS(ROWS[m]),
        .SPARE_COLS(COLS[m]),
        .COL_BITS  (COL_BITS)
    ) u_collar (
        .clk          (clk),
        .rst_n        (rst_n),
        .mem_index_i  (MEM_IDX_W'(m)),
        .cmd_i        (cmd_q),
        .resp_o       (resp),
        .chain_en_i   (collar_en[m]),
        .chain_si_i   (chain_in[m]),
        .chain_so_o   (chain_link[m+1]),
        .repair_done_i(repair_done),
        .func_ce_i    (1'b0),
        .func_we_i    (1'b0),
        .func_addr_i  ('0),
        .func_wdata_i ('0),
        .func_rdata_o (func_rdata),
        .func_busy_o  (func_busy),
        .mem_ce_o     (mem_ce),
        .mem_we_o     (mem_we),
        .mem_addr_o   (mem_addr),
        .mem_wdata_o  (mem_wdata),
        .mem_rdata_i  ('0),
        .mem_rr_en_o  (rr_en),
        .mem_rr_addr_o(rr_addr),
        .mem_rc_en_o  (rc_en),
        .mem_rc_bit_o (rc_bit)
    );
  end

  // REFERENCE SHIFT REGISTER
  // It shifts with the chain, stuck wire included, knows every bit after a
  // clear and forgets them all on a capture. A stuck enable is not modelled.
  logic [LENGTH-1:0] ref_q;
  logic [LENGTH-1:0] known_q;
  logic [LENGTH-1:0] ref_shift;
  logic capture_cmd;
  logic clear_cmd;
  logic update_cmd;
  logic capture_q;
  logic clear_q;
  logic chain_out;
  logic out_known;

  assign capture_cmd = cmd_q.mg_op inside {MG_CAPTURE_ALL, MG_CAPTURE_NEW};
  assign clear_cmd   = cmd_q.mg_op == MG_CLEAR_SHADOW;
  assign update_cmd  = cmd_q.mg_op == MG_UPDATE;

  always_comb begin
    ref_shift = {ref_q[LENGTH-2:0], chain_si};
    for (int m = 0; m < N_MEMS; m++) begin
      if (wire_fault && int'(fault_at) == m) begin
        ref_shift[position_of(m)] = fault_value;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ref_q <= '0;
      known_q <= '1;
      capture_q <= 1'b0;
      clear_q <= 1'b0;
    end else begin
      capture_q <= capture_cmd;
      clear_q <= clear_cmd;
      if (clear_q) begin
        ref_q   <= '0;
        known_q <= '1;
      end else if (capture_q) begin
        known_q <= '0;
      end else if (chain_en) begin
        ref_q   <= ref_shift;
        known_q <= {known_q[LENGTH-2:0], 1'b1};
      end
    end
  end

  assign chain_out = wire_fault && int'(fault_at) == N_MEMS ? fault_value : ref_q[LENGTH-1];
  assign out_known = !enable_fault && ((wire_fault && int'(fault_at) == N_MEMS) || known_q[LENGTH-1]);

  // OUT-STREAM SINCE THE OPEN
  // The count and window restart at every OPEN and again when the capture
  // that ends a length check is sent, like the rule of the specification.
  logic [CHAIN_LEN_W-1:0] open_length_q;
  logic [COUNT_W-1:0] count_q;
  logic [MARKER_W-1:0] window_q;
  logic ones_q;  // a 1 left the chain below L
  logic open_q;
  logic capturing_q;  // the open is OPEN_ALL or OPEN_NEW
  logic plain_q;  // the open is LCH_OPEN
  logic checked_q;  // the length check is over
  logic captured_q;
  logic cleared_q;  // the clear has been sent
  logic wiped_q;  // the clear has taken effect
  logic probe_ok_q;
  logic marker_first_q;  // the first 16 bits into the chain were the marker
  logic link_en_q;  // a link shift in the last cycle
  logic rushed_q;  // a shift right after a link shift since the OPEN
  logic paced_q;  // the open is OPEN_PACED
  logic en_past_q;
  logic paused_q;  // two idle cycles between shifts of an OPEN_PACED load
  logic open_cmd;
  logic capture_sent;
  logic probing;
  logic check_end;
  logic [COUNT_W-1:0] expected;
  logic stream_ok;

  assign open_cmd = cmd_valid && !refuse && cmd inside {LCH_OPEN_ALL, LCH_OPEN_NEW, LCH_OPEN, LCH_OPEN_PACED};
  assign capture_sent = mg_valid && mg_op inside {MG_CAPTURE_ALL, MG_CAPTURE_NEW};
  assign probing = (capturing_q || plain_q) && !checked_q;
  assign expected = COUNT_W'(open_length_q) + COUNT_W'(MARKER_W);
  assign stream_ok = !ones_q && window_q == CHAIN_MARKER && count_q == expected;

  // LCH_OPEN sends no capture, so its check ends when the last of its L + 16
  // shifts has left the chain. The cluster answers no sooner.
  assign check_end = capture_sent || (probing && plain_q && count_q == expected);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      link_en_q <= 1'b0;
      rushed_q  <= 1'b0;
      paced_q   <= 1'b0;
      en_past_q <= 1'b0;
      paused_q  <= 1'b0;
    end else begin
      link_en_q <= chain_en && !probing;
      en_past_q <= chain_en;
      if (open_cmd) begin
        rushed_q <= 1'b0;
      end else if (chain_en && link_en_q) begin
        rushed_q <= 1'b1;
      end
      if (open_cmd) begin
        paced_q  <= cmd == LCH_OPEN_PACED;
        paused_q <= 1'b0;
      end else if (paced_q && !chain_en && !en_past_q && count_q != '0 && count_q < expected) begin
        paused_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_length_q <= '0;
      open_q <= 1'b0;
      capturing_q <= 1'b0;
      plain_q <= 1'b0;
      checked_q <= 1'b1;
      captured_q <= 1'b1;
      cleared_q <= 1'b0;
      wiped_q <= 1'b0;
      probe_ok_q <= 1'b0;
      marker_first_q <= 1'b0;
    end else begin
      if (open_cmd) begin
        open_length_q <= length;
        open_q <= 1'b1;
        capturing_q <= cmd inside {LCH_OPEN_ALL, LCH_OPEN_NEW};
        plain_q <= cmd == LCH_OPEN;
        checked_q <= 1'b0;
        captured_q <= 1'b0;
        cleared_q <= 1'b0;
        wiped_q <= 1'b0;
        marker_first_q <= 1'b1;
      end else begin
        if (clear_q) begin
          wiped_q <= 1'b1;
        end
        if (check_end) begin
          checked_q  <= 1'b1;
          probe_ok_q <= stream_ok;
        end
        if (capture_sent) begin
          captured_q <= 1'b1;
        end
        if (mg_valid && mg_op == MG_CLEAR_SHADOW) begin
          cleared_q <= 1'b1;
        end
        if (check_end && plain_q) begin
          marker_first_q <= 1'b1;
        end else if (chain_en && !captured_q && count_q < COUNT_W'(MARKER_W) &&
                     chain_si != CHAIN_MARKER[count_q[3:0]]) begin
          marker_first_q <= 1'b0;
        end
      end
      if (close || (cmd_valid && !refuse && cmd inside {LCH_UPDATE, LCH_CLOSE})) begin
        open_q <= 1'b0;
      end
      if (close) begin
        capturing_q <= 1'b0;
        plain_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || open_cmd || check_end) begin
      count_q  <= '0;
      window_q <= '0;
      ones_q   <= 1'b0;
    end else if (chain_en) begin
      count_q  <= count_q == '1 ? count_q : count_q + 1'b1;
      window_q <= {chain_in[N_MEMS], window_q[MARKER_W-1:1]};
      if (chain_in[N_MEMS] && count_q < COUNT_W'(open_length_q)) begin
        ones_q <= 1'b1;
      end
    end
  end

  logic update_rule;
  logic update_refused_q;
  logic update_answer;
  logic open_answer;
  logic length_right;

  assign update_rule = window_q == CHAIN_MARKER && count_q == expected && !rushed_q && !paused_q &&
      (!checked_q || probe_ok_q) && (captured_q || !ones_q);
  assign update_answer = answer_valid && answer.cmd == LCH_UPDATE;
  assign open_answer = answer_valid && !answer.refused && answer.cmd inside {LCH_OPEN_ALL, LCH_OPEN_NEW, LCH_OPEN};
  assign length_right = 32'(open_length_q) == LENGTH && !fault_en;

  // A stuck-at-1 enable shortens the chain, so an L that is wrong by the
  // same amount hides it. Such a pair of faults is left out, and with a
  // stuck enable the length properties are stated for the right L.
  logic single_fault;

  assign single_fault = !enable_fault || 32'(open_length_q) == LENGTH;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      update_refused_q <= 1'b0;
    end else if (cmd_valid && cmd == LCH_UPDATE) begin
      update_refused_q <= refuse || !open_q;
    end
  end

`ifdef FORMAL
  // PAST VALUES
  logic init_q = 1'b1;
  logic mg_past_q;
  logic [2:0] close_past_q;  // closes in the last three cycles
  logic rst_n_past_q;
  logic chain_en_past_q;
  logic probe_past_q;
  logic chain_out_past_q;
  logic fault_en_q;
  logic [1:0] fault_at_q;
  logic fault_value_q;
  logic fault_enable_q;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
    mg_past_q <= capture_cmd || clear_cmd || update_cmd;
    rst_n_past_q <= rst_n;
    close_past_q <= {close_past_q[1:0], close};
    chain_en_past_q <= chain_en;
    probe_past_q <= probing && chain_en;
    chain_out_past_q <= chain_in[N_MEMS];
    fault_en_q <= fault_en;
    fault_at_q <= fault_at;
    fault_value_q <= fault_value;
    fault_enable_q <= fault_enable;
  end

  // ENVIRONMENT
  // The link passes a chain command only while the controller is idle. A
  // close comes with a link restart, after which the cluster takes nothing
  // until the hub has seen its UP_READY, so no command or shift follows in
  // the next three cycles. A stuck wire or enable changes only during a
  // reset, and a stuck enable is placed only where the build asks for it.
  // Link shifts come at any spacing, pauses included. With PLAIN_ONLY the
  // only OPEN is LCH_OPEN at the right length, so that a whole length check
  // and load fit in the search.
  always_comb begin
    if (init_q) begin
      assume (!rst_n);
    end
    assume (!cmd_valid || idle);
    assume (!PLAIN_ONLY || !cmd_valid || !(cmd inside {LCH_OPEN_ALL, LCH_OPEN_NEW, LCH_OPEN_PACED}));
    assume (!PLAIN_ONLY || !cmd_valid || cmd != LCH_OPEN || 32'(length) == LENGTH);
    if (close || close_past_q != '0) begin
      assume (!shift && !cmd_valid);
    end
    assume (!(seq_mg_op inside {MG_CAPTURE_ALL, MG_CAPTURE_NEW, MG_UPDATE, MG_COMMIT, MG_CLEAR_SHADOW}));
    if (!init_q && rst_n && rst_n_past_q) begin
      assume (fault_en == fault_en_q && fault_at == fault_at_q && fault_value == fault_value_q &&
              fault_enable == fault_enable_q);
    end
    assume (ENABLE_FAULTS || !fault_enable);
    assume (!fault_enable || int'(fault_at) < N_MEMS);
  end

  // INDUCTION AIDS
  // The chain as one vector, numbered from the input end like the reference,
  // and the controller's records against the harness's.
  localparam int LEN0 = segment_length(ROWS[0], COLS[0]);
  localparam int LEN1 = segment_length(ROWS[1], COLS[1]);
  localparam int LEN2 = segment_length(ROWS[2], COLS[2]);

  logic [LENGTH-1:0] chain_bits;
  logic [N_MEMS-1:0] capture_seen;
  logic [N_MEMS-1:0] clear_seen;
  logic [N_MEMS-1:0] update_seen;

  for (genvar i = 0; i < LEN0; i++) begin : g_bits0
    assign chain_bits[i] = g_collar[0].u_collar.shadow_q[LEN0-1-i];
  end
  for (genvar i = 0; i < LEN1; i++) begin : g_bits1
    assign chain_bits[LEN0+i] = g_collar[1].u_collar.shadow_q[LEN1-1-i];
  end
  for (genvar i = 0; i < LEN2; i++) begin : g_bits2
    assign chain_bits[LEN0+LEN1+i] = g_collar[2].u_collar.shadow_q[LEN2-1-i];
  end

  for (genvar m = 0; m < N_MEMS; m++) begin : g_seen
    assign capture_seen[m] = g_collar[m].u_collar.mg_op_q inside {MG_CAPTURE_ALL, MG_CAPTURE_NEW};
    assign clear_seen[m]   = g_collar[m].u_collar.mg_op_q == MG_CLEAR_SHADOW;
    assign update_seen[m]  = g_collar[m].u_collar.mg_op_q == MG_UPDATE;
  end

  // Controller states in the order of their declaration, because yosys
  // cannot reach enum names through the hierarchy.
  logic st_idle;
  logic st_mg;
  logic st_clear;
  logic st_probe;
  logic st_settle;
  logic st_drain;
  logic st_check;

  assign st_idle   = u_rchain.state_q == 3'd0;
  assign st_mg     = u_rchain.state_q == 3'd1;
  assign st_clear  = u_rchain.state_q == 3'd2;
  assign st_probe  = u_rchain.state_q == 3'd3;
  assign st_settle = u_rchain.state_q == 3'd4;
  assign st_drain  = u_rchain.state_q == 3'd5;
  assign st_check  = u_rchain.state_q == 3'd6;

  // Out-stream bits below E are the cleared contents. With a stuck wire
  // every later bit is its value.
  logic [COUNT_W-1:0] zero_prefix;
  logic [COUNT_W-1:0] count;
  logic fresh;

  always_comb begin
    zero_prefix = COUNT_W'(LENGTH);
    if (wire_fault) begin
      zero_prefix = COUNT_W'(LENGTH - position_of(N_MEMS));
      for (int m = 0; m < N_MEMS; m++) begin
        if (int'(fault_at) == m) begin
          zero_prefix = COUNT_W'(LENGTH - position_of(m));
        end
      end
    end
  end

  assign count = u_rchain.count_q;
  assign fresh = wiped_q && !captured_q && u_rchain.watch_q && (!checked_q || probe_ok_q);

  // The management command of the controller's current state
  mg_op_e flight_op;

  always_comb begin
    if (st_clear || u_rchain.cmd_q == LCH_OPEN_PACED) begin
      flight_op = MG_CLEAR_SHADOW;
    end else if (u_rchain.cmd_q == LCH_OPEN_ALL) begin
      flight_op = MG_CAPTURE_ALL;
    end else if (u_rchain.cmd_q == LCH_OPEN_NEW) begin
      flight_op = MG_CAPTURE_NEW;
    end else if (u_rchain.cmd_q == LCH_UPDATE) begin
      flight_op = MG_UPDATE;
    end else begin
      flight_op = MG_COMMIT;
    end
  end

  logic open_kind;  // the controller runs the open the harness saw

  assign open_kind = plain_q ? u_rchain.cmd_q == LCH_OPEN : capturing_q && u_rchain.cmd_q inside {LCH_OPEN_ALL, LCH_OPEN_NEW};

  logic ref_ok;
  logic window_ok;
  logic clean_ok;

  always_comb begin
    ref_ok = known_q == '1;
    for (int p = 0; p < LENGTH; p++) begin
      if (!wire_fault) begin
        if (COUNT_W'(p) >= count) begin
          ref_ok &= !ref_q[p];
        end else if (count - 1 - COUNT_W'(p) < COUNT_W'(MARKER_W) && marker_first_q) begin
          ref_ok &= ref_q[p] == CHAIN_MARKER[4'(count-1-COUNT_W'(p))];
        end else if (probing) begin
          ref_ok &= !ref_q[p];
        end
      end else begin
        for (int m = 0; m < N_MEMS; m++) begin
          if (int'(fault_at) == m && p >= position_of(m)) begin
            ref_ok &= ref_q[p] == (COUNT_W'(p - position_of(m)) < count ? fault_value : 1'b0);
          end
        end
      end
    end
    window_ok = 1'b1;
    for (int j = 0; j < MARKER_W; j++) begin
      if (count < COUNT_W'(j + 1) || count - COUNT_W'(j + 1) < zero_prefix) begin
        window_ok &= !u_rchain.window_q[MARKER_W-1-j];
      end else if (wire_fault) begin
        window_ok &= u_rchain.window_q[MARKER_W-1-j] == fault_value;
      end
    end
    clean_ok = u_rchain.clean_q == !(rushed_q || paused_q || (count > zero_prefix && COUNT_W'(open_length_q) > zero_prefix
                                     && (wire_fault ? fault_value : 1'b1)));
  end

  // The aids describe a chain without a stuck enable, and the enable task
  // needs none.
  always_comb begin
    if (rst_n && !init_q && !ENABLE_FAULTS) begin
      h_chain_bits : assert (((chain_bits ^ ref_q) & known_q) == '0);
      h_capture : assert (capture_seen == {N_MEMS{capture_q}});
      h_clear : assert (clear_seen == {N_MEMS{clear_q}});
      h_update_seen : assert (update_seen == {N_MEMS{1'b0}} || update_seen == {N_MEMS{1'b1}});
      h_length : assert (u_rchain.length_q == open_length_q);
      h_checked :
      assert ((!captured_q || checked_q) && (!capturing_q || captured_q == checked_q) && (!plain_q || (!captured_q && !capturing_q)) &&
              (!paced_q || !checked_q));
      h_pace :
      assert (u_rchain.paced_q == paced_q && u_rchain.en_last_q == en_past_q && (!paused_q || paced_q) &&
              (!paced_q || (!capturing_q && !plain_q && !captured_q)));
      h_link_shift : assert (u_rchain.out_valid_q == link_en_q && (!probing || !rushed_q));
      h_count :
      assert (capture_sent ? (count == '0 && u_rchain.window_q == '0) :
                             (count == count_q && u_rchain.window_q == window_q));
      h_clean :
      assert (u_rchain.watch_q == !(captured_q || capture_sent) &&
              u_rchain.clean_q == (checked_q ? probe_ok_q && !rushed_q && (captured_q || !ones_q) :
                                   capture_sent ? stream_ok : !ones_q && !rushed_q && !paused_q));
      h_open : assert (u_rchain.open_q == (open_q || st_drain || st_check));
      h_drain : assert (!(st_drain || st_check) || u_rchain.cmd_q == LCH_UPDATE);
      h_quiet : assert (st_idle || st_probe || !chain_en);
      h_probe :
      assert (!(st_probe || st_settle) ||
              (probing && wiped_q && marker_first_q && open_kind && !clear_q && !capture_q &&
               u_rchain.sent_q == count + COUNT_W'(chain_en) && u_rchain.sent_q <= expected &&
               u_rchain.probe_q == chain_en && (!st_settle || (!chain_en && count == expected)) &&
               (!chain_en || chain_si == (count < COUNT_W'(MARKER_W) && CHAIN_MARKER[count[3:0]]))));
      h_probe_idle : assert ((st_probe || !u_rchain.probe_q) && (!st_idle || !probing));
      h_clear_way :
      assert (!st_clear || (probing && !wiped_q && count == '0 && u_rchain.watch_q && u_rchain.clean_q && open_kind));
      h_fresh : assert (!fresh || (ref_ok && window_ok && (!(wire_fault || marker_first_q) || clean_ok)));
      h_settled : assert ((u_rchain.watch_q && !checked_q) || !u_rchain.clean_q || length_right);
      h_plain :
      assert (capturing_q || (plain_q && !(checked_q && probe_ok_q)) ||
              !((u_rchain.open_q && !st_mg) || (st_mg && u_rchain.cmd_q == LCH_UPDATE) ||
                               (update_answer && !answer.refused)) || fresh);
      h_open_mg :
      assert (!((st_mg && u_rchain.cmd_q inside {LCH_OPEN_ALL, LCH_OPEN_NEW, LCH_OPEN}) || open_answer) ||
              (open_kind && (plain_q ? checked_q && u_rchain.watch_q : (captured_q || capture_sent) && !u_rchain.watch_q) &&
               u_rchain.marker_ok_q == u_rchain.clean_q && (!open_answer || answer.marker_ok == u_rchain.clean_q)));
      h_update :
      assert (!(st_mg && u_rchain.cmd_q == LCH_UPDATE) || (!update_refused_q && u_rchain.marker_ok_q && update_rule));
      h_cleared :
      assert (!((st_mg && u_rchain.cmd_q inside {LCH_OPEN_ALL, LCH_OPEN_NEW, LCH_OPEN, LCH_OPEN_PACED}) || st_clear ||
                st_probe || st_settle || (answer_valid && !answer.refused &&
                                          answer.cmd inside {LCH_OPEN_ALL, LCH_OPEN_NEW, LCH_OPEN, LCH_OPEN_PACED})) ||
              cleared_q || (mg_valid && mg_op == MG_CLEAR_SHADOW));
      h_in_flight :
      assert (!(st_clear || (st_mg && u_rchain.cmd_q inside {LCH_OPEN_ALL, LCH_OPEN_NEW, LCH_OPEN_PACED, LCH_UPDATE,
                                                              LCH_COMMIT})) ||
              (u_rchain.gap_q == 2'd2 && mg_valid && mg_op == flight_op) ||
              (u_rchain.gap_q == 2'd1 && cmd_q.mg_all && cmd_q.mg_op == flight_op) ||
              (u_rchain.gap_q == 2'd0 && g_collar[0].u_collar.mg_op_q == flight_op));
      h_flight_open :
      assert (!((st_mg && u_rchain.cmd_q == LCH_OPEN_PACED) || st_clear) ||
              (!wiped_q && count == '0 && u_rchain.window_q == '0 && u_rchain.watch_q && u_rchain.clean_q &&
               !captured_q && !st_clear == !(capturing_q || plain_q) && (u_rchain.gap_q != 2'd2 || !cleared_q)));
      h_mg_command :
      assert (!st_mg || u_rchain.cmd_q inside {LCH_OPEN_ALL, LCH_OPEN_NEW, LCH_OPEN, LCH_OPEN_PACED, LCH_UPDATE, LCH_COMMIT});
      h_mg_gap :
      assert (!(capture_cmd || clear_cmd || update_cmd || capture_q || clear_q || (mg_valid && mg_op != MG_COMMIT)) ||
              st_mg || st_clear || close_past_q != '0);
    end
  end

  // PROPERTIES
  always_comb begin
    if (rst_n && !init_q) begin
      a_chain_length : assert (!out_known || chain_in[N_MEMS] == chain_out);
      a_no_shift_after_mg : assert (!rst_n_past_q || !mg_past_q || !chain_en);
      a_update_checked : assert (!(mg_valid && mg_op == MG_UPDATE) || (update_rule && !update_refused_q));
      if (mg_valid && mg_op == MG_UPDATE && (capturing_q || plain_q || marker_first_q) && single_fault) begin
        a_update_sent_length : assert (length_right);
      end
      a_open_cleared :
      assert (!(answer_valid && !answer.refused && answer.cmd inside {LCH_OPEN_ALL, LCH_OPEN_NEW, LCH_OPEN_PACED}) ||
              cleared_q);
      if (update_answer) begin
        a_update_refused : assert (answer.refused == update_refused_q);
        a_update_marker : assert (answer.refused || answer.marker_ok == update_rule);
        if (answer.marker_ok && (capturing_q || plain_q || marker_first_q) && single_fault) begin
          a_update_length : assert (length_right);
        end
      end
      if (open_answer) begin
        a_open_marker : assert (checked_q && answer.marker_ok == probe_ok_q);
        if (answer.marker_ok && single_fault) begin
          a_open_length : assert (length_right);
        end
      end
      if (probing && chain_en) begin
        a_probe_paced : assert (!rst_n_past_q || !chain_en_past_q);
      end
      a_out_follows :
      assert (!rst_n_past_q || out_valid == (chain_en_past_q && !probe_past_q) &&
              out_data == (out_valid && chain_out_past_q));
    end
  end

  // REACHABILITY
  always_comb begin
    if (rst_n && !init_q) begin
      c_update_found : cover (update_answer && answer.marker_ok && 32'(open_length_q) == LENGTH);
      c_open_found : cover (open_answer && answer.marker_ok);
      c_open_short : cover (open_answer && !answer.marker_ok && 32'(open_length_q) > LENGTH && !fault_en);
      c_open_long : cover (open_answer && !answer.marker_ok && 32'(open_length_q) < LENGTH && !fault_en);
      c_open_stuck : cover (open_answer && !answer.marker_ok && 32'(open_length_q) == LENGTH && wire_fault);
      c_open_enable : cover (open_answer && !answer.marker_ok && 32'(open_length_q) == LENGTH && enable_fault);
      c_update_enable :
      cover (update_answer && !answer.refused && paced_q && marker_first_q && count_q == expected &&
             32'(open_length_q) == LENGTH && enable_fault);
      c_update_short :
      cover (update_answer && !answer.refused && paced_q && marker_first_q && count_q == expected &&
             32'(open_length_q) > LENGTH);
      c_update_long :
      cover (update_answer && !answer.refused && paced_q && marker_first_q && count_q == expected &&
             32'(open_length_q) < LENGTH);
    end
  end
`else
  // SIMULATION FORMS
  // The environment rules become checks on the stimulus.
  s_link_idle :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_valid |-> idle);
  s_close_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) close |-> !cmd_valid && !shift [* 4]);
  s_sequencer_ops :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(seq_mg_op inside {MG_CAPTURE_ALL, MG_CAPTURE_NEW, MG_UPDATE, MG_COMMIT, MG_CLEAR_SHADOW}));
  s_fault_static :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 $stable(fault_en) && $stable(fault_at) && $stable(
      fault_value
  ) && $stable(fault_enable));

  s_chain_length :
  assert property (@(posedge clk) disable iff (!rst_n) out_known |-> chain_in[N_MEMS] == chain_out);
  s_no_shift_after_mg :
  assert property (@(posedge clk) disable iff (!rst_n) capture_cmd || clear_cmd || update_cmd |=> !chain_en);
  s_update_checked :
  assert property (@(posedge clk) disable iff (!rst_n) mg_valid && mg_op == MG_UPDATE |-> update_rule && !update_refused_q);
  s_open_cleared :
  assert property (@(posedge clk) disable iff (!rst_n)
      answer_valid && !answer.refused && answer.cmd inside {LCH_OPEN_ALL, LCH_OPEN_NEW, LCH_OPEN_PACED} |-> cleared_q);
  s_update_refused :
  assert property (@(posedge clk) disable iff (!rst_n) update_answer |-> answer.refused == update_refused_q);
  s_update_marker :
  assert property (@(posedge clk) disable iff (!rst_n) update_answer && !answer.refused |-> answer.marker_ok == update_rule);
  s_update_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      update_answer && answer.marker_ok && (capturing_q || plain_q || marker_first_q) && single_fault |-> length_right);
  s_update_sent_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      mg_valid && mg_op == MG_UPDATE && (capturing_q || plain_q || marker_first_q) && single_fault |-> length_right);
  s_open_marker :
  assert property (@(posedge clk) disable iff (!rst_n) open_answer |-> checked_q && answer.marker_ok == probe_ok_q);
  s_open_length :
  assert property (@(posedge clk) disable iff (!rst_n) open_answer && answer.marker_ok && single_fault |-> length_right);
  s_probe_paced :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 probing && chain_en |-> !$past(chain_en));
  s_out_follows :
  assert property (@(posedge clk) disable iff (!rst_n)
      ##1 out_valid == ($past(chain_en) && !$past(probing && chain_en)) && out_data == (out_valid && $past(chain_in[N_MEMS])));
`endif

endmodule
