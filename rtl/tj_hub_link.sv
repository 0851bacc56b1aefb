// Hub link port of one cluster: link start, requests and answers, program copy and status.
module tj_hub_link
  import tj_pkg::*;
  import tj_hub_pkg::*;
(
    input logic clk,
    input logic rst_n,
    // link pins
    output logic [LINK_VALID_W-1:0] dn_valid_o,
    output logic [LINK_PIN_W-1:0] dn_data_o,
    input logic [LINK_VALID_W-1:0] up_valid_i,
    input logic [LINK_PIN_W-1:0] up_data_i,
    // scheduler, program and chain
    tj_launch_if.cluster launch,
    tj_prog_if.march prog,
    tj_chain_port_if.link chain,
    output logic chain_accept_o,  // the chain port takes a command this cycle
    input logic release_i,  // CTRL.RELEASE, one cycle
    // diagnosis words
    output logic diag_valid_o,
    output logic [MEM_IDX_W-1:0] diag_mem_o,
    output section_e diag_phase_o,
    output logic [ADDR_W-1:0] diag_addr_o,
    output logic [DATA_W-1:0] diag_vec_o,
    // status
    output net_status_t status_o,
    output logic error_o  // one cycle, record ERR_LINK
);

  localparam int DRAIN_W = $clog2(LINK_DRAIN + 1);
  localparam int RETRY_W = $clog2(LINK_RETRY + 1);
  localparam int MARKS = 2;

  typedef enum logic [1:0] {
    LS_DRAIN,
    LS_SYNC,   // DN_SYNC waits to be sent
    LS_WAIT,   // waiting for UP_READY with the epoch
    LS_READY
  } link_state_e;

  // Each request with an answer is idle, waiting to be sent, or sent and
  // waiting for its answer.
  typedef enum logic [1:0] {
    RQ_IDLE,
    RQ_PEND,
    RQ_OUT
  } request_e;

  // LINK STATE FLAGS
  link_state_e                    state_q;
  logic        [     DRAIN_W-1:0] drain_q;
  logic        [     RETRY_W-1:0] retry_q;
  logic        [     EPOCH_W-1:0] epoch_q;
  logic                           ready;
  logic                           sync_sent;
  logic                           ready_seen;
  logic                           hello_seen;
  logic                           timeout;  // an owed answer waited LINK_TIMEOUT cycles
  logic                           lost;  // answer every outstanding request as refused

  // UPSTREAM
  // Each opcode reads only the low bits of the payload it carries.
  logic                           msg_valid;
  up_op_e                         msg_op;
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [UP_PAYLOAD_W-1:0] msg_payload;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                           rx_fault;
  logic                           out_valid;
  logic                           out_data;

  tj_hub_link_rx u_rx (
      .clk          (clk),
      .rst_n        (rst_n),
      .up_valid_i   (up_valid_i),
      .up_data_i    (up_data_i),
      .msg_valid_o  (msg_valid),
      .msg_op_o     (msg_op),
      .msg_payload_o(msg_payload),
      .fault_o      (rx_fault),
      .out_valid_o  (out_valid),
      .out_data_o   (out_data)
  );

  // DOWNSTREAM
  logic                        send_valid;
  down_op_e                    send_op;
  logic     [DN_PAYLOAD_W-1:0] send_payload;
  logic                        send_two;
  logic                        send_ready;

  tj_hub_link_tx u_tx (
      .clk           (clk),
      .rst_n         (rst_n),
      .send_valid_i  (send_valid),
      .send_op_i     (send_op),
      .send_payload_i(send_payload),
      .send_two_i    (send_two),
      .send_ready_o  (send_ready),
      .shift_i       (chain.shift && ready),
      .shift_data_i  (chain.shift_data),
      .dn_valid_o    (dn_valid_o),
      .dn_data_o     (dn_data_o)
  );

  // PROGRAM COPY
  logic                        mark_all;
  logic                        item_valid;
  down_op_e                    item_op;
  logic     [DN_PAYLOAD_W-1:0] item_payload;
  logic                        item_two;
  logic                        item_taken;
  logic                        clean;

  tj_hub_link_prog u_prog (
      .clk           (clk),
      .rst_n         (rst_n),
      .prog          (prog),
      .mark_all_i    (mark_all),
      .item_valid_o  (item_valid),
      .item_op_o     (item_op),
      .item_payload_o(item_payload),
      .item_two_o    (item_two),
      .item_taken_i  (item_taken),
      .clean_o       (clean)
  );

  // LINK STATE

  up_ready_t ready_msg;

  assign ready_msg = up_ready_t'(msg_payload[$bits(up_ready_t)-1:0]);
  assign ready = state_q == LS_READY;
  assign ready_seen = msg_valid && msg_op == UP_READY && state_q == LS_WAIT && ready_msg.epoch == epoch_q;
  assign hello_seen = msg_valid && msg_op == UP_HELLO && ready;
  assign lost = !ready || hello_seen || timeout;
  assign mark_all = ready_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= LS_DRAIN;
      drain_q <= '0;
      retry_q <= '0;
      epoch_q <= '0;
    end else begin
      unique case (state_q)
        LS_DRAIN: begin
          drain_q <= drain_q + DRAIN_W'(1);
          if (drain_q == DRAIN_W'(LINK_DRAIN - 1)) begin
            state_q <= LS_SYNC;
          end
        end

        LS_SYNC: begin
          retry_q <= '0;
          if (sync_sent) begin
            state_q <= LS_WAIT;
          end
        end

        LS_WAIT: begin
          retry_q <= retry_q + RETRY_W'(1);
          if (ready_seen) begin
            state_q <= LS_READY;
          end else if (retry_q == RETRY_W'(LINK_RETRY - 1)) begin
            state_q <= LS_SYNC;
            epoch_q <= epoch_q + EPOCH_W'(1);
          end
        end

        LS_READY: begin
          if (hello_seen || timeout) begin
            state_q <= LS_SYNC;
            epoch_q <= epoch_q + EPOCH_W'(1);
          end
        end

        default: state_q <= LS_DRAIN;
      endcase
    end
  end

  // UPSTREAM DECODE
  up_done_t   done_msg;
  up_result_t result_msg;
  up_chain_t  chain_msg;
  up_diag_t   diag_msg;
  logic       got_done;
  logic       got_result;
  logic       got_chain;
  logic       got_diag;
  logic       got_fault;

  assign done_msg   = up_done_t'(msg_payload[$bits(up_done_t)-1:0]);
  assign result_msg = up_result_t'(msg_payload[$bits(up_result_t)-1:0]);
  assign chain_msg  = up_chain_t'(msg_payload[$bits(up_chain_t)-1:0]);
  assign diag_msg   = up_diag_t'(msg_payload[$bits(up_diag_t)-1:0]);
  assign got_done   = msg_valid && ready && msg_op == UP_DONE;
  assign got_result = msg_valid && ready && msg_op == UP_RESULT;
  assign got_chain  = msg_valid && ready && msg_op == UP_CHAIN;
  assign got_diag   = msg_valid && ready && msg_op == UP_DIAG;
  assign got_fault  = msg_valid && ready && msg_op == UP_FAULT;

  // REQUESTS
  request_e                   group_q;
  request_e                   result_q;
  request_e                   chain_q;
  dn_launch_t                 launch_msg_q;
  logic                       abort_sent_q;
  logic                       abort_pend_q;
  logic                       clear_pend_q;
  logic                       release_pend_q;
  logic       [MEM_IDX_W-1:0] result_mem_q;
  dn_chain_t                  chain_msg_q;
  logic                       sync_pick;
  logic                       abort_pick;
  logic                       clear_pick;
  logic                       mark_pick;
  logic                       result_pick;
  logic                       chain_pick;
  logic                       release_pick;
  logic                       launch_pick;
  logic                       item_pick;

  // MARK QUEUE
  // Marks come at most one per cycle and only a second beat can hold one up,
  // so two entries never overflow.
  dn_mark_t   [    MARKS-1:0] mark_fifo_q;
  logic       [          1:0] mark_count_q;
  logic                       mark_push;

  assign mark_push = launch.mark && ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mark_fifo_q  <= '0;
      mark_count_q <= '0;
    end else if (!ready) begin
      mark_count_q <= '0;
    end else begin
      if (mark_pick) begin
        mark_fifo_q[0] <= mark_fifo_q[1];
      end
      if (mark_push) begin
        if (mark_pick) begin
          mark_fifo_q[mark_count_q-2'd1] <= '{verdict: launch.mark_verdict, mem: launch.mark_mem};
        end else begin
          mark_fifo_q[mark_count_q[0]] <= '{verdict: launch.mark_verdict, mem: launch.mark_mem};
        end
      end
      mark_count_q <= mark_count_q + 2'(mark_push) - 2'(mark_pick);
    end
  end

  // SEND ARBITER
  // One message per free cycle: SYNC, ABORT, CLEAR, MARK, launch, result
  // read, chain command, RELEASE, then the program copy. Only SYNC goes out
  // while the link is not ready. The abort bound needs DN_LAUNCH to leave in
  // the cycle after its launch, and no ABORT, CLEAR or MARK is ever due then.
  always_comb begin
    sync_pick    = 1'b0;
    abort_pick   = 1'b0;
    clear_pick   = 1'b0;
    mark_pick    = 1'b0;
    result_pick  = 1'b0;
    chain_pick   = 1'b0;
    release_pick = 1'b0;
    launch_pick  = 1'b0;
    item_pick    = 1'b0;
    send_valid   = 1'b0;
    send_two     = 1'b0;
    send_op      = DN_SYNC;
    send_payload = '0;

    if (send_ready) begin
      if (state_q == LS_SYNC) begin
        sync_pick    = 1'b1;
        send_payload = DN_PAYLOAD_W'(dn_sync_t'{epoch: epoch_q});
      end else if (lost) begin
        // nothing but SYNC
      end else if (abort_pend_q) begin
        abort_pick = 1'b1;
        send_op    = DN_ABORT;
      end else if (clear_pend_q) begin
        clear_pick = 1'b1;
        send_op    = DN_CLEAR;
      end else if (mark_count_q != '0) begin
        mark_pick    = 1'b1;
        send_op      = DN_MARK;
        send_payload = DN_PAYLOAD_W'(mark_fifo_q[0]);
      end else if (group_q == RQ_PEND && clean) begin
        launch_pick  = 1'b1;
        send_op      = DN_LAUNCH;
        send_two     = 1'b1;
        send_payload = DN_PAYLOAD_W'(launch_msg_q);
      end else if (result_q == RQ_PEND) begin
        result_pick  = 1'b1;
        send_op      = DN_RESULT;
        send_payload = DN_PAYLOAD_W'(dn_result_t'{mem: result_mem_q});
      end else if (chain_q == RQ_PEND) begin
        chain_pick   = 1'b1;
        send_op      = DN_CHAIN;
        send_payload = DN_PAYLOAD_W'(chain_msg_q);
      end else if (release_pend_q) begin
        release_pick = 1'b1;
        send_op      = DN_RELEASE;
      end else if (item_valid) begin
        item_pick    = 1'b1;
        send_op      = item_op;
        send_two     = item_two;
        send_payload = item_payload;
      end
      send_valid = sync_pick || abort_pick || clear_pick || mark_pick || result_pick || chain_pick ||
          release_pick || launch_pick || item_pick;
    end
  end

  assign sync_sent = sync_pick;
  assign chain.release_sent = release_pick;
  assign item_taken = item_pick;

  // GROUP
  // A group that cannot reach the cluster completes at once with every lane
  // aborted, so its power is released and the scheduler goes on. A launch is
  // judged on the link in its own cycle: one made while the link is not
  // ready (also in the cycle UP_READY is taken) is never sent, even if the
  // link is ready in the next cycle.
  logic                 done_q;
  logic                 dead_q;
  verdict_e [LANES-1:0] verdict_q;
  logic                 done_fault;

  assign done_fault = got_done && group_q != RQ_OUT;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      group_q      <= RQ_IDLE;
      dead_q       <= 1'b0;
      launch_msg_q <= '0;
      abort_sent_q <= 1'b0;
      abort_pend_q <= 1'b0;
      clear_pend_q <= 1'b0;
      done_q       <= 1'b0;
      verdict_q    <= '0;
    end else begin
      done_q <= 1'b0;

      dead_q <= 1'b0;
      if (launch.launch) begin
        group_q <= RQ_PEND;
        dead_q <= lost;
        abort_sent_q <= 1'b0;
        launch_msg_q <= '{
            entry: launch.entry,
            phases: launch.phases,
            lane_mem: launch.lane_mem,
            lane_valid: launch.lane_valid
        };
      end else if (group_q != RQ_IDLE && (lost || dead_q)) begin
        group_q <= RQ_IDLE;
        done_q  <= 1'b1;
        for (int k = 0; k < LANES; k++) begin
          verdict_q[k] <= launch_msg_q.lane_valid[k] ? VERDICT_ABORTED : VERDICT_NOT_TESTED;
        end
      end else if (launch_pick) begin
        group_q <= RQ_OUT;
      end else if (got_done && group_q == RQ_OUT) begin
        group_q   <= RQ_IDLE;
        done_q    <= 1'b1;
        verdict_q <= done_msg.verdict;
      end

      if (abort_pick) begin
        abort_pend_q <= 1'b0;
        abort_sent_q <= 1'b1;
      end else if (launch.abort && group_q == RQ_OUT && !abort_sent_q && ready) begin
        abort_pend_q <= 1'b1;
      end
      if (!ready) begin
        abort_pend_q <= 1'b0;
      end

      if (clear_pick || !ready) begin
        clear_pend_q <= 1'b0;
      end
      if (launch.clear && ready) begin
        clear_pend_q <= 1'b1;
      end
    end
  end

  // Idle with the copy current, or with the link down and not taking
  // UP_READY in this cycle: a launch made in the next cycle is then either
  // sent at once or never sent.
  assign launch.idle    = group_q == RQ_IDLE && (clean || !ready) && !ready_seen;
  assign launch.done    = done_q;
  assign launch.verdict = verdict_q;

  // RESULT READ
  logic        result_ack_q;
  logic        result_refused_q;
  mem_result_t result_data_q;
  logic        result_fault;

  assign result_fault = got_result && (result_q != RQ_OUT || result_msg.mem != result_mem_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      result_q         <= RQ_IDLE;
      result_mem_q     <= '0;
      result_ack_q     <= 1'b0;
      result_refused_q <= 1'b0;
      result_data_q    <= '0;
    end else begin
      result_ack_q     <= 1'b0;
      result_refused_q <= 1'b0;
      if (launch.result_req) begin
        result_q     <= RQ_PEND;
        result_mem_q <= launch.result_mem;
      end else if (result_q != RQ_IDLE && (lost || result_fault)) begin
        result_q         <= RQ_IDLE;
        result_ack_q     <= 1'b1;
        result_refused_q <= 1'b1;
        result_data_q    <= '0;
      end else if (result_pick) begin
        result_q <= RQ_OUT;
      end else if (got_result && result_q == RQ_OUT) begin
        result_q      <= RQ_IDLE;
        result_ack_q  <= 1'b1;
        result_data_q <= result_msg.result;
      end
    end
  end

  assign launch.result_ack     = result_ack_q;
  assign launch.result_refused = result_refused_q;
  assign launch.result         = result_data_q;

  // CHAIN COMMAND
  logic chain_ack_q;
  logic chain_refused_q;
  logic chain_marker_ok_q;
  logic chain_fault;

  assign chain_fault = got_chain && (chain_q != RQ_OUT || chain_msg.cmd != chain_msg_q.cmd);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chain_q           <= RQ_IDLE;
      chain_msg_q       <= '0;
      chain_ack_q       <= 1'b0;
      chain_refused_q   <= 1'b0;
      chain_marker_ok_q <= 1'b0;
    end else begin
      chain_ack_q       <= 1'b0;
      chain_refused_q   <= 1'b0;
      chain_marker_ok_q <= 1'b0;
      if (chain.cmd_req) begin
        chain_q     <= RQ_PEND;
        chain_msg_q <= '{length: chain.cmd_length, cmd: chain.cmd};
      end else if (chain_q != RQ_IDLE && (lost || chain_fault)) begin
        chain_q         <= RQ_IDLE;
        chain_ack_q     <= 1'b1;
        chain_refused_q <= 1'b1;
      end else if (chain_pick) begin
        chain_q <= RQ_OUT;
      end else if (got_chain && chain_q == RQ_OUT) begin
        chain_q           <= RQ_IDLE;
        chain_ack_q       <= 1'b1;
        chain_refused_q   <= chain_msg.refused;
        chain_marker_ok_q <= chain_msg.marker_ok && !chain_msg.refused;
      end
    end
  end

  assign chain.cmd_busy      = chain_q != RQ_IDLE;
  assign chain.cmd_ack       = chain_ack_q;
  assign chain.cmd_refused   = chain_refused_q;
  assign chain.cmd_marker_ok = chain_marker_ok_q;
  assign chain.out_valid     = out_valid && ready;
  assign chain.out_data      = out_data;
  assign chain.ready         = ready;
  assign chain_accept_o      = !lost;

  // ANSWER TIME-OUT
  // A cluster held in reset sends UP_HELLO only when its reset ends, so a
  // result read, chain command or chain bit it owes is given up after
  // LINK_TIMEOUT cycles without an answer, and the link is lost as at an
  // UP_HELLO. Any answer restarts the count. A running group is timed only
  // once DN_ABORT has gone out, because a live group can run far longer.
  localparam int WAIT_W = $clog2(LINK_TIMEOUT);
  localparam int OWED_W = $clog2(2 * LINK_STAGES_MAX + 8) + 1;  // a round trip of shifts, with room

  logic [OWED_W-1:0] bits_owed_q;  // chain bits still to come back
  logic [WAIT_W-1:0] wait_q;
  logic              abort_owed;  // UP_DONE of an aborted group
  logic              owed;
  logic              answered;

  assign abort_owed = group_q == RQ_OUT && abort_sent_q;
  assign owed = result_q != RQ_IDLE || chain_q != RQ_IDLE || bits_owed_q != '0 || abort_owed;
  assign answered = got_result || got_chain || got_done || chain.out_valid;
  assign timeout = ready && owed && !answered && wait_q == WAIT_W'(LINK_TIMEOUT - 1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bits_owed_q <= '0;
      wait_q      <= '0;
    end else begin
      if (!ready) begin
        bits_owed_q <= '0;
      end else begin
        // The count stops at its top, because a cluster in reset returns none
        // of a long stream.
        bits_owed_q <= bits_owed_q + OWED_W'(chain.shift && !(&bits_owed_q)) -
            OWED_W'(chain.out_valid && bits_owed_q != '0);
      end

      if (!ready || !owed || answered) begin
        wait_q <= '0;
      end else begin
        wait_q <= wait_q + WAIT_W'(1);
      end
    end
  end

  // RELEASE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      release_pend_q <= 1'b0;
    end else if (!ready || release_pick) begin
      release_pend_q <= 1'b0;
      if (ready && (chain.release_req || release_i)) begin
        release_pend_q <= 1'b1;
      end
    end else if (chain.release_req || release_i) begin
      release_pend_q <= 1'b1;
    end
  end

  // DIAGNOSIS WORDS
  assign diag_valid_o = got_diag;
  assign diag_mem_o   = diag_msg.mem;
  assign diag_phase_o = diag_msg.phase;
  assign diag_addr_o  = diag_msg.addr;
  assign diag_vec_o   = diag_msg.vec;

  // FAULTS AND STATUS
  // Upstream traffic before the link is ready is dropped without a fault.
  logic              fault_event;
  logic              error_q;
  net_status_t       status_q;
  logic        [5:0] done_count;

  assign fault_event = ready && (rx_fault || hello_seen || timeout || got_fault || done_fault || result_fault ||
      chain_fault || (msg_valid && msg_op == UP_READY));

  always_comb begin
    done_count = '0;
    for (int k = 0; k < LANES; k++) begin
      if (launch_msg_q.lane_valid[k]) begin
        done_count = done_count + 6'd1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      error_q  <= 1'b0;
      status_q <= '0;
    end else begin
      error_q <= fault_event;

      status_q.ready <= ready && !lost || ready_seen;
      status_q.running <= group_q != RQ_IDLE || launch.launch;
      if (fault_event) begin
        status_q.fault <= 1'b1;
      end
      if (chain_ack_q && chain_msg_q.cmd == LCH_UPDATE) begin
        status_q.chain_error <= !chain_marker_ok_q;
      end

      if (launch.clear) begin
        status_q.any_repaired     <= 1'b0;
        status_q.any_unrepairable <= 1'b0;
        status_q.any_verify_fail  <= 1'b0;
        status_q.any_other        <= 1'b0;
        status_q.finished         <= '0;
      end else begin
        if (done_q) begin
          status_q.finished <= status_q.finished + done_count;
          for (int k = 0; k < LANES; k++) begin
            if (launch_msg_q.lane_valid[k]) begin
              unique case (verdict_q[k])
                VERDICT_REPAIRED: status_q.any_repaired <= 1'b1;
                VERDICT_UNREPAIRABLE: status_q.any_unrepairable <= 1'b1;
                VERDICT_VERIFY_FAIL: status_q.any_verify_fail <= 1'b1;
                VERDICT_SKIPPED, VERDICT_ABORTED: status_q.any_other <= 1'b1;
                default: ;
              endcase
            end
          end
        end
        if (launch.mark) begin
          if (done_q) begin
            status_q.finished <= status_q.finished + done_count + 6'd1;
          end else begin
            status_q.finished <= status_q.finished + 6'd1;
          end
          if (launch.mark_verdict == VERDICT_SKIPPED || launch.mark_verdict == VERDICT_ABORTED) begin
            status_q.any_other <= 1'b1;
          end
        end
      end
      status_q.zero <= '0;
    end
  end

  assign status_o = status_q;
  assign error_o  = error_q;

endmodule
