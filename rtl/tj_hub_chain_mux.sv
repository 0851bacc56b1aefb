// Chain port owner of one cluster: the loader while it boots, the fuse controller while it programs, else APB.
module tj_hub_chain_mux (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   boot_sel_i,
    input logic                   fuse_sel_i,
          tj_chain_port_if.link   boot,
          tj_chain_port_if.link   fuse,
          tj_chain_port_if.link   engine,
          tj_chain_port_if.master link,
    input logic                   link_accept_i  // the link port takes a command this cycle
);

  logic engine_sel;
  logic owner_req;  // the owner's command, before the link state is seen

  assign engine_sel = !boot_sel_i && !fuse_sel_i;

  // OWNER TO LINK
  always_comb begin
    owner_req        = 1'b0;
    link.cmd         = engine.cmd;
    link.cmd_length  = engine.cmd_length;
    link.release_req = boot.release_req || fuse.release_req || engine.release_req;
    link.shift       = 1'b0;
    link.shift_data  = 1'b0;
    if (boot_sel_i) begin
      owner_req       = boot.cmd_req;
      link.cmd        = boot.cmd;
      link.cmd_length = boot.cmd_length;
      link.shift      = boot.shift;
      link.shift_data = boot.shift_data;
    end else if (fuse_sel_i) begin
      owner_req       = fuse.cmd_req;
      link.cmd        = fuse.cmd;
      link.cmd_length = fuse.cmd_length;
      link.shift      = fuse.shift;
      link.shift_data = fuse.shift_data;
    end else begin
      owner_req       = engine.cmd_req;
      link.shift      = engine.shift;
      link.shift_data = engine.shift_data;
    end
  end

  assign link.cmd_req = owner_req && link_accept_i;

  // REFUSAL
  // A command in a cycle the port does not accept (link not ready, or the
  // port acting on an UP_HELLO or a time-out) never reaches the port. It is
  // answered as refused here, busy for one cycle and acknowledged in the
  // next, which is when the port would have refused it.
  logic refuse_wait_q;
  logic refuse_ack_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      refuse_wait_q <= 1'b0;
      refuse_ack_q  <= 1'b0;
    end else begin
      refuse_wait_q <= owner_req && !link_accept_i;
      refuse_ack_q  <= refuse_wait_q;
    end
  end

  // LINK TO OWNER
  // A port that does not own the chain sees a busy command slot and nothing else.
  logic cmd_busy;
  logic cmd_ack;
  logic cmd_refused;
  logic cmd_marker_ok;

  assign cmd_busy             = link.cmd_busy || refuse_wait_q;
  assign cmd_ack              = link.cmd_ack || refuse_ack_q;
  assign cmd_refused          = link.cmd_refused || refuse_ack_q;
  assign cmd_marker_ok        = link.cmd_marker_ok && !refuse_ack_q;

  // The loader also takes the cycle in which the port acts on an UP_HELLO or
  // time-out as a lost link, because a release it requests then is dropped.
  assign boot.ready           = link.ready && link_accept_i;
  assign boot.cmd_busy        = cmd_busy || !boot_sel_i;
  assign boot.cmd_ack         = cmd_ack && boot_sel_i;
  assign boot.cmd_refused     = cmd_refused;
  assign boot.cmd_marker_ok   = cmd_marker_ok;
  assign boot.out_valid       = link.out_valid && boot_sel_i;
  assign boot.out_data        = link.out_data;
  assign boot.release_sent    = link.release_sent;

  assign fuse.ready           = link.ready;
  assign fuse.cmd_busy        = cmd_busy || !fuse_sel_i || boot_sel_i;
  assign fuse.cmd_ack         = cmd_ack && fuse_sel_i && !boot_sel_i;
  assign fuse.cmd_refused     = cmd_refused;
  assign fuse.cmd_marker_ok   = cmd_marker_ok;
  assign fuse.out_valid       = link.out_valid && fuse_sel_i && !boot_sel_i;
  assign fuse.out_data        = link.out_data;
  assign fuse.release_sent    = link.release_sent;

  assign engine.ready         = link.ready;
  assign engine.cmd_busy      = cmd_busy || !engine_sel;
  assign engine.cmd_ack       = cmd_ack && engine_sel;
  assign engine.cmd_refused   = cmd_refused;
  assign engine.cmd_marker_ok = cmd_marker_ok;
  assign engine.out_valid     = link.out_valid && engine_sel;
  assign engine.out_data      = link.out_data;
  assign engine.release_sent  = link.release_sent;

endmodule
