// Bound assertions of the fuse controller: pin timing, refusal order and chain ownership.
module tj_fuse_chk
  import tj_pkg::*;
  import tj_fuse_pkg::*;
#(
    parameter int N_CLUSTERS = 2
) (
    input logic                                           clk,
    input logic                                           rst_n,
    input logic                                           fuse_rd_o,
    input logic                                           fuse_pgm_o,
    input logic        [           11:0]                  fuse_paddr_o,
    input logic        [    PULSE_W-1:0]                  pulse_width,
    input logic                                           busy_o,
    input logic                                           chain_open_i,
    input logic                                           armed,
    input logic                                           chain_marker_ok,
    input logic                                           chain_link_lost,
    input logic        [REC_TOTAL_W-1:0]                  records,
    input logic        [FUSE_ADDR_W-1:0]                  next_free,
    input logic        [ N_CLUSTERS-1:0]                  port_cmd_req,
    input link_chain_e                                    port_cmd,
    input logic        [ N_CLUSTERS-1:0][CHAIN_LEN_W-1:0] port_cmd_length,
    input logic        [ N_CLUSTERS-1:0]                  port_shift,
    input logic        [ N_CLUSTERS-1:0]                  port_shift_data,
    input logic        [ N_CLUSTERS-1:0]                  cmd_busy,
    input logic        [ N_CLUSTERS-1:0]                  cmd_ack,
    input logic        [ N_CLUSTERS-1:0]                  ready,
    input logic                                           finished,
    input logic                                           pass_error,
    input logic                                           commit_lost,
    input logic                                           acc_req,
    input logic                                           acc_ack,
    input logic                                           acc_error,
    input logic                                           boot_req,
    input logic                                           boot_busy,
    input logic                                           boot_ack,
    input logic                                           err_valid_o,
    input error_e                                         err_code_o
);

  localparam int SINCE_W = 4;
  localparam int SUM_W = 18;

  // READ SPACING
  logic [SINCE_W-1:0] since_read_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_read_q <= '1;
    end else if (fuse_rd_o) begin
      since_read_q <= '0;
    end else if (since_read_q != '1) begin
      since_read_q <= since_read_q + 1'b1;
    end
  end

  a_one_read_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) fuse_rd_o |-> since_read_q >= SINCE_W'(FUSE_READ_LATENCY - 1))
  else $error("tj_fuse_chk: fuse read strobe while the previous read is outstanding");

  a_no_read_in_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) fuse_pgm_o |-> !fuse_rd_o &&
                   since_read_q >= SINCE_W'(FUSE_READ_LATENCY - 1))
  else $error("tj_fuse_chk: program pulse during a fuse read");

  // PULSE
  logic [PULSE_W:0] pulse_len_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pulse_len_q <= '0;
    end else if (fuse_pgm_o) begin
      pulse_len_q <= pulse_len_q + 1'b1;
    end else begin
      pulse_len_q <= '0;
    end
  end

  a_pulse_width :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(fuse_pgm_o) |-> pulse_len_q == (PULSE_W + 1)'(pulse_width))
  else $error("tj_fuse_chk: pulse of %0d cycles, FUSE_PULSE is %0d", pulse_len_q, pulse_width);

  a_pulse_not_longer :
  assert property (@(posedge clk) disable iff (!rst_n) fuse_pgm_o |-> pulse_len_q < (PULSE_W + 1)'(pulse_width))
  else $error("tj_fuse_chk: pulse outlasts FUSE_PULSE");

  a_paddr_stable :
  assert property (@(posedge clk) disable iff (!rst_n) fuse_pgm_o && $past(fuse_pgm_o) |-> $stable(fuse_paddr_o))
  else $error("tj_fuse_chk: fuse_paddr moved during a pulse");

  a_width_locked :
  assert property (@(posedge clk) disable iff (!rst_n) busy_o && $past(busy_o) |-> $stable(pulse_width))
  else $error("tj_fuse_chk: FUSE_PULSE changed during a pass");

  // REFUSAL BEFORE ANY BIT
  logic [SUM_W-1:0] pass_end;

  assign pass_end = SUM_W'(next_free) + SUM_W'(PASS_FIXED_W) + SUM_W'(records) * SUM_W'(RECORD_W);

  a_pulse_only_armed :
  assert property (@(posedge clk) disable iff (!rst_n) fuse_pgm_o |-> armed && busy_o)
  else $error("tj_fuse_chk: program pulse outside an armed pass");

  a_armed_after_checks :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      armed
  ) |-> chain_marker_ok && !chain_link_lost && records != '0 && pass_end <= SUM_W'(FUSE_BITS))
  else $error("tj_fuse_chk: pass armed without its marker, link or room");

  // CHAIN OWNERSHIP
  a_chain_idle_unowned :
  assert property (@(posedge clk) disable iff (!rst_n) !busy_o |-> port_cmd_req == '0 && port_cmd == LCH_OPEN_ALL &&
                   port_cmd_length == '0 && port_shift == '0 && port_shift_data == '0)
  else $error("tj_fuse_chk: chain port driven while the pass does not own it");

  a_no_open_load_in_pass :
  assert property (@(posedge clk) disable iff (!rst_n) busy_o |-> !chain_open_i)
  else $error("tj_fuse_chk: a chain load over APB or REGACC is open during a pass");

  a_cmd_when_free :
  assert property (@(posedge clk) disable iff (!rst_n) (port_cmd_req & cmd_busy) == '0)
  else $error("tj_fuse_chk: chain command while the previous one is unanswered");

  // COMMIT WINDOW
  // Kept apart from the controller's own flag: the window opens with the first
  // LCH_OPEN_NEW that leaves and closes once every LCH_COMMIT is answered.
  logic                  window_q;
  logic                  committing_q;
  logic [N_CLUSTERS-1:0] commit_wait_q;
  logic                  down_q;
  logic                  in_window;

  assign in_window = busy_o && (window_q || (port_cmd_req != '0 && port_cmd == LCH_OPEN_NEW)) &&
      !(committing_q && commit_wait_q == '0);

  always_ff @(posedge clk) begin
    if (!rst_n || !busy_o) begin
      window_q      <= 1'b0;
      committing_q  <= 1'b0;
      commit_wait_q <= '0;
      down_q        <= 1'b0;
    end else begin
      if (in_window) begin
        window_q <= 1'b1;
      end
      if (in_window && ready != '1) begin
        down_q <= 1'b1;
      end
      if (port_cmd_req != '0 && port_cmd == LCH_COMMIT) begin
        committing_q <= 1'b1;
      end
      commit_wait_q <= (commit_wait_q & ~cmd_ack) | (port_cmd == LCH_COMMIT ? port_cmd_req : '0);
    end
  end

  a_no_success_after_link_down :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(busy_o) && down_q |-> finished && commit_lost &&
                   (pass_error || !committing_q))
  else $error("tj_fuse_chk: pass ended in plain success after a link was not ready in its commit window");

  // REGISTER ACCESS
  a_acc_ack_with_req :
  assert property (@(posedge clk) disable iff (!rst_n) acc_ack |-> acc_req)
  else $error("tj_fuse_chk: register ack without a request");

  a_acc_ack_single :
  assert property (@(posedge clk) disable iff (!rst_n) acc_ack |=> !acc_ack)
  else $error("tj_fuse_chk: register ack longer than one cycle");

  a_acc_error_with_ack :
  assert property (@(posedge clk) disable iff (!rst_n) acc_error |-> acc_ack)
  else $error("tj_fuse_chk: register error without ack");

  a_err_code_named :
  assert property (@(posedge clk) disable iff (!rst_n) err_valid_o |-> err_code_o != ERR_NONE)
  else $error("tj_fuse_chk: error event without a code");

  // LOADER READS
  logic boot_in_flight_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      boot_in_flight_q <= 1'b0;
    end else if (boot_req && !boot_busy) begin
      boot_in_flight_q <= 1'b1;
    end else if (boot_ack) begin
      boot_in_flight_q <= 1'b0;
    end
  end

  a_boot_req_when_free :
  assert property (@(posedge clk) disable iff (!rst_n) boot_req |-> !boot_busy)
  else $error("tj_fuse_chk: loader read requested while the port is busy");

  a_boot_ack_answers :
  assert property (@(posedge clk) disable iff (!rst_n) boot_ack |-> boot_in_flight_q)
  else $error("tj_fuse_chk: loader ack without a read");

  a_boot_waits_for_pass :
  assert property (@(posedge clk) disable iff (!rst_n) busy_o |-> boot_busy)
  else $error("tj_fuse_chk: loader read port free during a pass");

endmodule

bind tj_fuse tj_fuse_chk #(
    .N_CLUSTERS(N_CLUSTERS)
) u_fuse_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .fuse_rd_o      (fuse_rd_o),
    .fuse_pgm_o     (fuse_pgm_o),
    .fuse_paddr_o   (fuse_paddr_o),
    .pulse_width    (pulse_width),
    .busy_o         (busy_o),
    .chain_open_i   (chain_open_i != '0),
    .armed          (armed),
    .chain_marker_ok(chain_marker_ok),
    .chain_link_lost(chain_link_lost),
    .records        (records),
    .next_free      (next_free),
    .port_cmd_req   (port_cmd_req),
    .port_cmd       (port_cmd),
    .port_cmd_length(port_cmd_length),
    .port_shift     (port_shift),
    .port_shift_data(port_shift_data),
    .cmd_busy       (cmd_busy),
    .cmd_ack        (cmd_ack),
    .ready          (ready),
    .finished       (finished),
    .pass_error     (pass_error),
    .commit_lost    (commit_lost),
    .acc_req        (regs.req),
    .acc_ack        (regs.ack),
    .acc_error      (regs.error),
    .boot_req       (boot_rd.req),
    .boot_busy      (boot_rd.busy),
    .boot_ack       (boot_rd.ack),
    .err_valid_o    (err_valid_o),
    .err_code_o     (err_code_o)
);
