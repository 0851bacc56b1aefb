// Power-on loader: pass check, merge of the valid passes and the load of every chain.
module tj_boot
  import tj_pkg::*;
  import tj_boot_pkg::*;
#(
    parameter int N_CLUSTERS = 2,
    parameter int N_MEMS = 4,
    parameter logic [MAX_CLUSTERS*MAX_MEMS*TYPE_W-1:0] TYPE_MAP = '0
) (
    input logic clk,
    input logic rst_n,
    tj_fuse_rd_if.boot fuse_rd,
    tj_chain_port_if.master chain[N_CLUSTERS],
    input type_entry_t [TYPES-1:0] type_table_i,
    output logic busy_o,
    output logic done_o,
    output logic [63:0] status_o,  // [31:0] BOOT_STATUS, [63:32] BOOT_CHAIN_ERR
    output logic err_valid_o,
    output error_e err_code_o
);

  localparam int APPLIED_W = 16;

  typedef enum logic [2:0] {
    BT_LINK,     // waiting for every link and the chain lengths
    BT_CHECK,    // pass walk, chains opening
    BT_STREAM,   // merge, lead and shift
    BT_UPDATE,
    BT_RELEASE,
    BT_SEND,     // until every DN_RELEASE has left or its link is lost
    BT_DONE
  } boot_state_e;

  boot_state_e state_q;

  // CHAIN PORTS
  logic [N_CLUSTERS-1:0] link_ready;
  logic [N_CLUSTERS-1:0] cmd_busy;
  logic [N_CLUSTERS-1:0] cmd_ack;
  logic [N_CLUSTERS-1:0] cmd_refused;
  logic [N_CLUSTERS-1:0] cmd_marker_ok;
  logic [N_CLUSTERS-1:0] cmd_req;
  logic [N_CLUSTERS-1:0] release_req;
  logic [N_CLUSTERS-1:0] release_sent;
  logic [N_CLUSTERS-1:0] shift;
  logic [N_CLUSTERS-1:0] shift_data;
  logic [N_CLUSTERS-1:0][CHAIN_LEN_W-1:0] chain_len;
  logic [N_CLUSTERS-1:0] out_unused;  // the clusters check their own markers
  link_chain_e [N_CLUSTERS-1:0] command;

  for (genvar c = 0; c < N_CLUSTERS; c++) begin : g_chain
    assign link_ready[c] = chain[c].ready;
    assign cmd_busy[c] = chain[c].cmd_busy;
    assign cmd_ack[c] = chain[c].cmd_ack;
    assign cmd_refused[c] = chain[c].cmd_refused;
    assign cmd_marker_ok[c] = chain[c].cmd_marker_ok;
    assign chain[c].cmd_req = cmd_req[c];
    assign chain[c].cmd = !cmd_req[c] ? LCH_OPEN_ALL : command[c];
    assign chain[c].cmd_length = cmd_req[c] && command[c] inside {LCH_OPEN, LCH_OPEN_PACED} ?
        chain_len[c] : '0;
    assign chain[c].release_req = release_req[c];
    assign release_sent[c] = chain[c].release_sent;
    assign chain[c].shift = shift[c] && link_ready[c];
    assign chain[c].shift_data = shift_data[c];
    assign out_unused[c] = chain[c].out_valid ^ chain[c].out_data;
  end

  // PASS CHECK
  logic check_start;
  logic check_req;
  logic [FUSE_WORD_AW-1:0] check_addr;
  logic check_done;
  logic [PASSES-1:0] pass_valid;
  logic [PASSES-1:0][BYTE_AW-1:0] pass_start;
  logic [PASSES-1:0][COUNT_W-1:0] pass_count;
  logic [PASS_CNT_W-1:0] passes_found;
  logic [PASS_CNT_W-1:0] passes_bad;
  logic bad_pulse;

  tj_boot_check u_check (
      .clk         (clk),
      .rst_n       (rst_n),
      .start_i     (check_start),
      .rd_req_o    (check_req),
      .rd_addr_o   (check_addr),
      .rd_busy_i   (fuse_rd.busy),
      .rd_ack_i    (fuse_rd.ack),
      .rd_data_i   (fuse_rd.data),
      .done_o      (check_done),
      .pass_valid_o(pass_valid),
      .pass_start_o(pass_start),
      .pass_count_o(pass_count),
      .found_o     (passes_found),
      .bad_o       (passes_bad),
      .bad_pulse_o (bad_pulse)
  );

  // CHAIN LAYOUT
  logic layout_ready;
  geometry_t [TYPES-1:0] geometry;
  spare_name_t decode_name;
  logic decode_valid;
  logic [OFFSET_W-1:0] decode_offset;
  fuse_record_t [DISPATCH-1:0] store_head;
  logic [OFFSET_W-1:0] store_offset;
  spare_name_t store_name;

  assign store_name.cluster = store_head[0].cluster;
  assign store_name.mem = store_head[0].mem;
  assign store_name.col = store_head[0].col;
  assign store_name.spare = store_head[0].spare;

  tj_boot_layout #(
      .N_CLUSTERS(N_CLUSTERS),
      .N_MEMS    (N_MEMS),
      .TYPE_MAP  (TYPE_MAP)
  ) u_layout (
      .clk           (clk),
      .rst_n         (rst_n),
      .type_table_i  (type_table_i),
      .ready_o       (layout_ready),
      .chain_len_o   (chain_len),
      .geometry_o    (geometry),
      .head_i        (decode_name),
      .head_valid_o  (decode_valid),
      .head_offset_o (decode_offset),
      .store_i       (store_name),
      .store_offset_o(store_offset)
  );

  // RECORD STREAMS
  logic stream_start;
  logic stream_req;
  logic [FUSE_WORD_AW-1:0] stream_addr;
  logic stream_idle;
  logic stream_done;
  logic push;
  fuse_record_t push_record;
  logic push_ready;
  logic named;
  logic order_late;
  logic [CLUSTER_W-1:0] order_cluster;
  logic [OFFSET_W-1:0] last_offset;

  tj_boot_stream u_stream (
      .clk            (clk),
      .rst_n          (rst_n),
      .start_i        (stream_start),
      .pass_valid_i   (pass_valid),
      .pass_start_i   (pass_start),
      .pass_count_i   (pass_count),
      .read_en_i      (state_q == BT_STREAM),
      .rd_req_o       (stream_req),
      .rd_addr_o      (stream_addr),
      .rd_busy_i      (fuse_rd.busy),
      .rd_ack_i       (fuse_rd.ack),
      .rd_data_i      (fuse_rd.data),
      .rd_idle_o      (stream_idle),
      .decode_o       (decode_name),
      .decode_valid_i (decode_valid),
      .decode_offset_i(decode_offset),
      .push_o         (push),
      .push_record_o  (push_record),
      .push_ready_i   (push_ready),
      .named_o        (named),
      .order_late_o   (order_late),
      .order_cluster_o(order_cluster),
      .last_offset_o  (last_offset),
      .done_o         (stream_done)
  );

  assign fuse_rd.req  = check_req || stream_req;
  assign fuse_rd.addr = check_req ? check_addr : stream_req ? stream_addr : '0;

  // SHARED STORE
  logic store_nearly_full;
  logic store_empty;
  logic [DISPATCH-1:0] store_valid;
  logic [DISPATCH_W-1:0] store_pop;

  tj_boot_store u_store (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear_i      (stream_start),
      .push_i       (push),
      .push_record_i(push_record),
      .push_ready_o (push_ready),
      .nearly_full_o(store_nearly_full),
      .empty_o      (store_empty),
      .head_valid_o (store_valid),
      .head_o       (store_head),
      .pop_i        (store_pop)
  );

  // FIELD REGISTERS AND SHIFT
  // Every record below the frontier has reached its cluster's field
  // registers. Only the second load, opened with a length check, holds its
  // data shifts at the frontier.
  logic [N_CLUSTERS-1:0] open_q;
  logic go;
  logic started;
  logic shifted;
  logic fields_empty;
  logic frontier_open;
  logic [OFFSET_W-1:0] frontier;
  logic [N_CLUSTERS-1:0] late;
  logic retry_q;  // second load running

  // The frontier only rises during a load, so a value one cycle old is safe
  // and keeps the store lookup off the shift path.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frontier_open <= 1'b0;
      frontier <= '0;
    end else begin
      frontier_open <= store_empty && stream_done;
      frontier <= !store_empty ? store_offset : last_offset;
    end
  end

  tj_boot_chains #(
      .N_CLUSTERS(N_CLUSTERS),
      .N_MEMS    (N_MEMS),
      .TYPE_MAP  (TYPE_MAP)
  ) u_chains (
      .clk            (clk),
      .rst_n          (rst_n),
      .restart_i      (stream_start),
      .geometry_i     (geometry),
      .start_i        (go),
      .pause_ok_i     (retry_q),
      .frontier_open_i(frontier_open),
      .frontier_i     (frontier),
      .head_valid_i   (store_valid),
      .head_i         (store_head),
      .pop_o          (store_pop),
      .order_late_i   (order_late),
      .order_cluster_i(order_cluster),
      .open_i         (open_q & link_ready),
      .shift_o        (shift),
      .shift_data_o   (shift_data),
      .started_o      (started),
      .shifted_o      (shifted),
      .empty_o        (fields_empty),
      .late_o         (late)
  );

  // SEQUENCE
  // Every chain is opened with LCH_OPEN_PACED, and all start together once
  // every record is merged or the store is nearly full. A chain whose record came
  // too late is closed without update and loaded again after LCH_OPEN and
  // its length check. A chain that kept its pace and fails its update is
  // faulty and is not loaded again.
  logic [N_CLUSTERS-1:0] sent_q;  // command of this phase issued
  logic [N_CLUSTERS-1:0] answered_q;
  logic [N_CLUSTERS-1:0] chain_err_q;
  logic [N_CLUSTERS-1:0] reload_q;  // closed after a late record
  logic [N_CLUSTERS-1:0] closing_q;
  logic [N_CLUSTERS-1:0] owed_q;  // DN_RELEASE requested and not yet sent
  logic [APPLIED_W-1:0] applied_q;
  logic err_valid_q;
  error_e err_code_q;
  logic [N_CLUSTERS-1:0] link_lost;
  logic commanding;
  logic all_answered;
  logic finishing;
  logic drained;

  // A link restart after the link wait fails the cluster, also when no
  // command is left for it, because its repair state is gone. That holds
  // until its DN_RELEASE has left, since the port drops a DN_RELEASE still
  // waiting when the link is lost.
  assign link_lost = state_q inside {BT_CHECK, BT_STREAM, BT_UPDATE, BT_RELEASE} ? ~link_ready
      : state_q == BT_SEND ? ~link_ready & owed_q : '0;
  assign commanding = state_q inside {BT_CHECK, BT_STREAM, BT_UPDATE};
  assign cmd_req = commanding ? ~sent_q & ~cmd_busy : '0;
  assign all_answered = &(answered_q | (cmd_ack & sent_q));
  assign go = state_q == BT_STREAM && &answered_q && !started
      && (retry_q || store_nearly_full || stream_done);
  assign drained = shifted && stream_done && store_empty && fields_empty;
  assign check_start = state_q == BT_LINK && &link_ready && layout_ready;
  assign stream_start = state_q == BT_CHECK && check_done;
  assign finishing = state_q == BT_RELEASE && (retry_q || reload_q == '0);
  assign release_req = finishing ? ~(chain_err_q | link_lost) : '0;

  for (genvar c = 0; c < N_CLUSTERS; c++) begin : g_command
    assign command[c] = state_q == BT_UPDATE ? (closing_q[c] ? LCH_CLOSE : LCH_UPDATE)
        : retry_q ? LCH_OPEN : LCH_OPEN_PACED;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= BT_LINK;
      sent_q <= '0;
      answered_q <= '0;
      open_q <= '0;
      chain_err_q <= '0;
      reload_q <= '0;
      closing_q <= '0;
      owed_q <= '0;
      retry_q <= 1'b0;
      applied_q <= '0;
      err_valid_q <= 1'b0;
      err_code_q <= ERR_NONE;
    end else begin
      err_valid_q <= 1'b0;
      sent_q <= sent_q | cmd_req;
      for (int c = 0; c < N_CLUSTERS; c++) begin
        if (sent_q[c] && cmd_ack[c]) begin
          answered_q[c] <= 1'b1;
          if (state_q == BT_UPDATE && closing_q[c] && !retry_q && !cmd_refused[c]) begin
            reload_q[c] <= 1'b1;
          end else if (cmd_refused[c] || (state_q == BT_UPDATE && (closing_q[c] || !cmd_marker_ok[c]))) begin
            chain_err_q[c] <= 1'b1;
          end
          if (state_q != BT_UPDATE && !cmd_refused[c]) begin
            open_q[c] <= 1'b1;
          end
        end
        if (!link_ready[c]) begin
          open_q[c] <= 1'b0;
        end
        if (link_lost[c]) begin
          chain_err_q[c] <= 1'b1;
        end
      end
      if (named && !retry_q) begin
        applied_q <= applied_q + 1'b1;
      end
      if (bad_pulse) begin
        err_valid_q <= 1'b1;
        err_code_q  <= ERR_FUSE_CRC;
      end

      case (state_q)
        BT_LINK: begin
          if (check_start) begin
            state_q <= BT_CHECK;
          end
        end

        BT_CHECK: begin
          if (stream_start) begin
            state_q <= BT_STREAM;
          end
        end

        // Clusters outside this load and failed clusters get no command.
        BT_STREAM: begin
          if (drained) begin
            closing_q <= late;
            sent_q <= retry_q ? ~reload_q : chain_err_q;
            answered_q <= retry_q ? ~reload_q : chain_err_q;
            open_q <= '0;
            state_q <= BT_UPDATE;
          end
        end

        BT_UPDATE: begin
          if (all_answered && stream_idle) begin
            state_q <= BT_RELEASE;
          end
        end

        // Only the chains closed after a late record take part in the second load.
        BT_RELEASE: begin
          if (!finishing) begin
            retry_q <= 1'b1;
            sent_q <= ~reload_q;
            answered_q <= ~reload_q;
            state_q <= BT_CHECK;
          end else begin
            owed_q  <= release_req;
            state_q <= BT_SEND;
          end
        end

        // A DN_RELEASE leaves at the earliest in the cycle after its request.
        BT_SEND: begin
          owed_q <= owed_q & ~(link_lost | release_sent);
          if ((owed_q & ~(link_lost | release_sent)) == '0) begin
            if ((chain_err_q | link_lost) != '0) begin
              err_valid_q <= 1'b1;
              err_code_q  <= ERR_CHAIN;
            end
            state_q <= BT_DONE;
          end
        end

        default: ;
      endcase
    end
  end

  // STATUS
  logic [31:0] boot_status;
  logic [31:0] chain_err_word;

  always_comb begin
    boot_status = '0;
    boot_status[0] = state_q != BT_DONE;
    boot_status[1] = state_q == BT_DONE;
    boot_status[2] = passes_bad != '0;
    boot_status[3] = chain_err_q != '0;
    boot_status[6:4] = passes_found;
    boot_status[10:8] = passes_bad;
    boot_status[31:16] = applied_q;
    chain_err_word = '0;
    chain_err_word[N_CLUSTERS-1:0] = chain_err_q;
  end

  assign busy_o = state_q != BT_DONE;
  assign done_o = state_q == BT_DONE;
  assign status_o = {chain_err_word, boot_status};
  assign err_valid_o = err_valid_q;
  assign err_code_o = err_code_q;

endmodule
