// Cluster side of the hub link: start handshake, program copy, requests, answers and faults.
module tj_cluster_link
  import tj_pkg::*;
#(
    parameter int N_MEMS = 4,
    localparam int PAYLOAD_W = LINK_HEAD_W + LINK_BODY_W
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    // assembled downstream messages
    input  logic                                         msg_valid_i,
    input  logic        [  LINK_OP_W-1:0]                msg_op_i,
    input  logic        [  PAYLOAD_W-1:0]                msg_payload_i,
    input  logic                                         rx_fault_valid_i,
    input  link_fault_e                                  rx_fault_reason_i,
    input  logic        [  LINK_OP_W-1:0]                rx_fault_op_i,
    // upstream beats
    output logic                                         up_valid_o,
    output link_beat_t                                   up_beat_o,
    output logic                                         linked_o,              // synchronized, traffic is taken
    // program copy
    output march_elem_t [   ELEMENTS-1:0]                elem_o,
    output background_t [BACKGROUNDS-1:0]                bg_o,
    output section_t    [            2:0]                section_o,
    // group sequencer
    output logic                                         launch_o,
    output logic        [      LANES-1:0]                launch_lanes_o,
    output logic        [      LANES-1:0][MEM_IDX_W-1:0] launch_mem_o,
    output type_entry_t                                  launch_entry_o,
    output phase_sel_t                                   launch_phases_o,
    output logic                                         abort_o,
    input  logic                                         seq_idle_i,
    input  logic                                         seq_record_i,
    input  logic                                         seq_done_i,
    input  logic        [      LANES-1:0]                group_lanes_i,
    input  logic        [      LANES-1:0][MEM_IDX_W-1:0] group_mem_i,
    input  mem_result_t [      LANES-1:0]                group_result_i,
    // repair chain
    output logic                                         chain_cmd_valid_o,
    output link_chain_e                                  chain_cmd_o,
    output logic        [CHAIN_LEN_W-1:0]                chain_length_o,
    output logic                                         chain_refuse_o,
    output logic                                         chain_close_o,
    input  logic                                         chain_idle_i,
    input  logic                                         chain_open_i,
    input  logic                                         chain_answer_valid_i,
    input  up_chain_t                                    chain_answer_i,
    // diagnosis buffer
    output logic                                         diag_flush_o,
    input  logic                                         diag_empty_i,
    input  up_diag_t                                     diag_head_i,
    output logic                                         diag_pop_o,
    // collars
    output logic                                         repair_done_o
);

  // UPSTREAM SOURCES, FIRST WINS
  typedef enum int {
    SRC_READY,
    SRC_HELLO,
    SRC_FAULT,
    SRC_CHAIN,
    SRC_RESULT,
    SRC_REFUSED,  // UP_DONE of a launch that could not be taken
    SRC_DONE,
    SRC_DIAG,
    SOURCES
  } source_e;

  typedef enum logic [1:0] {
    LS_HELLO,    // out of reset, waiting for the first DN_SYNC
    LS_SYNCING,  // DN_SYNC taken, waiting for the group and the chain to stop
    LS_READY
  } link_state_e;

  localparam int HELLO_W = $clog2(LINK_HELLO);

  // MESSAGE DECODE
  dn_sync_t sync_msg;
  dn_elem_t elem_msg;
  dn_bg_t bg_msg;
  dn_sections_t sections_msg;
  dn_launch_t launch_msg;
  dn_mark_t mark_msg;
  dn_result_t result_msg;
  dn_chain_t chain_msg;

  assign sync_msg = dn_sync_t'(msg_payload_i[$bits(dn_sync_t)-1:0]);
  assign elem_msg = dn_elem_t'(msg_payload_i[$bits(dn_elem_t)-1:0]);
  assign bg_msg = dn_bg_t'(msg_payload_i[$bits(dn_bg_t)-1:0]);
  assign sections_msg = dn_sections_t'(msg_payload_i[$bits(dn_sections_t)-1:0]);
  assign launch_msg = dn_launch_t'(msg_payload_i[$bits(dn_launch_t)-1:0]);
  assign mark_msg = dn_mark_t'(msg_payload_i[$bits(dn_mark_t)-1:0]);
  assign result_msg = dn_result_t'(msg_payload_i[$bits(dn_result_t)-1:0]);
  assign chain_msg = dn_chain_t'(msg_payload_i[$bits(dn_chain_t)-1:0]);

  // The type entry fills DN_LAUNCH's two beats, so no payload bit is left unused.
  if (DN_LAUNCH_W > PAYLOAD_W) begin : g_launch_width
    $error("tj_cluster_link: DN_LAUNCH of %0d bits exceeds %0d payload bits", DN_LAUNCH_W, PAYLOAD_W);
  end

  link_state_e state_q;
  logic linked;
  logic is_sync;
  logic take;

  assign linked = state_q == LS_READY;
  assign is_sync = msg_valid_i && msg_op_i == DN_SYNC;
  assign take = msg_valid_i && linked;

  // GROUP AND CHAIN STATE
  logic launch_q;
  logic abort_q;
  logic done_pending_q;
  logic refused_pending_q;
  logic result_pending_q;
  logic chain_pending_q;
  logic group_busy;
  logic group_running;
  logic chain_busy;

  assign group_running = launch_q || !seq_idle_i;
  assign group_busy = group_running || done_pending_q;
  assign chain_busy = !chain_idle_i || chain_open_i;

  logic take_program;
  logic take_launch;
  logic take_abort;
  logic take_result;
  logic take_chain;
  logic unexpected;

  always_comb begin
    take_program = 1'b0;
    take_launch  = 1'b0;
    take_abort   = 1'b0;
    take_result  = 1'b0;
    take_chain   = 1'b0;
    unexpected   = 1'b0;
    if (take) begin
      case (msg_op_i)
        DN_ELEM, DN_BG, DN_SECTIONS: begin
          take_program = !group_busy;
          unexpected   = group_busy;
        end
        DN_LAUNCH: begin
          take_launch = !group_busy && !chain_busy && !chain_pending_q;
          unexpected  = !take_launch;
        end
        DN_ABORT: take_abort = group_running;
        DN_RESULT: begin
          take_result = !result_pending_q;
          unexpected  = result_pending_q;
        end
        DN_CHAIN: begin
          take_chain = chain_idle_i && !chain_pending_q;
          unexpected = !take_chain;
        end
        default:  ;
      endcase
    end
  end

  // A DN_ABORT reaches the sequencer in the cycle it is decoded, to keep the
  // abort bound short. The flop holds it until the sequencer is idle.
  assign abort_o = abort_q || take_abort || (is_sync && group_running);

  // LINK STATE
  logic [EPOCH_W-1:0] epoch_q;
  logic [HELLO_W-1:0] hello_timer_q;
  logic [SOURCES-1:0] grant;
  logic ready_req;

  assign ready_req = state_q == LS_SYNCING && !group_running && !done_pending_q && chain_idle_i &&
      !chain_open_i && diag_empty_i;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= LS_HELLO;
      epoch_q <= '0;
      hello_timer_q <= '0;
    end else begin
      if (state_q == LS_HELLO) begin
        if (grant[SRC_HELLO]) begin
          hello_timer_q <= HELLO_W'(LINK_HELLO - 1);
        end else if (hello_timer_q != '0) begin
          hello_timer_q <= hello_timer_q - HELLO_W'(1);
        end
      end
      if (grant[SRC_READY]) begin
        state_q <= LS_READY;
      end
      if (is_sync) begin
        state_q <= LS_SYNCING;
        epoch_q <= sync_msg.epoch;
      end
    end
  end

  assign linked_o = linked;
  assign chain_close_o = is_sync;
  assign diag_flush_o = !linked;

  // GROUP LAUNCH AND ABORT
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      launch_q <= 1'b0;
      abort_q <= 1'b0;
      launch_lanes_o <= '0;
      launch_mem_o <= '0;
      launch_entry_o <= '0;
      launch_phases_o <= '0;
    end else begin
      launch_q <= take_launch;
      if (take_launch) begin
        launch_lanes_o  <= launch_msg.lane_valid;
        launch_mem_o    <= launch_msg.lane_mem;
        launch_entry_o  <= launch_msg.entry;
        launch_phases_o <= launch_msg.phases;
      end
      if (abort_o && group_running) begin
        abort_q <= 1'b1;
      end else if (seq_idle_i && !launch_q) begin
        abort_q <= 1'b0;
      end
    end
  end

  assign launch_o = launch_q;

  // PROGRAM COPY
  march_elem_t [ELEMENTS-1:0] elem_q;
  background_t [BACKGROUNDS-1:0] bg_q;
  section_t [2:0] section_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      elem_q <= '0;
      bg_q <= '0;
      section_q <= '0;
    end else if (take_program) begin
      case (msg_op_i)
        DN_ELEM: elem_q[elem_msg.index] <= elem_msg.elem;
        DN_BG:   bg_q[bg_msg.index] <= bg_msg.bg;
        default: section_q <= sections_msg.section;
      endcase
    end
  end

  assign elem_o = elem_q;
  assign bg_o = bg_q;
  assign section_o = section_q;

  // RESULT LATCHES
  // A record written by the sequencer wins over DN_CLEAR or DN_MARK in the
  // same cycle.
  mem_result_t [N_MEMS-1:0] result_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      result_q <= '0;
    end else begin
      if (take && msg_op_i == DN_CLEAR) begin
        result_q <= '0;
      end
      if (take && msg_op_i == DN_MARK && int'(mark_msg.mem) < N_MEMS) begin
        result_q[mark_msg.mem] <= '{verdict: mark_msg.verdict, default: '0};
      end
      if (seq_record_i) begin
        for (int k = 0; k < LANES; k++) begin
          if (group_lanes_i[k] && int'(group_mem_i[k]) < N_MEMS) begin
            result_q[group_mem_i[k]] <= group_result_i[k];
          end
        end
      end
    end
  end

  // ANSWERS
  // A DN_SYNC drops every answer still owed, because the hub drops all but
  // UP_READY until the link is up again.
  up_result_t result_answer_q;
  up_chain_t chain_answer_q;
  up_done_t done_answer_q;
  logic repair_done_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_pending_q <= 1'b0;
      refused_pending_q <= 1'b0;
      result_pending_q <= 1'b0;
      chain_pending_q <= 1'b0;
      result_answer_q <= '0;
      chain_answer_q <= '0;
      done_answer_q <= '0;
      repair_done_q <= 1'b0;
    end else begin
      if (grant[SRC_DONE]) begin
        done_pending_q <= 1'b0;
      end
      if (seq_done_i && linked) begin
        done_pending_q <= 1'b1;
        for (int k = 0; k < LANES; k++) begin
          done_answer_q.verdict[k] <= group_result_i[k].verdict;
        end
      end

      if (grant[SRC_REFUSED]) begin
        refused_pending_q <= 1'b0;
      end
      if (take && msg_op_i == DN_LAUNCH && !take_launch) begin
        refused_pending_q <= 1'b1;
      end
      // A cut-off launch is answered too, or the hub would hold its power for
      // ever. With a group running it cannot be the hub's own launch.
      if (linked && rx_fault_valid_i && rx_fault_reason_i == FAULT_SHORT && rx_fault_op_i == DN_LAUNCH &&
          !group_running) begin
        refused_pending_q <= 1'b1;
      end

      if (grant[SRC_RESULT]) begin
        result_pending_q <= 1'b0;
      end
      if (take_result) begin
        result_pending_q <= 1'b1;
        result_answer_q.mem <= result_msg.mem;
        result_answer_q.result <= int'(result_msg.mem) < N_MEMS ? result_q[result_msg.mem] : '0;
      end

      if (grant[SRC_CHAIN]) begin
        chain_pending_q <= 1'b0;
      end
      if (chain_answer_valid_i && linked) begin
        chain_pending_q <= 1'b1;
        chain_answer_q  <= chain_answer_i;
      end

      if (take && msg_op_i == DN_RELEASE) begin
        repair_done_q <= 1'b1;
      end

      if (is_sync) begin
        done_pending_q <= 1'b0;
        refused_pending_q <= 1'b0;
        result_pending_q <= 1'b0;
        chain_pending_q <= 1'b0;
      end
    end
  end

  assign chain_cmd_valid_o = take_chain;
  assign chain_cmd_o = chain_msg.cmd;
  assign chain_length_o = chain_msg.length;
  assign chain_refuse_o = group_busy;
  assign repair_done_o = repair_done_q;

  // FAULTS
  // One fault waits at a time. Later faults meanwhile are merged into it,
  // since the hub keeps one fault flag per cluster.
  logic fault_pending_q;
  up_fault_t fault_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fault_pending_q <= 1'b0;
      fault_q <= '0;
    end else begin
      if (grant[SRC_FAULT]) begin
        fault_pending_q <= 1'b0;
      end
      if (linked && !fault_pending_q && !is_sync) begin
        if (rx_fault_valid_i) begin
          fault_pending_q <= 1'b1;
          fault_q.reason <= 3'(rx_fault_reason_i);
          fault_q.op <= rx_fault_op_i;
        end else if (unexpected) begin
          fault_pending_q <= 1'b1;
          fault_q.reason <= 3'(FAULT_UNEXPECTED);
          fault_q.op <= msg_op_i;
        end
      end
      if (is_sync) begin
        fault_pending_q <= 1'b0;
      end
    end
  end

  // UPSTREAM ARBITER
  logic [SOURCES-1:0] up_req;
  up_op_e [SOURCES-1:0] up_op;
  logic [SOURCES-1:0][LINK_PAYLOAD_W-1:0] up_payload;
  up_ready_t ready_answer;
  up_done_t refused_answer;

  assign ready_answer.epoch = epoch_q;

  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      refused_answer.verdict[k] = VERDICT_ABORTED;
    end
  end

  always_comb begin
    up_req = '0;
    up_req[SRC_READY] = ready_req && !is_sync;
    up_req[SRC_HELLO] = state_q == LS_HELLO && hello_timer_q == '0 && !is_sync;
    up_req[SRC_FAULT] = fault_pending_q && linked;
    up_req[SRC_CHAIN] = chain_pending_q && linked;
    up_req[SRC_RESULT] = result_pending_q && linked;
    up_req[SRC_REFUSED] = refused_pending_q && linked;
    up_req[SRC_DONE] = done_pending_q && linked && diag_empty_i;
    up_req[SRC_DIAG] = !diag_empty_i && linked;

    for (int s = 0; s < SOURCES; s++) begin
      up_op[s] = UP_HELLO;
    end
    up_op[SRC_READY] = UP_READY;
    up_op[SRC_FAULT] = UP_FAULT;
    up_op[SRC_CHAIN] = UP_CHAIN;
    up_op[SRC_RESULT] = UP_RESULT;
    up_op[SRC_REFUSED] = UP_DONE;
    up_op[SRC_DONE] = UP_DONE;
    up_op[SRC_DIAG] = UP_DIAG;

    up_payload = '0;
    up_payload[SRC_READY] = LINK_PAYLOAD_W'(ready_answer);
    up_payload[SRC_FAULT] = LINK_PAYLOAD_W'(fault_q);
    up_payload[SRC_CHAIN] = LINK_PAYLOAD_W'(chain_answer_q);
    up_payload[SRC_RESULT] = LINK_PAYLOAD_W'(result_answer_q);
    up_payload[SRC_REFUSED] = LINK_PAYLOAD_W'(refused_answer);
    up_payload[SRC_DONE] = LINK_PAYLOAD_W'(done_answer_q);
    up_payload[SRC_DIAG] = LINK_PAYLOAD_W'(diag_head_i);
  end

  assign diag_pop_o = grant[SRC_DIAG];

  tj_cluster_up #(
      .SOURCES(SOURCES)
  ) u_up (
      .clk         (clk),
      .rst_n       (rst_n),
      .req_i       (up_req),
      .op_i        (up_op),
      .payload_i   (up_payload),
      .grant_o     (grant),
      .beat_valid_o(up_valid_o),
      .beat_o      (up_beat_o)
  );

endmodule
