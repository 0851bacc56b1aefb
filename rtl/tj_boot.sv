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
    BT_STREAM,   // merge and shift
    BT_UPDATE,
    BT_RELEASE,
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
  logic [N_CLUSTERS-1:0] shift;
  logic [N_CLUSTERS-1:0] shift_data;
  logic [N_CLUSTERS-1:0][CHAIN_LEN_W-1:0] chain_len;
  logic [N_CLUSTERS-1:0] out_unused;  // the clusters check their own markers
  logic [N_CLUSTERS-1:0] paced;  // opened with LCH_OPEN_PACED
  link_chain_e command;

  for (genvar c = 0; c < N_CLUSTERS; c++) begin : g_chain
    assign link_ready[c] = chain[c].ready;
    assign cmd_busy[c] = chain[c].cmd_busy;
    assign cmd_ack[c] = chain[c].cmd_ack;
    assign cmd_refused[c] = chain[c].cmd_refused;
    assign cmd_marker_ok[c] = chain[c].cmd_marker_ok;
    assign chain[c].cmd_req = cmd_req[c];
    assign chain[c].cmd = !cmd_req[c] ? LCH_OPEN_ALL : command == LCH_OPEN && paced[c] ? LCH_OPEN_PACED : command;
    assign chain[c].cmd_length = cmd_req[c] && command == LCH_OPEN ? chain_len[c] : '0;
    assign chain[c].release_req = release_req[c];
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

  // RECORD STREAMS
  logic stream_start;
  logic stream_req;
  logic [FUSE_WORD_AW-1:0] stream_addr;
  logic stream_idle;
  logic read_en;
  logic rec_valid;
  fuse_record_t rec;
  logic [SLOT_W-1:0] rec_slot;
  logic rec_done;
  logic rec_take;

  tj_boot_stream #(
      .N_MEMS(N_MEMS)
  ) u_stream (
      .clk         (clk),
      .rst_n       (rst_n),
      .start_i     (stream_start),
      .pass_valid_i(pass_valid),
      .pass_start_i(pass_start),
      .pass_count_i(pass_count),
      .read_en_i   (read_en && state_q == BT_STREAM),
      .rd_req_o    (stream_req),
      .rd_addr_o   (stream_addr),
      .rd_busy_i   (fuse_rd.busy),
      .rd_ack_i    (fuse_rd.ack),
      .rd_data_i   (fuse_rd.data),
      .rd_idle_o   (stream_idle),
      .rec_valid_o (rec_valid),
      .rec_o       (rec),
      .rec_slot_o  (rec_slot),
      .rec_done_o  (rec_done),
      .rec_take_i  (rec_take)
  );

  assign fuse_rd.req  = check_req || stream_req;
  assign fuse_rd.addr = check_req ? check_addr : stream_req ? stream_addr : '0;

  // SLOT BUFFERS AND SHIFT
  logic len_ready;
  logic steady;
  logic restart;
  logic go;
  logic [N_CLUSTERS-1:0] open_q;
  logic applied;
  logic shifted;

  tj_boot_slots #(
      .N_CLUSTERS(N_CLUSTERS),
      .N_MEMS    (N_MEMS),
      .TYPE_MAP  (TYPE_MAP)
  ) u_slots (
      .clk         (clk),
      .rst_n       (rst_n),
      .type_table_i(type_table_i),
      .len_ready_o (len_ready),
      .chain_len_o (chain_len),
      .steady_o    (steady),
      .restart_i   (restart),
      .rec_valid_i (rec_valid),
      .rec_i       (rec),
      .rec_slot_i  (rec_slot),
      .rec_done_i  (rec_done),
      .rec_take_o  (rec_take),
      .read_en_o   (read_en),
      .applied_o   (applied),
      .go_i        (go),
      .open_i      (open_q & link_ready),
      .shift_o     (shift),
      .shift_data_o(shift_data),
      .shifted_o   (shifted)
  );

  // SEQUENCE
  // Chains are opened with LCH_OPEN_PACED, which skips the length check,
  // when their slots shift in lockstep without idling and none is too short
  // to place the next slot's records in time, and with LCH_OPEN otherwise.
  // A paced chain whose update fails is loaded a second time after LCH_OPEN
  // and its length check, so a load that had to wait for records costs time
  // and never a chain error. A real fault fails both loads.
  logic [N_CLUSTERS-1:0] sent_q;  // command of this phase issued
  logic [N_CLUSTERS-1:0] answered_q;
  logic [N_CLUSTERS-1:0] chain_err_q;
  logic [N_CLUSTERS-1:0] reload_q;  // paced update failed
  logic retry_q;  // second load running
  logic [APPLIED_W-1:0] applied_q;
  logic err_valid_q;
  error_e err_code_q;
  logic commanding;
  logic all_answered;
  logic finishing;

  assign commanding = state_q inside {BT_CHECK, BT_STREAM, BT_UPDATE};
  assign command = state_q == BT_UPDATE ? LCH_UPDATE : LCH_OPEN;
  assign paced = steady && !retry_q ? '1 : '0;
  assign cmd_req = commanding ? ~sent_q & ~cmd_busy : '0;
  assign all_answered = &(answered_q | (cmd_ack & sent_q));
  assign go = state_q == BT_STREAM && &answered_q;
  assign check_start = state_q == BT_LINK && &link_ready && len_ready;
  assign stream_start = state_q == BT_CHECK && check_done;
  assign finishing = state_q == BT_RELEASE && (retry_q || reload_q == '0);
  assign restart = state_q == BT_RELEASE && !finishing;
  assign release_req = finishing ? ~chain_err_q : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= BT_LINK;
      sent_q <= '0;
      answered_q <= '0;
      open_q <= '0;
      chain_err_q <= '0;
      reload_q <= '0;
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
          if (state_q == BT_UPDATE && paced[c] && !cmd_refused[c] && !cmd_marker_ok[c]) begin
            reload_q[c] <= 1'b1;
          end else if (cmd_refused[c] || (state_q == BT_UPDATE && !cmd_marker_ok[c])) begin
            chain_err_q[c] <= 1'b1;
          end
          if (state_q != BT_UPDATE && !cmd_refused[c]) begin
            open_q[c] <= 1'b1;
          end
        end
        // A link restart closes the cluster's chain, so no more bits go to it
        // and its update is refused.
        if (!link_ready[c]) begin
          open_q[c] <= 1'b0;
        end
      end
      if (applied && !retry_q) begin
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

        BT_STREAM: begin
          if (shifted) begin
            sent_q <= retry_q ? ~reload_q : '0;
            answered_q <= retry_q ? ~reload_q : '0;
            open_q <= '0;
            state_q <= BT_UPDATE;
          end
        end

        BT_UPDATE: begin
          if (all_answered && stream_idle) begin
            state_q <= BT_RELEASE;
          end
        end

        // Only the paced chains that failed take part in the second load.
        BT_RELEASE: begin
          if (restart) begin
            retry_q <= 1'b1;
            sent_q <= ~reload_q;
            answered_q <= ~reload_q;
            state_q <= BT_CHECK;
          end else begin
            if (chain_err_q != '0) begin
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

  always_comb begin
    boot_status = '0;
    boot_status[0] = state_q != BT_DONE;
    boot_status[1] = state_q == BT_DONE;
    boot_status[2] = passes_bad != '0;
    boot_status[3] = chain_err_q != '0;
    boot_status[6:4] = passes_found;
    boot_status[10:8] = passes_bad;
    boot_status[31:16] = applied_q;
  end

  assign busy_o = state_q != BT_DONE;
  assign done_o = state_q == BT_DONE;
  assign status_o = {32'(chain_err_q), boot_status};
  assign err_valid_o = err_valid_q;
  assign err_code_o = err_code_q;

endmodule
