// Assertions on the APB4 port, the second requester and the register locks.
module tj_regs_chk
  import tj_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic                          psel,
    input logic                          penable,
    input logic                          pwrite,
    input logic        [ APB_ADDR_W-1:0] paddr,
    input logic        [ APB_DATA_W-1:0] pwdata,
    input logic        [            3:0] pstrb,
    input logic        [            2:0] pprot,
    input logic                          pready,
    input logic                          pslverr,
    input logic                          acc_req,
    input logic                          acc_ack,
    input logic                          acc_error,
    input logic                          net_req,
    input logic                          net_ack,
    input logic                          busy,
    input logic                          start,
    input logic        [    POWER_W-1:0] budget,
    input logic        [ APB_DATA_W-1:0] policy,
    input section_t    [            2:0] sections,
    input march_elem_t [   ELEMENTS-1:0] elem,
    input background_t [BACKGROUNDS-1:0] bg,
    input type_entry_t [      TYPES-1:0] type_table
);

  // APB4 SEQUENCING
  a_enable_with_select :
  assert property (@(posedge clk) disable iff (!rst_n) penable |-> psel);
  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> psel && penable);
  a_hold_while_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable && !pready |=> psel && penable && $stable(
      pwrite
  ) && $stable(
      paddr
  ) && $stable(
      pwdata
  ) && $stable(
      pstrb
  ) && $stable(
      pprot
  ));
  a_access_ends :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable && pready |=> !penable);
  a_ready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> psel && penable);
  a_error_with_ready :
  assert property (@(posedge clk) pslverr |-> pready);
  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !pready && !acc_ack);

  // SECOND REQUESTER
  a_ack_with_request :
  assert property (@(posedge clk) disable iff (!rst_n) acc_ack |-> acc_req);
  a_ack_single :
  assert property (@(posedge clk) disable iff (!rst_n) acc_ack |=> !acc_ack);
  a_acc_error_with_ack :
  assert property (@(posedge clk) disable iff (!rst_n) acc_error |-> acc_ack);
  a_one_response :
  assert property (@(posedge clk) disable iff (!rst_n) !(pready && acc_ack));

  // NETWORK ENABLE WRITES
  a_net_ack_with_request :
  assert property (@(posedge clk) disable iff (!rst_n) net_ack |-> net_req);
  a_net_one_response :
  assert property (@(posedge clk) disable iff (!rst_n) !(net_ack && (pready || acc_ack)));

  // LOCKS
  a_no_start_busy :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !busy);
  a_locked_config :
  assert property (@(posedge clk) disable iff (!rst_n) busy |=> $stable(
      budget
  ) && $stable(
      policy
  ) && $stable(
      sections
  ) && $stable(
      elem
  ) && $stable(
      bg
  ) && $stable(
      type_table
  ));

endmodule

bind tj_regs tj_regs_chk u_regs_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .psel      (psel),
    .penable   (penable),
    .pwrite    (pwrite),
    .paddr     (paddr),
    .pwdata    (pwdata),
    .pstrb     (pstrb),
    .pprot     (pprot),
    .pready    (pready),
    .pslverr   (pslverr),
    .acc_req   (regacc.req),
    .acc_ack   (regacc.ack),
    .acc_error (regacc.error),
    .net_req   (net.wr_req),
    .net_ack   (net.wr_ack),
    .busy      (busy_any),
    .start     (start_q),
    .budget    (budget_q),
    .policy    (APB_DATA_W'(policy_q)),
    .sections  (prog.section),
    .elem      (prog.elem),
    .bg        (prog.bg),
    .type_table(type_table)
);
