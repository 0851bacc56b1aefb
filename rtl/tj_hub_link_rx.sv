// Upstream half of a hub link port: input flops, beat assembly and opcode check.
module tj_hub_link_rx
  import tj_pkg::*;
  import tj_hub_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    // link pins
    input  logic   [LINK_VALID_W-1:0] up_valid_i,
    input  logic   [  LINK_PIN_W-1:0] up_data_i,
    // whole messages
    output logic                      msg_valid_o,    // one cycle
    output up_op_e                    msg_op_o,
    output logic   [UP_PAYLOAD_W-1:0] msg_payload_o,
    output logic                      fault_o,        // one cycle, a beat or message was dropped
    // chain stream
    output logic                      out_valid_o,
    output logic                      out_data_o
);

  localparam int COUNT_W = $clog2(UP_DIAG_BEATS);

  // INPUT FLOPS
  logic       beat_valid_q;
  link_beat_t beat_q;
  logic       out_valid_q;
  logic       out_data_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_valid_q <= 1'b0;
      beat_q       <= '0;
      out_valid_q  <= 1'b0;
      out_data_q   <= 1'b0;
    end else begin
      beat_valid_q <= up_valid_i[LINK_VALID_BEAT];
      beat_q       <= up_data_i[LINK_W-1:0];
      out_valid_q  <= up_valid_i[LINK_VALID_SHIFT];
      out_data_q   <= up_data_i[LINK_CHAIN_BIT];
    end
  end

  // OPCODE CHECK
  up_op_e head_op;
  logic   head_known;
  logic   head_long;

  assign head_op = up_op_e'(beat_q.data[LINK_DATA_W-1-:LINK_OP_W]);

  always_comb begin
    head_known = 1'b1;
    head_long  = 1'b0;
    unique case (head_op)
      UP_HELLO, UP_READY, UP_DONE, UP_RESULT, UP_CHAIN, UP_FAULT: head_known = 1'b1;
      UP_DIAG: head_long = 1'b1;
      default: head_known = 1'b0;
    endcase
  end

  // ASSEMBLY
  // A message's beats come in consecutive cycles, so an idle cycle or a new
  // first beat while beats are missing means the message was cut off.
  logic                      open_q;
  logic   [     COUNT_W-1:0] beat_index_q;
  up_op_e                    op_q;
  logic   [UP_PAYLOAD_W-1:0] payload_q;
  logic                      msg_valid_q;
  logic                      fault_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_q       <= 1'b0;
      beat_index_q <= '0;
      op_q         <= UP_HELLO;
      payload_q    <= '0;
      msg_valid_q  <= 1'b0;
      fault_q      <= 1'b0;
    end else begin
      msg_valid_q <= 1'b0;
      fault_q     <= 1'b0;

      if (beat_valid_q && beat_q.first) begin
        if (open_q) begin
          fault_q <= 1'b1;
        end
        open_q       <= 1'b0;
        beat_index_q <= COUNT_W'(1);
        op_q         <= head_op;
        payload_q    <= UP_PAYLOAD_W'(beat_q.data[LINK_HEAD_W-1:0]);
        if (!head_known) begin
          fault_q <= 1'b1;
        end else if (head_long) begin
          open_q <= 1'b1;
        end else begin
          msg_valid_q <= 1'b1;
        end
      end else if (beat_valid_q) begin
        if (open_q) begin
          for (int k = 1; k < UP_DIAG_BEATS; k++) begin
            if (beat_index_q == COUNT_W'(k)) begin
              payload_q[LINK_HEAD_W+(k-1)*LINK_BODY_W+:LINK_BODY_W] <= beat_q.data;
            end
          end
          beat_index_q <= beat_index_q + COUNT_W'(1);
          if (beat_index_q == COUNT_W'(UP_DIAG_BEATS - 1)) begin
            open_q      <= 1'b0;
            msg_valid_q <= 1'b1;
          end
        end else begin
          fault_q <= 1'b1;
        end
      end else if (open_q) begin
        open_q  <= 1'b0;
        fault_q <= 1'b1;
      end
    end
  end

  // OUTPUTS
  assign msg_valid_o   = msg_valid_q;
  assign msg_op_o      = op_q;
  assign msg_payload_o = payload_q;
  assign fault_o       = fault_q;
  assign out_valid_o   = out_valid_q;
  assign out_data_o    = out_data_q;

endmodule
