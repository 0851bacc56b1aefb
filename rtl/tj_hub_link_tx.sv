// Downstream half of a hub link port: beat serializer and the output flops.
module tj_hub_link_tx
  import tj_pkg::*;
  import tj_hub_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    // message to send
    input  logic                        send_valid_i,
    input  down_op_e                    send_op_i,
    input  logic     [DN_PAYLOAD_W-1:0] send_payload_i,
    input  logic                        send_two_i,      // message of two beats
    output logic                        send_ready_o,    // a message is taken in this cycle
    // chain stream
    input  logic                        shift_i,
    input  logic                        shift_data_i,
    // link pins
    output logic     [LINK_VALID_W-1:0] dn_valid_o,
    output logic     [  LINK_PIN_W-1:0] dn_data_o
);

  logic                          second_q;  // second beat goes out next
  logic       [ LINK_BODY_W-1:0] body_q;
  logic       [LINK_VALID_W-1:0] valid_q;
  link_beat_t                    beat_q;
  logic                          chain_bit_q;

  assign send_ready_o = !second_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      second_q    <= 1'b0;
      body_q      <= '0;
      valid_q     <= '0;
      beat_q      <= '0;
      chain_bit_q <= 1'b0;
    end else begin
      valid_q[LINK_VALID_SHIFT] <= shift_i;
      chain_bit_q <= shift_i && shift_data_i;

      if (second_q) begin
        second_q <= 1'b0;
        valid_q[LINK_VALID_BEAT] <= 1'b1;
        beat_q <= '{first: 1'b0, data: body_q};
      end else if (send_valid_i) begin
        second_q <= send_two_i;
        body_q <= send_payload_i[LINK_HEAD_W+:LINK_BODY_W];
        valid_q[LINK_VALID_BEAT] <= 1'b1;
        beat_q <= '{first: 1'b1, data: {send_op_i, send_payload_i[LINK_HEAD_W-1:0]}};
      end else begin
        valid_q[LINK_VALID_BEAT] <= 1'b0;
        beat_q <= '0;
      end
    end
  end

  assign dn_valid_o = valid_q;
  assign dn_data_o  = {chain_bit_q, beat_q};

endmodule
