module tb_link_responder #(
    parameter int INDEX = 0
) (
    input  logic        clk,
    input  logic        rst_n,
    input  logic [ 1:0] dn_valid,
    input  logic [40:0] dn_data,
    output logic [ 1:0] up_valid,
    output logic [40:0] up_data
);
  localparam int DN_SYNC = 1;
  localparam int DN_CHAIN = 10;
  localparam int DN_RELEASE = 11;
  localparam int UP_HELLO = 17;
  localparam int UP_READY = 18;
  localparam int UP_CHAIN = 21;
  localparam int LCH_UPDATE = 3;
  localparam int LCH_CLOSE = 4;
  localparam int LCH_COMMIT = 5;
  localparam int LCH_OPEN_PACED = 6;
  localparam int CHAIN_MAX = 2112;
  localparam int MARKER_W = 16;
  localparam logic [15:0] MARKER = 16'hC3A5;
  localparam int ANSWER_DELAY = 6;  // cycles from a chain command to its UP_CHAIN
  localparam int BIT_DELAY = 3;  // cycles from a shift to its upstream bit

  // Results read by the bench
  int          errors;
  int          updates_passed;
  int          updates_failed;
  bit          released;
  int          loaded_length;
  logic        loaded[CHAIN_MAX];  // shadow contents applied by the last passing update

  // LINK STATE
  longint      cycle;
  bit          sync_seen;  // a DN_SYNC arrived since reset
  bit          ready_sent;  // its UP_READY has left
  int          ready_timer;
  logic [ 7:0] epoch;
  int          hello_timer;

  // CHAIN STATE
  logic        chain[CHAIN_MAX];
  logic        out_stream[CHAIN_MAX+MARKER_W];
  int          length;
  bit          open;
  bit          capturing;
  bit          paced;
  bit          spacing_ok;
  int          shifts;
  longint      last_shift;
  int          answer_timer;  // a chain command is being carried out while above zero
  logic [ 4:0] answer;  // marker_ok, refused, cmd
  logic [BIT_DELAY-1:0] bit_valid;
  logic [BIT_DELAY-1:0] bit_data;

  function automatic logic [39:0] beat(input int op, input logic [33:0] payload);
    return {1'b1, op[4:0], payload};
  endfunction

  task automatic error(input string text);
    errors++;
    $display("ERROR cluster %0d cycle %0d: %s", INDEX, cycle, text);
  endtask

  // UPDATE CHECK
  function automatic bit stream_ok();
    if (shifts != length + MARKER_W || !spacing_ok) return 0;
    for (int b = 0; b < length && !capturing; b++) if (out_stream[b] !== 1'b0) return 0;
    for (int b = 0; b < MARKER_W; b++) if (out_stream[length+b] !== MARKER[b]) return 0;
    return 1;
  endfunction

  task automatic chain_command(input logic [2:0] cmd, input int new_length);
    answer = {2'b00, cmd};
    answer_timer = ANSWER_DELAY;
    if (cmd <= 3'd2 || cmd == 3'(LCH_OPEN_PACED)) begin
      if (new_length < 1 || new_length > CHAIN_MAX) error($sformatf("OPEN with length %0d", new_length));
      length = new_length;
      for (int b = 0; b < CHAIN_MAX; b++) chain[b] = 1'b0;
      open = 1;
      capturing = cmd <= 3'd1;
      paced = cmd == 3'(LCH_OPEN_PACED);
      spacing_ok = 1;
      shifts = 0;
      answer[4] = 1'b1;  // the model chain always passes its length check
    end else if (cmd == 3'(LCH_UPDATE) || cmd == 3'(LCH_CLOSE)) begin
      if (!open) begin
        answer[3] = 1'b1;
      end else if (cmd == 3'(LCH_UPDATE)) begin
        answer[4] = stream_ok();
        if (answer[4]) begin
          updates_passed++;
          loaded_length = length;
          for (int b = 0; b < length; b++) loaded[b] = chain[b];
        end else begin
          updates_failed++;
          $display("cluster %0d: UPDATE check failed after %0d shifts of %0d", INDEX, shifts, length + MARKER_W);
        end
      end
      open = 0;
    end else if (cmd != 3'(LCH_COMMIT)) begin
      error($sformatf("chain command %0d", cmd));
    end
  endtask

  task automatic shift(input logic data_in);
    logic data_out;
    data_out = length == 0 ? data_in : chain[0];
    for (int b = 0; b + 1 < length; b++) chain[b] = chain[b+1];
    if (length != 0) chain[length-1] = data_in;
    bit_valid[0] = 1'b1;
    bit_data[0]  = data_out;
    if (!open) return;
    if (shifts != 0 && (cycle - last_shift < 2 || (paced && cycle - last_shift != 2))) spacing_ok = 0;
    if (shifts < CHAIN_MAX + MARKER_W) out_stream[shifts] = data_out;
    shifts++;
    last_shift = cycle;
  endtask

  // DOWNSTREAM
  task automatic take_beat();
    int op;
    if (dn_data[39] !== 1'b1) return;
    op = int'(dn_data[38:34]);
    if (op == DN_SYNC) begin
      sync_seen = 1;
      ready_sent = 0;
      ready_timer = 3;
      epoch = dn_data[7:0];
      open = 0;
      answer_timer = 0;
    end else if (!ready_sent) begin
      return;
    end else if (op == DN_CHAIN) begin
      if (answer_timer != 0) error("DN_CHAIN before the last one was answered");
      else chain_command(dn_data[2:0], int'(dn_data[14:3]));
    end else if (op == DN_RELEASE) begin
      released = 1;
    end else if (op < 2 || op > 4) begin
      error($sformatf("downstream opcode %0d during boot", op));
    end
  endtask

  always @(posedge clk) begin
    logic [39:0] up_beat;
    logic        up_beat_valid;
    cycle <= cycle + 1;
    up_beat_valid = 1'b0;
    up_beat = '0;
    bit_valid = {bit_valid[BIT_DELAY-2:0], 1'b0};
    bit_data = {bit_data[BIT_DELAY-2:0], 1'b0};
    if (!rst_n) begin
      sync_seen = 0;
      ready_sent = 0;
      ready_timer = 0;
      hello_timer = 0;
      open = 0;
      answer_timer = 0;
      bit_valid = '0;
      released = 0;
    end else begin
      if ($isunknown(dn_valid)) error($sformatf("dn_valid is %b", dn_valid));
      if (dn_valid[0] === 1'b1) take_beat();
      if (dn_valid[1] === 1'b1 && ready_sent && answer_timer == 0) shift(dn_data[40]);

      // answers, UP_READY first
      if (ready_timer != 0 && --ready_timer == 0) begin
        ready_sent = 1;
        up_beat_valid = 1'b1;
        up_beat = beat(UP_READY, {26'h0, epoch});
      end else if (!sync_seen && hello_timer == 0) begin
        up_beat_valid = 1'b1;
        up_beat = beat(UP_HELLO, '0);
      end else if (answer_timer != 0 && --answer_timer == 0) begin
        up_beat_valid = 1'b1;
        up_beat = beat(UP_CHAIN, {29'h0, answer});
      end
      hello_timer = hello_timer == 15 ? 0 : hello_timer + 1;
    end
    up_valid <= {bit_valid[BIT_DELAY-1], up_beat_valid};
    up_data  <= {bit_data[BIT_DELAY-1], up_beat};
  end

  initial begin
    cycle = 0;
    errors = 0;
    updates_passed = 0;
    updates_failed = 0;
    loaded_length = 0;
    length = 0;
    bit_valid = '0;
    bit_data = '0;
  end
endmodule
