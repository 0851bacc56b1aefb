// Shared store of merged records, waiting in the order of need for their clusters.
module tj_boot_store
  import tj_pkg::*;
  import tj_boot_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          clear_i,
    input  logic                          push_i,
    input  fuse_record_t                  push_record_i,
    output logic                          push_ready_o,
    output logic                          nearly_full_o,  // START_ROOM or fewer places left
    output logic                          empty_o,
    // the oldest records
    output logic         [  DISPATCH-1:0] head_valid_o,
    output fuse_record_t [  DISPATCH-1:0] head_o,
    input  logic         [DISPATCH_W-1:0] pop_i           // taken this cycle, oldest first
);

  fuse_record_t [STORE_DEPTH-1:0] store_q;
  logic [STORE_AW-1:0] read_q;
  logic [STORE_AW-1:0] write_q;
  logic [STORE_CNT_W-1:0] count_q;
  logic full;

  function automatic logic [STORE_AW-1:0] advance(logic [STORE_AW-1:0] index, int steps);
    int next;
    next = int'(index) + steps;
    return STORE_AW'(next >= STORE_DEPTH ? next - STORE_DEPTH : next);
  endfunction

  for (genvar k = 0; k < DISPATCH; k++) begin : g_head
    assign head_o[k] = store_q[advance(read_q, k)];
    assign head_valid_o[k] = int'(count_q) > k;
  end

  assign full = int'(count_q) == STORE_DEPTH;
  assign nearly_full_o = int'(count_q) >= STORE_DEPTH - START_ROOM;
  assign empty_o = count_q == '0;
  assign push_ready_o = !full;

  always_ff @(posedge clk) begin
    if (!rst_n || clear_i) begin
      read_q  <= '0;
      write_q <= '0;
      count_q <= '0;
    end else begin
      if (push_i) begin
        write_q <= advance(write_q, 1);
      end
      read_q  <= advance(read_q, int'(pop_i));
      count_q <= count_q + STORE_CNT_W'(push_i) - STORE_CNT_W'(pop_i);
    end
  end

  always_ff @(posedge clk) begin
    if (push_i) begin
      store_q[write_q] <= push_record_i;
    end
  end

endmodule
