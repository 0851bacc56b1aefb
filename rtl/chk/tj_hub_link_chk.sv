// Assertions on one hub link port: single requests, whole messages and launch conditions.
module tj_hub_link_chk
  import tj_pkg::*;
  import tj_hub_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic                          ready,
    input logic       [LINK_VALID_W-1:0] dn_valid,
    input link_beat_t                    dn_beat,
    input logic                          launch,
    input logic                          result_req,
    input logic                          chain_req,
    input logic                          chain_shift,
    input logic                          group_idle,
    input logic                          result_idle,
    input logic                          chain_idle,
    input logic                          chain_opening,  // an OPEN command waits for its answer
    input logic                          send_valid,
    input down_op_e                      send_op,
    input logic                          launch_pick,
    input logic                          clean,
    input logic                          mark_push,
    input logic                          mark_pick,
    input logic       [             1:0] mark_count,
    // upstream messages as the port decodes them
    input logic                          msg_valid,
    input up_op_e                        msg_op,
    input logic       [     EPOCH_W-1:0] msg_epoch,
    // answer time-out
    input logic                          chain_bit,      // a chain bit came back
    input logic                          bits_owed,
    input logic                          abort_owed,     // UP_DONE owed for a group sent DN_ABORT
    input logic                          done_answer,    // UP_DONE taken on a ready link
    input logic                          timeout,
    input logic                          accept,         // the chain port takes a command
    input logic                          release_sent,
    input logic                          release_pend,   // DN_RELEASE waits to be sent
    input logic                          lost            // the port starts no message but SYNC
);

  down_op_e beat_op;
  logic     beat_first;
  logic     beat_long;

  assign beat_op    = down_op_e'(dn_beat.data[LINK_DATA_W-1-:LINK_OP_W]);
  assign beat_first = dn_valid[LINK_VALID_BEAT] && dn_beat.first;
  assign beat_long  = beat_first && beat_op inside {DN_ELEM, DN_BG, DN_LAUNCH};

  // ONE REQUEST OF EACH KIND
  a_one_launch :
  assert property (@(posedge clk) disable iff (!rst_n) launch |-> group_idle);
  a_one_result :
  assert property (@(posedge clk) disable iff (!rst_n) result_req |-> result_idle);
  a_one_chain :
  assert property (@(posedge clk) disable iff (!rst_n) chain_req |-> chain_idle);

  // WHOLE MESSAGES
  a_second_beat :
  assert property (@(posedge clk) disable iff (!rst_n) beat_long |=> dn_valid[LINK_VALID_BEAT] && !dn_beat.first);
  a_no_stray_beat :
  assert property (@(posedge clk) disable iff (!rst_n) dn_valid[LINK_VALID_BEAT] && !dn_beat.first |-> $past(
      beat_long
  ));
  a_sync_only :
  assert property (@(posedge clk) disable iff (!rst_n) send_valid && !ready |-> send_op == DN_SYNC);

  // LAUNCH AND CHAIN
  // launch is the scheduler's launch pulse (launch.launch). A launch on a
  // ready link finds the program copy current, and its DN_LAUNCH's first
  // beat leaves in the second cycle unless the link is lost in the first.
  // A launch while the link is not ready is never sent.
  a_launch_current :
  assert property (@(posedge clk) disable iff (!rst_n) launch && !lost |-> clean);
  a_launch_second_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
      launch && !lost ##1 !lost |=> beat_first && beat_op == DN_LAUNCH);
  a_launch_down_unsent :
  assert property (@(posedge clk) disable iff (!rst_n) launch && lost |=> !launch_pick);
  a_launch_clean :
  assert property (@(posedge clk) disable iff (!rst_n) launch_pick |-> clean && ready);
  a_no_shift_while_opening :
  assert property (@(posedge clk) disable iff (!rst_n) chain_opening |-> !chain_shift);
  a_shift_on_ready_link :
  assert property (@(posedge clk) disable iff (!rst_n) dn_valid[LINK_VALID_SHIFT] |-> $past(ready));
  a_chain_req_on_ready_link :
  assert property (@(posedge clk) disable iff (!rst_n) chain_req |-> ready);
  a_chain_beat_on_ready_link :
  assert property (@(posedge clk) disable iff (!rst_n) beat_first && beat_op == DN_CHAIN |-> ready && $past(ready));

  // NOTHING BUT DN_SYNC BEFORE ITS UP_READY
  // The epoch is followed from the pins. A message or shift on the pins in
  // cycle t was chosen in t-1, so it is judged by what had arrived before that.
  logic               sync_out_q;
  logic [EPOCH_W-1:0] sync_epoch_q;
  logic               answered_q;
  logic               sync_beat;

  assign sync_beat = beat_first && beat_op == DN_SYNC;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sync_out_q   <= 1'b0;
      sync_epoch_q <= '0;
      answered_q   <= 1'b0;
    end else if (sync_beat) begin
      sync_out_q   <= 1'b1;
      sync_epoch_q <= dn_beat.data[EPOCH_W-1:0];
      answered_q   <= 1'b0;
    end else if (msg_valid && msg_op == UP_HELLO) begin
      answered_q <= 1'b0;
    end else if (msg_valid && msg_op == UP_READY && sync_out_q && msg_epoch == sync_epoch_q) begin
      answered_q <= 1'b1;
    end
  end

  a_nothing_before_ready :
  assert property (@(posedge clk) disable iff (!rst_n) beat_first && beat_op != DN_SYNC |-> $past(answered_q));
  a_no_shift_before_ready :
  assert property (@(posedge clk) disable iff (!rst_n) dn_valid[LINK_VALID_SHIFT] |-> $past(answered_q));

  // ANSWER TIME-OUT
  // Each owed answer is aged here apart from the port's own count. A live
  // cluster answers within LINK_WAIT_MAX, and the time-out comes only once
  // some answer has been owed for LINK_TIMEOUT - 1 cycles, so it never meets
  // an answer that a live cluster still gives.
  if (LINK_TIMEOUT <= LINK_WAIT_MAX) begin : g_bad_timeout
    $error(
        "tj_hub_link_chk: LINK_TIMEOUT %0d not above LINK_WAIT_MAX %0d", LINK_TIMEOUT, LINK_WAIT_MAX
    );
  end

  // The UP_DONE of an aborted group is aged from the cycle DN_ABORT is on the
  // pins. It crosses both pipes, the cluster's abort bound and the two input
  // stages of the port.
  localparam int ABORT_WAIT_MAX = LINK_ABORT_MAX + 2 * LINK_STAGES_MAX + 2;

  if (ABORT_WAIT_MAX > LINK_WAIT_MAX) begin : g_bad_abort_bound
    $error(
        "tj_hub_link_chk: abort answer bound %0d above LINK_WAIT_MAX %0d", ABORT_WAIT_MAX, LINK_WAIT_MAX
    );
  end

  localparam int AGE_W = $clog2(LINK_TIMEOUT) + 1;

  logic [AGE_W-1:0] result_age_q;
  logic [AGE_W-1:0] chain_age_q;
  logic [AGE_W-1:0] bits_age_q;  // since the last chain bit, or since bits became owed
  logic [AGE_W-1:0] done_age_q;
  logic             result_answer;
  logic             chain_answer;
  logic             oldest_expired;

  assign result_answer = ready && msg_valid && msg_op == UP_RESULT && !result_idle;
  assign chain_answer = ready && msg_valid && msg_op == UP_CHAIN && !chain_idle;
  assign oldest_expired = !result_idle && int'(result_age_q) >= LINK_TIMEOUT - 1 ||
      !chain_idle && int'(chain_age_q) >= LINK_TIMEOUT - 1 || bits_owed && int'(bits_age_q) >= LINK_TIMEOUT - 1 ||
      abort_owed && int'(done_age_q) >= LINK_TIMEOUT - 1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      result_age_q <= '0;
      chain_age_q  <= '0;
      bits_age_q   <= '0;
      done_age_q   <= '0;
    end else begin
      result_age_q <= result_idle ? '0 : result_age_q + AGE_W'(!(&result_age_q));
      chain_age_q  <= chain_idle ? '0 : chain_age_q + AGE_W'(!(&chain_age_q));
      bits_age_q   <= !bits_owed || chain_bit ? '0 : bits_age_q + AGE_W'(!(&bits_age_q));
      done_age_q   <= !abort_owed ? '0 : done_age_q + AGE_W'(!(&done_age_q));
    end
  end

  a_result_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) result_answer |-> int'(result_age_q) <= LINK_WAIT_MAX);
  a_chain_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) chain_answer |-> int'(chain_age_q) <= LINK_WAIT_MAX);
  a_bits_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) chain_bit && bits_owed |-> int'(bits_age_q) <= LINK_WAIT_MAX);
  a_abort_done_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) done_answer && abort_owed |-> int'(done_age_q) <= ABORT_WAIT_MAX);
  a_timeout_late :
  assert property (@(posedge clk) disable iff (!rst_n) timeout |-> ready && oldest_expired);
  a_timeout_takes_link :
  assert property (@(posedge clk) disable iff (!rst_n) timeout |=> !ready);
  a_no_shift_while_command :
  assert property (@(posedge clk) disable iff (!rst_n) chain_shift && ready |-> chain_idle);

  // RELEASE
  // The loader counts a DN_RELEASE as delivered only in a cycle the port accepts.
  a_release_accepted :
  assert property (@(posedge clk) disable iff (!rst_n) release_sent |-> accept);
  a_release_on_link :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_sent |=> beat_first && beat_op == DN_RELEASE);

  // Every cycle that DN_RELEASE waits on a ready link puts a beat of another
  // message on the pins. The longest wait is behind the DN_MARK of every
  // other memory of the cluster after an ABORT, one program beat and one
  // DN_RESULT.
  localparam int RELEASE_WAIT_MAX = MAX_MEMS + 1;
  localparam int RELEASE_AGE_W = $clog2(RELEASE_WAIT_MAX + 2);

  logic [RELEASE_AGE_W-1:0] release_age_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      release_age_q <= '0;
    end else if (!release_pend || release_sent || lost) begin
      release_age_q <= '0;
    end else if (int'(release_age_q) <= RELEASE_WAIT_MAX) begin
      release_age_q <= release_age_q + RELEASE_AGE_W'(1);
    end
  end

  a_release_waits_for_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_pend && !release_sent && !lost |=> dn_valid[LINK_VALID_BEAT]);
  a_release_in_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_sent |-> int'(release_age_q) <= RELEASE_WAIT_MAX);

  // MARK QUEUE
  a_mark_room :
  assert property (@(posedge clk) disable iff (!rst_n) mark_push |-> mark_count < 2'd2 || mark_pick);

endmodule

bind tj_hub_link tj_hub_link_chk u_hub_link_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .ready        (ready),
    .dn_valid     (dn_valid_o),
    .dn_beat      (dn_data_o[tj_pkg::LINK_W-1:0]),
    .launch       (launch.launch),
    .result_req   (launch.result_req),
    .chain_req    (chain.cmd_req),
    .chain_shift  (chain.shift),
    .group_idle   (group_q == RQ_IDLE),
    .result_idle  (result_q == RQ_IDLE),
    .chain_idle   (chain_q == RQ_IDLE),
    .chain_opening(chain_q != RQ_IDLE && chain_msg_q.cmd inside {LCH_OPEN_ALL, LCH_OPEN_NEW, LCH_OPEN}),
    .send_valid   (send_valid),
    .send_op      (send_op),
    .launch_pick  (launch_pick),
    .clean        (clean),
    .mark_push    (mark_push),
    .mark_pick    (mark_pick),
    .mark_count   (mark_count_q),
    .msg_valid    (msg_valid),
    .msg_op       (msg_op),
    .msg_epoch    (ready_msg.epoch),
    .chain_bit    (chain.out_valid),
    .bits_owed    (bits_owed_q != '0),
    .abort_owed   (abort_owed),
    .done_answer  (got_done),
    .timeout      (timeout),
    .accept       (chain_accept_o),
    .release_sent (chain.release_sent),
    .release_pend (release_pend_q),
    .lost         (lost)
);
