// Formal harness of one cluster's repair chain: chain controller and three tiny collars.
module fv_chain
  import tj_pkg::*;
#(
    parameter int ADDR_BITS = 8,
    parameter int COL_BITS  = 4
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
    input logic                          repair_done
);

  // COLLARS
  // One spare row, no spares (pad segment) and one spare column.
  localparam int N_MEMS = 3;
  localparam int ROWS[N_MEMS] = '{1, 0, 0};
  localparam int COLS[N_MEMS] = '{0, 0, 1};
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

  function automatic int chain_length();
    int total;
    total = 0;
    for (int m = 0; m < N_MEMS; m++) begin
      total += segment_length(ROWS[m], COLS[m]);
    end
    return total;
  endfunction

  localparam int LENGTH = chain_length();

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
      .chain_so_i    (chain_link[N_MEMS])
  );

  // Command bus register as in the cluster: chain commands take the bus over
  // the sequencer's, which never issues a capture or an update.
  cmd_t cmd_d;
  cmd_t cmd_q;

  always_comb begin
    cmd_d = '0;
    if (mg_valid) begin
      cmd_d.mg_op  = mg_op;
      cmd_d.mg_all = 1'b1;
    end else begin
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
        .chain_en_i   (chain_en),
        .chain_si_i   (chain_link[m]),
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
  // It shifts with the chain and forgets its contents on a capture, which
  // reloads every segment.
  logic [LENGTH-1:0] ref_q;
  logic [LENGTH-1:0] known_q;
  logic capture_cmd;
  logic update_cmd;
  logic capture_q;

  assign capture_cmd = cmd_q.mg_op inside {MG_CAPTURE_ALL, MG_CAPTURE_NEW};
  assign update_cmd  = cmd_q.mg_op == MG_UPDATE;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ref_q <= '0;
      known_q <= '1;
      capture_q <= 1'b0;
    end else begin
      capture_q <= capture_cmd;
      if (capture_q) begin
        known_q <= '0;
      end else if (chain_en) begin
        ref_q   <= {ref_q[LENGTH-2:0], chain_si};
        known_q <= {known_q[LENGTH-2:0], 1'b1};
      end
    end
  end

  // SHIFTS AND MARKER WINDOW SINCE THE OPEN
  logic [CHAIN_LEN_W-1:0] open_length_q;
  logic [COUNT_W-1:0] count_q;
  logic [MARKER_W-1:0] window_q;
  logic open_q;
  logic readout_q;  // every shift since the open followed the read-out stream
  logic [COUNT_W-1:0] taken_q;  // shifts taken since the open, at the link side
  logic open_cmd;
  logic shift_taken;
  logic readout_bit;

  assign open_cmd = cmd_valid && !refuse && cmd inside {LCH_OPEN_ALL, LCH_OPEN_NEW, LCH_OPEN};
  assign shift_taken = shift && idle && !cmd_valid;
  assign readout_bit = taken_q < COUNT_W'(MARKER_W) ? CHAIN_MARKER[taken_q[3:0]] : 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_length_q <= '0;
      count_q <= '0;
      window_q <= '0;
      open_q <= 1'b0;
      readout_q <= 1'b0;
      taken_q <= '0;
    end else begin
      if (open_cmd) begin
        open_length_q <= length;
        count_q <= '0;
        window_q <= '0;
        open_q <= 1'b1;
        readout_q <= 1'b1;
        taken_q <= '0;
      end else begin
        if (chain_en) begin
          count_q  <= count_q == '1 ? count_q : count_q + 1'b1;
          window_q <= {chain_link[N_MEMS], window_q[MARKER_W-1:1]};
        end
        if (shift_taken) begin
          taken_q <= taken_q == '1 ? taken_q : taken_q + 1'b1;
          if (shift_data != readout_bit) begin
            readout_q <= 1'b0;
          end
        end
      end
      if (close || (cmd_valid && !refuse && cmd inside {LCH_UPDATE, LCH_CLOSE})) begin
        open_q <= 1'b0;
      end
    end
  end

  logic marker_rule;
  logic update_refused_q;
  logic update_answer;

  assign marker_rule   = count_q == COUNT_W'(open_length_q) + COUNT_W'(MARKER_W) && window_q == CHAIN_MARKER;
  assign update_answer = answer_valid && answer.cmd == LCH_UPDATE;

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
  logic capture_past_q;
  logic [2:0] close_past_q;  // closes in the last three cycles
  logic rst_n_past_q;
  logic chain_en_past_q;
  logic chain_out_past_q;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
    capture_past_q <= capture_cmd || update_cmd;
    rst_n_past_q <= rst_n;
    close_past_q <= {close_past_q[1:0], close};
    chain_en_past_q <= chain_en;
    chain_out_past_q <= chain_link[N_MEMS];
  end

  // ENVIRONMENT
  // The link passes a chain command only while the controller is idle. A
  // close comes with a link restart, after which the cluster takes nothing
  // until the hub has seen its UP_READY, so no command or shift follows in
  // the next three cycles.
  always_comb begin
    if (init_q) begin
      assume (!rst_n);
    end
    assume (!cmd_valid || idle);
    if (close || close_past_q != '0) begin
      assume (!shift && !cmd_valid);
    end
    assume (!(seq_mg_op inside {MG_CAPTURE_ALL, MG_CAPTURE_NEW, MG_UPDATE, MG_COMMIT}));
  end

  // INDUCTION AIDS
  // The chain as one vector, numbered from the input end like the reference,
  // and the controller's records against the harness's.
  localparam int LEN0 = segment_length(ROWS[0], COLS[0]);
  localparam int LEN1 = segment_length(ROWS[1], COLS[1]);
  localparam int LEN2 = segment_length(ROWS[2], COLS[2]);

  logic [LENGTH-1:0] chain_bits;
  logic [2:0] capture_seen;
  logic controller_busy;

  for (genvar i = 0; i < LEN0; i++) begin : g_bits0
    assign chain_bits[i] = g_collar[0].u_collar.shadow_q[LEN0-1-i];
  end
  for (genvar i = 0; i < LEN1; i++) begin : g_bits1
    assign chain_bits[LEN0+i] = g_collar[1].u_collar.shadow_q[LEN1-1-i];
  end
  for (genvar i = 0; i < LEN2; i++) begin : g_bits2
    assign chain_bits[LEN0+LEN1+i] = g_collar[2].u_collar.shadow_q[LEN2-1-i];
  end

  assign capture_seen[0] = g_collar[0].u_collar.mg_op_q inside {MG_CAPTURE_ALL, MG_CAPTURE_NEW};
  assign capture_seen[1] = g_collar[1].u_collar.mg_op_q inside {MG_CAPTURE_ALL, MG_CAPTURE_NEW};
  assign capture_seen[2] = g_collar[2].u_collar.mg_op_q inside {MG_CAPTURE_ALL, MG_CAPTURE_NEW};
  assign controller_busy = u_rchain.state_q != 2'd0;

  // Read-out stream bit k: the marker, then zeros
  function automatic logic readout_at(logic [COUNT_W-1:0] k);
    return k < COUNT_W'(MARKER_W) ? CHAIN_MARKER[k[3:0]] : 1'b0;
  endfunction

  logic tracking;
  logic stream_ok;

  assign tracking = readout_q && (open_q || u_rchain.open_q);

  always_comb begin
    stream_ok = taken_q == (count_q == '1 ? count_q : count_q + COUNT_W'(chain_en));
    if (chain_en) begin
      stream_ok &= chain_si == readout_at(count_q);
    end
    for (int p = 0; p < LENGTH; p++) begin
      if (COUNT_W'(p) < count_q) begin
        stream_ok &= known_q[p] && ref_q[p] == readout_at(count_q - 1 - COUNT_W'(p));
      end
    end
    for (int j = 0; j < MARKER_W; j++) begin
      if (count_q >= COUNT_W'(j + 1 + LENGTH)) begin
        stream_ok &= window_q[MARKER_W-1-j] == readout_at(count_q - COUNT_W'(j + 1 + LENGTH));
      end
    end
  end

  always_comb begin
    if (rst_n && !init_q) begin
      h_chain_bits : assert (((chain_bits ^ ref_q) & known_q) == '0);
      h_capture : assert (capture_seen == {3{capture_q}});
      h_count : assert (u_rchain.count_q == count_q && u_rchain.window_q == window_q);
      h_length : assert (u_rchain.length_q == open_length_q);
      h_open : assert (u_rchain.open_q == (open_q || u_rchain.state_q inside {2'd2, 2'd3}));
      h_drain : assert (!(u_rchain.state_q inside {2'd2, 2'd3}) || u_rchain.cmd_q == LCH_UPDATE);
      h_quiet : assert (!controller_busy || !chain_en);
      h_update :
      assert (!controller_busy || u_rchain.cmd_q != LCH_UPDATE ||
                         (!update_refused_q && (u_rchain.state_q != 2'd1 || (u_rchain.marker_ok_q && marker_rule))));
      h_capture_gap :
      assert (!(capture_cmd || (mg_valid && mg_op inside {MG_CAPTURE_ALL, MG_CAPTURE_NEW, MG_UPDATE})) ||
                              u_rchain.state_q == 2'd1 || close_past_q != '0);
      h_stream : assert (!tracking || stream_ok);
      h_mismatch :
      assert (!(controller_busy && u_rchain.cmd_q == LCH_UPDATE && readout_q && marker_rule &&
                             32'(open_length_q) >= N_MEMS) || 32'(open_length_q) == LENGTH);
      h_answer :
      assert (!(u_rchain.answer_valid_q && u_rchain.answer_q.cmd == LCH_UPDATE) ||
                         (u_rchain.answer_q.refused == update_refused_q &&
                          (u_rchain.answer_q.refused || u_rchain.answer_q.marker_ok == marker_rule)));
    end
  end

  // PROPERTIES
  always_comb begin
    if (rst_n && !init_q) begin
      a_chain_length : assert (!known_q[LENGTH-1] || chain_link[N_MEMS] == ref_q[LENGTH-1]);
      a_no_shift_after_capture : assert (!rst_n_past_q || !capture_past_q || !chain_en);
      a_update_checked : assert (!(mg_valid && mg_op == MG_UPDATE) || (marker_rule && !update_refused_q));
      if (update_answer) begin
        a_update_refused : assert (answer.refused == update_refused_q);
        a_update_marker : assert (answer.refused || answer.marker_ok == marker_rule);
        if (answer.marker_ok && readout_q && 32'(open_length_q) >= N_MEMS) begin
          a_length_mismatch : assert (32'(open_length_q) == LENGTH);
        end
      end
      a_out_follows :
      assert (!rst_n_past_q || out_valid == chain_en_past_q && out_data == (chain_en_past_q && chain_out_past_q));
    end
  end

  // REACHABILITY
  always_comb begin
    if (rst_n && !init_q) begin
      c_update_found : cover (update_answer && answer.marker_ok && readout_q && 32'(open_length_q) == LENGTH);
      c_update_short :
      cover (update_answer && !answer.refused && readout_q && 32'(open_length_q) < LENGTH &&
                              32'(open_length_q) >= N_MEMS);
      c_update_long : cover (update_answer && !answer.refused && readout_q && 32'(open_length_q) > LENGTH);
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
      !(seq_mg_op inside {MG_CAPTURE_ALL, MG_CAPTURE_NEW, MG_UPDATE, MG_COMMIT}));

  s_chain_length :
  assert property (@(posedge clk) disable iff (!rst_n) known_q[LENGTH-1] |-> chain_link[N_MEMS] == ref_q[LENGTH-1]);
  s_no_shift_after_capture :
  assert property (@(posedge clk) disable iff (!rst_n) capture_cmd || update_cmd |=> !chain_en);
  s_update_checked :
  assert property (@(posedge clk) disable iff (!rst_n) mg_valid && mg_op == MG_UPDATE |-> marker_rule && !update_refused_q);
  s_out_follows :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 out_valid == $past(
      chain_en
  ) && out_data == ($past(
      chain_en
  ) && $past(
      chain_link[N_MEMS]
  )));
  s_update_refused :
  assert property (@(posedge clk) disable iff (!rst_n) update_answer |-> answer.refused == update_refused_q);
  s_update_marker :
  assert property (@(posedge clk) disable iff (!rst_n) update_answer && !answer.refused |-> answer.marker_ok == marker_rule);
  s_length_mismatch :
  assert property (@(posedge clk) disable iff (!rst_n)
      update_answer && answer.marker_ok && readout_q && 32'(open_length_q) >= N_MEMS |-> 32'(open_length_q) == LENGTH);
`endif

endmodule
