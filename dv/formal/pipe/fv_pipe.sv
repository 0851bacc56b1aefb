// Formal harness of one link pipe against a delay line of its own.
module fv_pipe #(
    parameter int STAGES = 1
) (
    input logic        clk,
    input logic        rst_n,
    input logic [ 1:0] valid_i,
    input logic [40:0] data_i,
    input logic        check_rst  // clears the records below, at the start only
);

  localparam int DEPTH = STAGES > 0 ? STAGES : 1;

  logic [ 1:0] valid_o;
  logic [40:0] data_o;

  tj_link_pipe #(
      .STAGES (STAGES),
      .VALID_W(2),
      .DATA_W (41)
  ) u_pipe (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid_i(valid_i),
      .data_i (data_i),
      .valid_o(valid_o),
      .data_o (data_o)
  );

  // DELAY LINE
  // A beat is expected out only if no reset came while it was inside.
  logic [DEPTH-1:0][1:0] valid_q;
  logic [DEPTH-1:0][40:0] data_q;
  logic [DEPTH-1:0] clean_q;
  logic [1:0] expect_valid;
  logic [40:0] expect_data;
  logic [1:0][31:0] sent_q;
  logic [1:0][31:0] received_q;

  always_ff @(posedge clk) begin
    valid_q[0] <= valid_i;
    data_q[0]  <= data_i;
    clean_q[0] <= rst_n && !check_rst;
    for (int s = 1; s < DEPTH; s++) begin
      valid_q[s] <= valid_q[s-1];
      data_q[s]  <= data_q[s-1];
      clean_q[s] <= clean_q[s-1] && rst_n && !check_rst;
    end
  end

  if (STAGES == 0) begin : g_wire
    assign expect_valid = valid_i;
    assign expect_data  = data_i;
  end else begin : g_stages
    assign expect_valid = clean_q[STAGES-1] ? valid_q[STAGES-1] : 2'b00;
    assign expect_data  = data_q[STAGES-1];
  end

  // BEAT COUNTS
  // Beats in minus beats out is the number of beats inside, so none is lost
  // or duplicated.
  logic [1:0][31:0] in_pipe;
  logic [1:0] kept;

  always_comb begin
    for (int v = 0; v < 2; v++) begin
      in_pipe[v] = '0;
      for (int s = 0; s < STAGES; s++) begin
        in_pipe[v] += 32'(clean_q[s] && valid_q[s][v]);
      end
      kept[v] = sent_q[v] - received_q[v] == in_pipe[v];
    end
  end

  always_ff @(posedge clk) begin
    for (int v = 0; v < 2; v++) begin
      if (!rst_n || check_rst) begin
        sent_q[v] <= '0;
        received_q[v] <= '0;
      end else begin
        sent_q[v] <= sent_q[v] + 32'(valid_i[v]);
        received_q[v] <= received_q[v] + 32'(valid_o[v]);
      end
    end
  end

`ifdef FORMAL
  logic init_q = 1'b1;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  always_comb begin
    assume (check_rst == init_q);
    if (init_q) begin
      assume (!rst_n);
    end
    a_valid_delay : assert (init_q || valid_o == expect_valid);
    a_data_delay : assert (init_q || valid_o == '0 || data_o == expect_data);
    a_beats_kept : assert (init_q || kept == 2'b11);
  end
`else
  // SIMULATION FORMS
  s_valid_delay :
  assert property (@(posedge clk) disable iff (check_rst) valid_o == expect_valid);
  s_data_delay :
  assert property (@(posedge clk) disable iff (check_rst) valid_o != '0 |-> data_o == expect_data);
  s_beats_kept :
  assert property (@(posedge clk) disable iff (check_rst) rst_n |-> kept == 2'b11);
`endif

endmodule
