// Layout stand-in for an analyzer, which tj_cluster's flat layout leaves to the analyzer's own layout.
module tj_bira
  import tj_pkg::*;
#(
    parameter int MAX_ROWS = 4,
    parameter int MAX_COLS = 2
) (
    input logic clk,
    input logic rst_n,
    tj_bira_if.bira lane
);

  // Every lane input ends in a flop and every lane output starts at one. The
  // inputs are folded into a rotating XOR register as wide as the outputs, so
  // synthesis keeps all of the cluster logic that drives them.

  // LANE INPUTS
  typedef struct packed {
    logic                      load;
    logic                      load_verify;
    type_entry_t               entry;
    logic [MAX_SPARE_ROWS-1:0] row_good;
    logic [MAX_SPARE_COLS-1:0] col_good;
    repair_state_t             state;
    logic                      word_valid;
    logic [ADDR_W-1:0]         word_addr;
    logic [DATA_W-1:0]         word_vec;
    logic                      finish;
  } lane_in_t;

  // LANE OUTPUTS
  typedef struct packed {
    logic                      all_failed;
    logic                      result_valid;
    logic                      repairable;
    repair_state_t             repair;
    logic [MAX_SPARE_ROWS-1:0] suspect_rows;
    logic [MAX_SPARE_COLS-1:0] suspect_cols;
    logic                      uncovered;
  } lane_out_t;

  localparam int IN_BITS = $bits(lane_in_t);
  localparam int OUT_BITS = $bits(lane_out_t);

  lane_in_t                 lane_in;
  lane_out_t                lane_out;

  assign lane_in.load = lane.load;
  assign lane_in.load_verify = lane.load_verify;
  assign lane_in.entry = lane.entry;
  assign lane_in.row_good = lane.row_good;
  assign lane_in.col_good = lane.col_good;
  assign lane_in.state = lane.state;
  assign lane_in.word_valid = lane.word_valid;
  assign lane_in.word_addr = lane.word_addr;
  assign lane_in.word_vec = lane.word_vec;
  assign lane_in.finish = lane.finish;

  // FOLD REGISTER
  tj_fold #(
      .IN_BITS (IN_BITS),
      .OUT_BITS(OUT_BITS)
  ) u_fold (
      .clk  (clk),
      .rst_n(rst_n),
      .in_i (lane_in),
      .out_o(lane_out)
  );

  assign lane.all_failed = lane_out.all_failed;
  assign lane.result_valid = lane_out.result_valid;
  assign lane.repairable = lane_out.repairable;
  assign lane.repair = lane_out.repair;
  assign lane.suspect_rows = lane_out.suspect_rows;
  assign lane.suspect_cols = lane_out.suspect_cols;
  assign lane.uncovered = lane_out.uncovered;

endmodule
