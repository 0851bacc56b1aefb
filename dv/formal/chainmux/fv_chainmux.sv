// Formal harness of one cluster's chain port owner mux with a link port model.
module fv_chainmux
  import tj_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic boot_sel,
    input logic fuse_sel,
    // owners: boot, fuse, engine
    input logic [2:0] cmd_req,
    input link_chain_e [2:0] cmd,
    input logic [2:0][CHAIN_LEN_W-1:0] cmd_length,
    input logic [2:0] release_req,
    input logic [2:0] shift,
    input logic [2:0] shift_data,
    // link port
    input logic link_ack,
    input logic link_refused,
    input logic link_marker_ok,
    input logic link_out_valid,
    input logic link_out_data,
    input logic link_ready,
    input logic link_release_sent,
    input logic link_accept,
    output logic pending  // a command waits, at the port or held back
);

  localparam int BOOT = 0;
  localparam int FUSE = 1;
  localparam int ENGINE = 2;

  tj_chain_port_if port[3] ();
  tj_chain_port_if link ();

  tj_hub_chain_mux u_mux (
      .clk          (clk),
      .rst_n        (rst_n),
      .boot_sel_i   (boot_sel),
      .fuse_sel_i   (fuse_sel),
      .boot         (port[BOOT]),
      .fuse         (port[FUSE]),
      .engine       (port[ENGINE]),
      .link         (link),
      .link_accept_i(link_accept)
  );

  logic [2:0] busy;
  logic [2:0] ack;
  logic [2:0] refused;
  logic [2:0] marker_ok;
  logic [2:0] out_valid;
  logic [2:0] release_sent;
  logic [2:0] ready;
  logic [2:0] owner;

  for (genvar p = 0; p < 3; p++) begin : g_port
    assign port[p].cmd_req = cmd_req[p];
    assign port[p].cmd = cmd[p];
    assign port[p].cmd_length = cmd_length[p];
    assign port[p].release_req = release_req[p];
    assign port[p].shift = shift[p];
    assign port[p].shift_data = shift_data[p];
    assign busy[p] = port[p].cmd_busy;
    assign ack[p] = port[p].cmd_ack;
    assign refused[p] = port[p].cmd_refused;
    assign marker_ok[p] = port[p].cmd_marker_ok;
    assign out_valid[p] = port[p].out_valid;
    assign release_sent[p] = port[p].release_sent;
    assign ready[p] = port[p].ready;
  end

  // LINK PORT MODEL
  // One command waits for its answer at a time, and the answer can come at
  // any later cycle.
  logic waiting_q;

  assign link.cmd_busy = waiting_q;
  assign link.cmd_ack = link_ack;
  assign link.cmd_refused = link_refused;
  assign link.cmd_marker_ok = link_marker_ok;
  assign link.out_valid = link_out_valid;
  assign link.out_data = link_out_data;
  assign link.ready = link_ready;
  assign link.release_sent = link_release_sent;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waiting_q <= 1'b0;
    end else if (link.cmd_req) begin
      waiting_q <= 1'b1;
    end else if (link_ack) begin
      waiting_q <= 1'b0;
    end
  end

  // OWNERSHIP
  // The loader comes first, then the fuse controller, then APB.
  assign owner = boot_sel ? 3'b001 : fuse_sel ? 3'b010 : 3'b100;

  // HELD-BACK COMMANDS
  // An owner's command for a link that is not ready is answered as refused
  // two cycles later without reaching the link port.
  logic [1:0] held_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_q <= '0;
    end else begin
      held_q <= {held_q[0], (cmd_req & owner) != '0 && !link_accept};
    end
  end

  assign pending = waiting_q || held_q != '0;

  // Commands issued and answered per owner
  logic [2:0] issued_q;
  logic [2:0] owner_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issued_q <= '0;
      owner_q  <= '0;
    end else begin
      owner_q <= owner;
      for (int p = 0; p < 3; p++) begin
        if (cmd_req[p] && !busy[p]) begin
          issued_q[p] <= 1'b1;
        end else if (ack[p]) begin
          issued_q[p] <= 1'b0;
        end
      end
    end
  end

`ifdef FORMAL
  logic init_q = 1'b1;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  // ENVIRONMENT
  // An owner requests only while its slot is free, the link answers only a
  // waiting command, and ownership moves only while no command waits or is
  // held back.
  always_comb begin
    if (init_q) begin
      assume (!rst_n);
    end
    for (int p = 0; p < 3; p++) begin
      assume (!cmd_req[p] || !busy[p]);
    end
    assume (!link_ack || waiting_q);
    assume (!link_accept || link_ready);
    if (!init_q && pending) begin
      assume (owner == owner_q);
    end
  end

  // PROPERTIES
  always_comb begin
    if (!init_q) begin
      a_one_answer : assert ((ack & (ack - 3'd1)) == '0 && (out_valid & (out_valid - 3'd1)) == '0);
      a_only_owner :
      assert (((busy | owner) == 3'b111) && (ack & ~owner) == '0 && (out_valid & ~owner) == '0);
      a_owner_request :
      assert (link.cmd_req == (|(cmd_req & owner) && link_accept) &&
                                link.shift == |(shift & owner));
      a_owner_data : assert (!link.shift || link.shift_data == |(shift_data & owner));
      a_ready_only : assert (!link.cmd_req || link_ready);
      // Release requests of every owner reach the port, and its answer every owner.
      a_release :
      assert (link.release_req == |release_req && release_sent == {3{link_release_sent}});
      // The loader sees a link the port does not accept on as lost.
      a_boot_ready : assert (ready == {link_ready, link_ready, link_ready && link_accept});
    end
    if (rst_n && !init_q) begin
      a_answer_kept :
      assert (ack == (owner & {3{link_ack || held_q[1]}}) &&
                              out_valid == (owner & {3{link_out_valid}}));
      a_held_refused :
      assert (!held_q[1] || (refused & owner) == owner && (marker_ok & owner) == '0);
      a_held_busy : assert (!held_q[0] || busy == 3'b111);
      a_issuer_answered : assert (!(link_ack || held_q[1]) || (issued_q & owner) != '0);
      a_single_issuer : assert ((issued_q & (issued_q - 3'd1)) == '0);
      h_issuer : assert (issued_q == (pending ? owner : 3'b000));
      h_one_pending : assert (!(waiting_q && held_q != '0) && held_q != 2'b11);
    end
  end
`else
  // SIMULATION FORMS
  // The environment rules become checks on the stimulus.
  for (genvar p = 0; p < 3; p++) begin : g_request_check
    s_request_free :
    assert property (@(posedge clk) disable iff (!rst_n) cmd_req[p] |-> !busy[p]);
  end
  s_accept_ready :
  assert property (@(posedge clk) link_accept |-> link_ready);
  s_answer_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) link_ack |-> waiting_q);
  s_owner_held :
  assert property (@(posedge clk) disable iff (!rst_n) pending |-> owner == owner_q);

  s_one_answer :
  assert property (@(posedge clk) $onehot0(ack) && $onehot0(out_valid));
  s_only_owner :
  assert property (@(posedge clk) (busy | owner) == 3'b111 && (ack & ~owner) == '0 && (out_valid & ~owner) == '0);
  s_owner_request :
  assert property (@(posedge clk) link.cmd_req == (|(cmd_req & owner) && link_accept) && link.shift == |(shift & owner));
  s_owner_data :
  assert property (@(posedge clk) link.shift |-> link.shift_data == |(shift_data & owner));
  s_ready_only :
  assert property (@(posedge clk) link.cmd_req |-> link_ready);
  s_answer_kept :
  assert property (@(posedge clk) disable iff (!rst_n) ack == (owner & {3{link_ack || held_q[1]}}) &&
      out_valid == (owner & {3{link_out_valid}}));
  s_held_refused :
  assert property (@(posedge clk) disable iff (!rst_n) held_q[1] |-> (refused & owner) == owner &&
      (marker_ok & owner) == '0);
  s_held_busy :
  assert property (@(posedge clk) disable iff (!rst_n) held_q[0] |-> busy == 3'b111);
  s_issuer_answered :
  assert property (@(posedge clk) disable iff (!rst_n) link_ack || held_q[1] |-> (issued_q & owner) != '0);
  s_single_issuer :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(issued_q));
  s_release :
  assert property (@(posedge clk) link.release_req == |release_req && release_sent == {3{link_release_sent}});
  s_boot_ready :
  assert property (@(posedge clk) ready == {link_ready, link_ready, link_ready && link_accept});
`endif

endmodule
