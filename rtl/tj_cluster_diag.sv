// Failing-word buffer of a diagnosis run and the march hold that keeps it from overflowing.
module tj_cluster_diag
  import tj_pkg::*;
#(
    parameter int DEPTH = 16
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 flush_i,
    // words from the lane register
    input  logic                 push_i,
    input  up_diag_t             word_i,
    // words to the upstream arbiter
    input  logic                 pop_i,
    output up_diag_t             head_o,
    output logic                 empty_o,
    // march hold
    input  logic                 diag_on_i,
    input  logic                 compare_i,  // compared read on the march engine's outputs
    input  logic     [LAT_W-1:0] latency_i,
    output logic                 hold_o
);

  localparam int PTR_W = $clog2(DEPTH);
  localparam int COUNT_W = PTR_W + 1;

  // A compared read on the engine's outputs in cycle t is on cmd_o in t+1 and
  // leaves the lane register at the end of t+4+latency, where a failing word
  // is pushed. Stage i of the tracker holds the read in cycle t+1+i.
  localparam int TRACK = RESP_FIXED + MAX_LATENCY + 2;

  if (DEPTH < 2 ** PTR_W || DEPTH < TRACK + 3) begin : g_bad_depth
    $error("tj_cluster_diag: DEPTH %0d must be a power of two above the reads in flight", DEPTH);
  end

  // STORAGE
  up_diag_t [DEPTH-1:0] words_q;
  logic [PTR_W-1:0] write_ptr_q;
  logic [PTR_W-1:0] read_ptr_q;
  logic [COUNT_W-1:0] count_q;
  logic push;
  logic pop;

  assign push = push_i && !flush_i;
  assign pop  = pop_i && !flush_i && count_q != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      count_q <= '0;
    end else if (flush_i) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      count_q <= '0;
    end else begin
      if (push) begin
        write_ptr_q <= write_ptr_q + PTR_W'(1);
      end
      if (pop) begin
        read_ptr_q <= read_ptr_q + PTR_W'(1);
      end
      count_q <= count_q + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      words_q[write_ptr_q] <= word_i;
    end
  end

  assign head_o  = words_q[read_ptr_q];
  assign empty_o = count_q == '0;

  // READS IN FLIGHT
  logic [TRACK-1:0] track_q;
  logic [TRACK-1:0] window;
  logic [COUNT_W:0] in_flight;
  logic hold_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      track_q <= '0;
    end else begin
      track_q <= {track_q[TRACK-2:0], compare_i};
    end
  end

  always_comb begin
    for (int i = 0; i < TRACK; i++) begin
      window[i] = i <= RESP_FIXED + 1 + int'(latency_i);
    end
  end

  always_comb begin
    in_flight = (COUNT_W + 1)'(compare_i);
    for (int i = 0; i < TRACK; i++) begin
      in_flight += (COUNT_W + 1)'(track_q[i] && window[i]);
    end
  end

  // The hold for cycle t+1 is decided from the state of cycle t. The engine
  // may issue one read in t that is not yet counted and one more in t+1, so
  // the hold rises while fewer than two free places would remain.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_q <= 1'b0;
    end else begin
      hold_q <= diag_on_i && (COUNT_W + 1)'(count_q) + in_flight >= (COUNT_W + 1)'(DEPTH - 1);
    end
  end

  assign hold_o = hold_q;

endmodule
