// REGACC data register of the TAP and its register access in the clk domain.
module tj_tap_regacc
  import tj_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    // tck side, from the TAP controller
    input  logic                  tck,
    input  logic                  trst_n,
    input  logic                  tap_reset,  // Test-Logic-Reset
    input  logic                  select,     // REGACC is the current instruction
    input  logic                  capture,
    input  logic                  shift,
    input  logic                  update,
    input  logic                  tdi,
    output logic                  tdo,
    // clk side
           tj_regacc_if.requester regacc
);

  // DATA REGISTER LAYOUT
  localparam int DR_W = 52;
  localparam int BIT_GO = 0;  // shifted in; busy when captured
  localparam int BIT_WRITE = 1;  // shifted in; done when captured
  localparam int BIT_ERROR = 2;  // captured only
  localparam int BIT_LOST = 3;  // captured only
  localparam int ADDR_LSB = 4;
  localparam int DATA_LSB = ADDR_LSB + APB_ADDR_W;

  localparam int TAG_W = 2;
  localparam logic [1:0] CONFIRM_LAST = 2'd2;  // report on the third edge after the answer
  localparam int REQ_W = TAG_W + 1 + APB_ADDR_W + APB_DATA_W;
  localparam int ANSWER_W = TAG_W + 1 + APB_DATA_W;

  typedef struct packed {
    logic [TAG_W-1:0]      tag;
    logic                  write;
    logic [APB_ADDR_W-1:0] addr;
    logic [APB_DATA_W-1:0] wdata;
  } request_t;

  typedef struct packed {
    logic [TAG_W-1:0]      tag;
    logic                  error;
    logic [APB_DATA_W-1:0] rdata;
  } response_t;

  typedef enum logic [1:0] {
    ACC_IDLE,
    ACC_BUSY,    // request held on the register port until ack
    ACC_ANSWER,  // answer waiting for the response crossing
    ACC_RELEASE  // request word handed back to the crossing
  } acc_state_e;

  // TCK SIDE STATE
  logic       [      DR_W-1:0] shift_q;
  logic                        busy_at_capture_q;
  logic                        staged_q;  // access taken, not yet in the crossing
  logic                        outstanding_q;  // in the crossing, not yet reported
  logic                        answered_q;  // answer taken, waiting out the reset flag
  logic       [           1:0] confirm_q;  // tck edges waited since the answer
  logic                        answer_error_q;
  logic       [APB_DATA_W-1:0] answer_rdata_q;
  logic       [     TAG_W-1:0] tag_q;
  request_t                    stage_q;
  logic                        done_q;
  logic                        error_q;
  logic                        lost_q;
  logic       [APB_ADDR_W-1:0] report_addr_q;
  logic       [APB_DATA_W-1:0] report_data_q;
  logic                        busy;
  logic                        start;
  logic                        cut_off;

  // CROSSING SIGNALS
  logic                        req_src_ready;
  logic                        req_src_accept;
  logic                        req_src_drop;
  logic                        req_dst_valid;
  logic                        req_dst_ready;
  request_t                    req_dst_data;
  logic                        resp_src_valid;
  logic                        resp_src_ready;
  logic                        resp_src_peer_rst;
  logic                        resp_dst_valid;
  response_t                   resp_dst_data;
  logic                        resp_match;
  logic                        req_src_peer_rst;
  logic                        clk_reset_q;  // clk reset already seen by the request crossing
  logic                        clk_reset_new;

  // verilator lint_off UNUSEDSIGNAL
  // Status outputs of the crossings that this side does not need
  logic                        req_src_done;
  logic                        req_dst_peer_rst;
  logic                        resp_src_done;
  logic                        resp_src_drop;
  logic                        resp_dst_peer_rst;
  logic                        unused_status;
  // verilator lint_on UNUSEDSIGNAL

  // CLK SIDE STATE
  acc_state_e                  acc_state_q;
  response_t                   answer_q;

  // SHIFT PATH
  assign busy  = staged_q || outstanding_q;
  assign start = select && update && shift_q[BIT_GO] && !busy_at_capture_q;

  always_ff @(posedge tck) begin
    if (select && capture) begin
      shift_q                      <= '0;
      shift_q[BIT_GO]              <= busy;
      shift_q[BIT_WRITE]           <= done_q;
      shift_q[BIT_ERROR]           <= error_q;
      shift_q[BIT_LOST]            <= lost_q;
      shift_q[DATA_LSB-1:ADDR_LSB] <= report_addr_q;
      shift_q[DR_W-1:DATA_LSB]     <= report_data_q;
    end else if (select && shift) begin
      shift_q <= {tdi, shift_q[DR_W-1:1]};
    end
  end

  assign tdo = shift_q[0];

  // ACCESS STATE
  // The answer is taken only under the tag of the outstanding access, so an
  // answer that outlived a TAP reset or a lost access is never reported.
  assign resp_match = resp_dst_valid && outstanding_q && resp_dst_data.tag == tag_q;

  // A clk reset reaches this side as the crossing's peer reset flag, at the
  // latest on the fourth tck edge after it when a synchronizer bit settles late.
  // An access still staged then was started before the reset, so it is reported
  // lost rather than made afterwards.
  assign clk_reset_new = req_src_peer_rst && !clk_reset_q;

  // An answer can be taken after a clk reset has begun, and the reset flag
  // can take three more edges to get through when one of its synchronizer bits
  // settles late. The answer is therefore held for three tck edges, and a flag
  // seen by then reports the access lost, so a finished report always means no
  // clk reset began before the answer was taken.
  assign cut_off = outstanding_q && (req_src_peer_rst || req_src_drop);

  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      clk_reset_q <= 1'b0;
    end else begin
      clk_reset_q <= req_src_peer_rst;
    end
  end

  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      busy_at_capture_q <= 1'b0;
      staged_q          <= 1'b0;
      outstanding_q     <= 1'b0;
      answered_q        <= 1'b0;
      confirm_q         <= '0;
      answer_error_q    <= 1'b0;
      answer_rdata_q    <= '0;
      tag_q             <= '0;
      stage_q           <= '0;
      done_q            <= 1'b0;
      error_q           <= 1'b0;
      lost_q            <= 1'b0;
      report_addr_q     <= '0;
      report_data_q     <= '0;
    end else if (tap_reset) begin
      // tag_q is kept so an answer still in flight cannot match a new access
      busy_at_capture_q <= 1'b0;
      staged_q          <= 1'b0;
      outstanding_q     <= 1'b0;
      answered_q        <= 1'b0;
      confirm_q         <= '0;
      stage_q           <= '0;
      done_q            <= 1'b0;
      error_q           <= 1'b0;
      lost_q            <= 1'b0;
      report_addr_q     <= '0;
      report_data_q     <= '0;
    end else begin
      if (select && capture) begin
        busy_at_capture_q <= busy;
      end

      if (start) begin
        staged_q      <= 1'b1;
        tag_q         <= tag_q + 1'b1;
        stage_q.tag   <= tag_q + 1'b1;
        stage_q.write <= shift_q[BIT_WRITE];
        stage_q.addr  <= shift_q[DATA_LSB-1:ADDR_LSB];
        stage_q.wdata <= shift_q[DR_W-1:DATA_LSB];
        done_q        <= 1'b0;
        error_q       <= 1'b0;
        lost_q        <= 1'b0;
        report_addr_q <= shift_q[DATA_LSB-1:ADDR_LSB];
        report_data_q <= '0;
      end else if (req_src_accept) begin
        staged_q      <= 1'b0;
        outstanding_q <= 1'b1;
      end else if (cut_off) begin
        outstanding_q <= 1'b0;
        answered_q    <= 1'b0;
        done_q        <= 1'b1;
        error_q       <= 1'b1;
        lost_q        <= 1'b1;
      end else if (answered_q) begin
        confirm_q <= confirm_q + 1'b1;
        if (confirm_q == CONFIRM_LAST) begin
          outstanding_q <= 1'b0;
          answered_q    <= 1'b0;
          done_q        <= 1'b1;
          error_q       <= answer_error_q;
          report_data_q <= answer_rdata_q;
        end
      end else if (resp_match) begin
        answered_q     <= 1'b1;
        confirm_q      <= '0;
        answer_error_q <= resp_dst_data.error;
        answer_rdata_q <= resp_dst_data.rdata;
      end else if (staged_q && clk_reset_new) begin
        staged_q <= 1'b0;
        done_q   <= 1'b1;
        error_q  <= 1'b1;
        lost_q   <= 1'b1;
      end
    end
  end

  // CROSSINGS
  tj_handshake #(
      .DATA_W         (REQ_W),
      .SRC_ASYNC_RESET(1'b1),
      .DST_ASYNC_RESET(1'b0)
  ) u_request (
      .src_clk       (tck),
      .src_rst_n     (trst_n),
      .src_valid_i   (staged_q),
      .src_ready_o   (req_src_ready),
      .src_data_i    (stage_q),
      .src_done_o    (req_src_done),
      .src_drop_o    (req_src_drop),
      .src_peer_rst_o(req_src_peer_rst),
      .dst_clk       (clk),
      .dst_rst_n     (rst_n),
      .dst_valid_o   (req_dst_valid),
      .dst_ready_i   (req_dst_ready),
      .dst_data_o    (req_dst_data),
      .dst_peer_rst_o(req_dst_peer_rst)
  );

  assign req_src_accept = staged_q && req_src_ready;

  tj_handshake #(
      .DATA_W         (ANSWER_W),
      .SRC_ASYNC_RESET(1'b0),
      .DST_ASYNC_RESET(1'b1)
  ) u_response (
      .src_clk       (clk),
      .src_rst_n     (rst_n),
      .src_valid_i   (resp_src_valid),
      .src_ready_o   (resp_src_ready),
      .src_data_i    (answer_q),
      .src_done_o    (resp_src_done),
      .src_drop_o    (resp_src_drop),
      .src_peer_rst_o(resp_src_peer_rst),
      .dst_clk       (tck),
      .dst_rst_n     (trst_n),
      .dst_valid_o   (resp_dst_valid),
      .dst_ready_i   (1'b1),
      .dst_data_o    (resp_dst_data),
      .dst_peer_rst_o(resp_dst_peer_rst)
  );

  assign unused_status = ^{req_src_done, req_src_peer_rst, req_dst_peer_rst, resp_src_done, resp_src_drop,
                           resp_dst_peer_rst};

  // CLK SIDE
  // The request word stays in the crossing until the answer has left, so its
  // fields drive the register port directly.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      acc_state_q <= ACC_IDLE;
      answer_q    <= '0;
    end else begin
      unique case (acc_state_q)
        ACC_IDLE: if (req_dst_valid) acc_state_q <= ACC_BUSY;
        ACC_BUSY: begin
          if (regacc.ack) begin
            acc_state_q    <= ACC_ANSWER;
            answer_q.tag   <= req_dst_data.tag;
            answer_q.error <= regacc.error;
            answer_q.rdata <= req_dst_data.write || regacc.error ? '0 : regacc.rdata;
          end
        end
        // With the tck side in reset the answer is dropped rather than held.
        ACC_ANSWER: if (resp_src_ready || resp_src_peer_rst) acc_state_q <= ACC_RELEASE;
        ACC_RELEASE: acc_state_q <= ACC_IDLE;
        default: acc_state_q <= ACC_IDLE;
      endcase
    end
  end

  assign resp_src_valid = acc_state_q == ACC_ANSWER;
  assign req_dst_ready  = acc_state_q == ACC_RELEASE;

  assign regacc.req     = acc_state_q == ACC_BUSY;
  assign regacc.write   = req_dst_data.write;
  assign regacc.addr    = req_dst_data.addr;
  assign regacc.wdata   = req_dst_data.wdata;

endmodule
