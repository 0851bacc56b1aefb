// IEEE 1149.1 test access port with register access and the cluster segment network.
module tj_tap
  import tj_pkg::*;
#(
    parameter int N_CLUSTERS = 2,
    parameter int N_MEMS     = MAX_MEMS  // memories per cluster
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  tck,
    input  logic                  trst_n,
    input  logic                  tms,
    input  logic                  tdi,
    output logic                  tdo,
    output logic                  tdo_en,
           tj_regacc_if.requester regacc,
           tj_net_if.tap          net
);

  // INSTRUCTIONS
  localparam int IR_W = 4;
  localparam logic [IR_W-1:0] IR_IDCODE = 4'h1;
  localparam logic [IR_W-1:0] IR_REGACC = 4'h8;
  localparam logic [IR_W-1:0] IR_NETWORK = 4'h9;
  localparam logic [IR_W-1:0] IR_BYPASS = 4'hF;
  localparam logic [IR_W-1:0] IR_CAPTURE = 4'b0001;

  // IDCODE: version 1, part 0x544A, manufacturer field zero (no JEDEC code)
  localparam logic [3:0] ID_VERSION = 4'h1;
  localparam logic [15:0] ID_PART = 16'h544A;
  localparam logic [10:0] ID_MANUFACTURER = 11'h000;
  localparam logic [31:0] IDCODE = {ID_VERSION, ID_PART, ID_MANUFACTURER, 1'b1};

  typedef enum logic [3:0] {
    TEST_LOGIC_RESET = 4'h0,
    RUN_TEST_IDLE    = 4'h1,
    SELECT_DR        = 4'h2,
    CAPTURE_DR       = 4'h3,
    SHIFT_DR         = 4'h4,
    EXIT1_DR         = 4'h5,
    PAUSE_DR         = 4'h6,
    EXIT2_DR         = 4'h7,
    UPDATE_DR        = 4'h8,
    SELECT_IR        = 4'h9,
    CAPTURE_IR       = 4'hA,
    SHIFT_IR         = 4'hB,
    EXIT1_IR         = 4'hC,
    PAUSE_IR         = 4'hD,
    EXIT2_IR         = 4'hE,
    UPDATE_IR        = 4'hF
  } tap_state_e;

  tap_state_e            state_q;
  tap_state_e            state_d;
  logic       [IR_W-1:0] ir_q;
  logic       [IR_W-1:0] ir_shift_q;
  logic                  bypass_q;
  logic       [    31:0] idcode_shift_q;
  logic                  tdo_q;
  logic                  tdo_en_q;

  logic                  tap_reset;
  logic                  capture_dr;
  logic                  shift_dr;
  logic                  update_dr;
  logic                  select_regacc;
  logic                  select_net;
  logic                  regacc_tdo;
  logic                  net_tdo;
  logic                  dr_tdo;

  // STATE MACHINE
  always_comb begin
    unique case (state_q)
      TEST_LOGIC_RESET: state_d = tms ? TEST_LOGIC_RESET : RUN_TEST_IDLE;
      RUN_TEST_IDLE:    state_d = tms ? SELECT_DR : RUN_TEST_IDLE;
      SELECT_DR:        state_d = tms ? SELECT_IR : CAPTURE_DR;
      CAPTURE_DR:       state_d = tms ? EXIT1_DR : SHIFT_DR;
      SHIFT_DR:         state_d = tms ? EXIT1_DR : SHIFT_DR;
      EXIT1_DR:         state_d = tms ? UPDATE_DR : PAUSE_DR;
      PAUSE_DR:         state_d = tms ? EXIT2_DR : PAUSE_DR;
      EXIT2_DR:         state_d = tms ? UPDATE_DR : SHIFT_DR;
      UPDATE_DR:        state_d = tms ? SELECT_DR : RUN_TEST_IDLE;
      SELECT_IR:        state_d = tms ? TEST_LOGIC_RESET : CAPTURE_IR;
      CAPTURE_IR:       state_d = tms ? EXIT1_IR : SHIFT_IR;
      SHIFT_IR:         state_d = tms ? EXIT1_IR : SHIFT_IR;
      EXIT1_IR:         state_d = tms ? UPDATE_IR : PAUSE_IR;
      PAUSE_IR:         state_d = tms ? EXIT2_IR : PAUSE_IR;
      EXIT2_IR:         state_d = tms ? UPDATE_IR : SHIFT_IR;
      UPDATE_IR:        state_d = tms ? SELECT_DR : RUN_TEST_IDLE;
      default:          state_d = TEST_LOGIC_RESET;
    endcase
  end

  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      state_q <= TEST_LOGIC_RESET;
    end else begin
      state_q <= state_d;
    end
  end

  assign tap_reset  = state_q == TEST_LOGIC_RESET;
  assign capture_dr = state_q == CAPTURE_DR;
  assign shift_dr   = state_q == SHIFT_DR;
  assign update_dr  = state_q == UPDATE_DR;

  // INSTRUCTION REGISTER
  // Every update acts on the rising edge of tck that leaves the Update state.
  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      ir_q       <= IR_IDCODE;
      ir_shift_q <= IR_CAPTURE;
    end else if (tap_reset) begin
      ir_q       <= IR_IDCODE;
      ir_shift_q <= IR_CAPTURE;
    end else begin
      unique case (state_q)
        CAPTURE_IR: ir_shift_q <= IR_CAPTURE;
        SHIFT_IR:   ir_shift_q <= {tdi, ir_shift_q[IR_W-1:1]};
        UPDATE_IR:  ir_q <= ir_shift_q;
        default:    ;
      endcase
    end
  end

  assign select_regacc = ir_q == IR_REGACC;
  assign select_net    = ir_q == IR_NETWORK;

  // BYPASS AND IDCODE
  always_ff @(posedge tck) begin
    if (capture_dr) begin
      bypass_q       <= 1'b0;
      idcode_shift_q <= IDCODE;
    end else if (shift_dr) begin
      bypass_q       <= tdi;
      idcode_shift_q <= {tdi, idcode_shift_q[31:1]};
    end
  end

  // REGISTER ACCESS
  tj_tap_regacc u_regacc (
      .clk      (clk),
      .rst_n    (rst_n),
      .tck      (tck),
      .trst_n   (trst_n),
      .tap_reset(tap_reset),
      .select   (select_regacc),
      .capture  (capture_dr),
      .shift    (shift_dr),
      .update   (update_dr),
      .tdi      (tdi),
      .tdo      (regacc_tdo),
      .regacc   (regacc)
  );

  // SEGMENT NETWORK
  tj_tap_net #(
      .N_CLUSTERS(N_CLUSTERS),
      .N_MEMS    (N_MEMS)
  ) u_net (
      .clk      (clk),
      .rst_n    (rst_n),
      .tck      (tck),
      .trst_n   (trst_n),
      .tap_reset(tap_reset),
      .select   (select_net),
      .capture  (capture_dr),
      .shift    (shift_dr),
      .update   (update_dr),
      .tdi      (tdi),
      .tdo      (net_tdo),
      .net      (net)
  );

  // TDO
  always_comb begin
    unique case (ir_q)
      IR_IDCODE:  dr_tdo = idcode_shift_q[0];
      IR_REGACC:  dr_tdo = regacc_tdo;
      IR_NETWORK: dr_tdo = net_tdo;
      IR_BYPASS:  dr_tdo = bypass_q;
      default:    dr_tdo = bypass_q;  // codes not listed select BYPASS
    endcase
  end

  // tdo moves on the falling edge, half a cycle ahead of the tester's sample.
  always_ff @(negedge tck or negedge trst_n) begin
    if (!trst_n) begin
      tdo_q    <= 1'b0;
      tdo_en_q <= 1'b0;
    end else begin
      tdo_en_q <= state_q == SHIFT_IR || state_q == SHIFT_DR;
      if (state_q == SHIFT_IR) begin
        tdo_q <= ir_shift_q[0];
      end else if (state_q == SHIFT_DR) begin
        tdo_q <= dr_tdo;
      end else begin
        tdo_q <= 1'b0;
      end
    end
  end

  assign tdo    = tdo_q;
  assign tdo_en = tdo_en_q;

endmodule
