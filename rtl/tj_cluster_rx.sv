// Downstream half of a cluster's link: input flops and message assembly.
module tj_cluster_rx
  import tj_pkg::*;
#(
    localparam int PAYLOAD_W = LINK_HEAD_W + LINK_BODY_W  // longest downstream message, two beats
) (
    input  logic                        clk,
    input  logic                        rst_n,
    // link pins
    input  logic        [          1:0] dn_valid_i,
    input  logic        [     LINK_W:0] dn_data_i,
    // assembled messages
    output logic                        msg_valid_o,
    output logic        [LINK_OP_W-1:0] msg_op_o,
    output logic        [PAYLOAD_W-1:0] msg_payload_o,
    output logic                        fault_valid_o,
    output link_fault_e                 fault_reason_o,
    output logic        [LINK_OP_W-1:0] fault_op_o,
    // chain stream
    output logic                        shift_o,
    output logic                        shift_data_o
);

  function automatic int unsigned beats_of(logic [LINK_OP_W-1:0] op);
    case (op)
      DN_SYNC, DN_SECTIONS, DN_ABORT, DN_CLEAR, DN_MARK, DN_RESULT, DN_CHAIN, DN_RELEASE: return 1;
      DN_ELEM, DN_BG, DN_LAUNCH: return 2;
      default: return 0;
    endcase
  endfunction

  // INPUT FLOPS
  // Only the valid bits are reset. Data is looked at only under its valid.
  logic [1:0] in_valid_q;
  logic [LINK_W:0] in_data_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_valid_q <= '0;
    end else begin
      in_valid_q <= dn_valid_i;
    end
  end

  always_ff @(posedge clk) begin
    in_data_q <= dn_data_i;
  end

  assign shift_o = in_valid_q[1];
  assign shift_data_o = in_data_q[LINK_W];

  // BEAT DECODE
  link_beat_t beat;
  logic beat_valid;
  logic [LINK_OP_W-1:0] beat_op;
  int unsigned beat_count;

  assign beat = link_beat_t'(in_data_q[LINK_W-1:0]);
  assign beat_valid = in_valid_q[0];
  assign beat_op = beat.data[LINK_DATA_W-1-:LINK_OP_W];
  assign beat_count = beats_of(beat_op);

  // ASSEMBLY
  // A message in progress is cut off by a new first beat or by a cycle with
  // no beat, because the beats of one message are always consecutive.
  logic open_q;
  logic [LINK_OP_W-1:0] open_op_q;
  logic [LINK_HEAD_W-1:0] head_q;
  logic msg_valid_q;
  logic [LINK_OP_W-1:0] msg_op_q;
  logic [PAYLOAD_W-1:0] msg_payload_q;
  logic fault_valid_q;
  link_fault_e fault_reason_q;
  logic [LINK_OP_W-1:0] fault_op_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_q <= 1'b0;
      open_op_q <= '0;
      msg_valid_q <= 1'b0;
      fault_valid_q <= 1'b0;
      fault_reason_q <= FAULT_OPCODE;
      fault_op_q <= '0;
    end else begin
      msg_valid_q   <= 1'b0;
      fault_valid_q <= 1'b0;

      if (open_q && !(beat_valid && !beat.first)) begin
        fault_valid_q  <= 1'b1;
        fault_reason_q <= FAULT_SHORT;
        fault_op_q     <= open_op_q;
      end

      if (beat_valid && beat.first) begin
        open_q <= beat_count > 1;
        open_op_q <= beat_op;
        if (beat_count == 0) begin
          if (!open_q) begin
            fault_valid_q  <= 1'b1;
            fault_reason_q <= FAULT_OPCODE;
            fault_op_q     <= beat_op;
          end
        end else if (beat_count == 1) begin
          msg_valid_q <= 1'b1;
          msg_op_q <= beat_op;
        end
      end else if (beat_valid) begin
        open_q <= 1'b0;
        if (open_q) begin
          msg_valid_q <= 1'b1;
          msg_op_q <= open_op_q;
        end else begin
          fault_valid_q  <= 1'b1;
          fault_reason_q <= FAULT_ORPHAN;
          fault_op_q     <= '0;
        end
      end else begin
        open_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (beat_valid && beat.first) begin
      head_q <= beat.data[LINK_HEAD_W-1:0];
    end
    if (beat_valid && beat.first) begin
      msg_payload_q <= PAYLOAD_W'(beat.data[LINK_HEAD_W-1:0]);
    end else if (beat_valid) begin
      msg_payload_q <= {beat.data, head_q};
    end
  end

  assign msg_valid_o = msg_valid_q;
  assign msg_op_o = msg_op_q;
  assign msg_payload_o = msg_payload_q;
  assign fault_valid_o = fault_valid_q;
  assign fault_reason_o = fault_reason_q;
  assign fault_op_o = fault_op_q;

endmodule
