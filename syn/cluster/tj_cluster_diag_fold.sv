// Layout stand-in for the diagnosis buffer, which tj_cluster's flat layout leaves to the buffer's own layout.
module tj_cluster_diag
  import tj_pkg::*;
#(
    parameter int DEPTH = 16
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 flush_i,
    input  logic                 push_i,
    input  up_diag_t             word_i,
    input  logic                 pop_i,
    output up_diag_t             head_o,
    output logic                 empty_o,
    input  logic                 diag_on_i,
    input  logic                 compare_i,
    input  logic     [LAT_W-1:0] latency_i,
    output logic                 hold_o
);

  // Every input ends in a flop and every output starts at one. The inputs are
  // folded into a rotating XOR register as wide as the outputs, so synthesis
  // keeps all of the cluster logic that drives them.

  // BUFFER INPUTS
  typedef struct packed {
    logic             flush;
    logic             push;
    up_diag_t         word;
    logic             pop;
    logic             diag_on;
    logic             compare;
    logic [LAT_W-1:0] latency;
  } diag_in_t;

  // BUFFER OUTPUTS
  typedef struct packed {
    up_diag_t head;
    logic     empty;
    logic     hold;
  } diag_out_t;

  localparam int IN_BITS = $bits(diag_in_t);
  localparam int OUT_BITS = $bits(diag_out_t);

  diag_in_t                 diag_in;
  diag_out_t                diag_out;

  assign diag_in.flush = flush_i;
  assign diag_in.push = push_i;
  assign diag_in.word = word_i;
  assign diag_in.pop = pop_i;
  assign diag_in.diag_on = diag_on_i;
  assign diag_in.compare = compare_i;
  assign diag_in.latency = latency_i;

  // FOLD REGISTER
  tj_fold #(
      .IN_BITS (IN_BITS),
      .OUT_BITS(OUT_BITS)
  ) u_fold (
      .clk  (clk),
      .rst_n(rst_n),
      .in_i (diag_in),
      .out_o(diag_out)
  );

  assign head_o   = diag_out.head;
  assign empty_o  = diag_out.empty;
  assign hold_o   = diag_out.hold;

endmodule
