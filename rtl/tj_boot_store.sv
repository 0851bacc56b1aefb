// Shared store of merged records, waiting in the order of need for their clusters.
module tj_boot_store
  import tj_pkg::*;
  import tj_boot_pkg::*;
(
    input  logic         clk,
    input  logic         rst_n,
    input  logic         clear_i,
    input  logic         push_i,
    input  fuse_record_t push_record_i,
    output logic         push_ready_o,
    output logic         full_o,
    output logic         empty_o,
    // the two oldest records
    output logic [1:0]   head_valid_o,
    output fuse_record_t head0_o,
    output fuse_record_t head1_o,
    input  logic [1:0]   pop_i           // 0, 1 or 2 taken this cycle
);

  fuse_record_t [STORE_DEPTH-1:0] store_q;
  logic [STORE_AW-1:0] read_q;
  logic [STORE_AW-1:0] write_q;
  logic [STORE_CNT_W-1:0] count_q;
  logic [STORE_AW-1:0] second;

  function automatic logic [STORE_AW-1:0] advance(logic [STORE_AW-1:0] index, int steps);
    int next;
    next = int'(index) + steps;
    return STORE_AW'(next >= STORE_DEPTH ? next - STORE_DEPTH : next);
  endfunction

  assign second = advance(read_q, 1);
  assign head0_o = store_q[read_q];
  assign head1_o = store_q[second];
  assign head_valid_o = {count_q >= STORE_CNT_W'(2), count_q != '0};
  assign full_o = int'(count_q) == STORE_DEPTH;
  assign empty_o = count_q == '0;
  assign push_ready_o = !full_o;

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
