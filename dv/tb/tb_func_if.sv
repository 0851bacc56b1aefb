interface tb_func_if (
    input logic clk
);
  logic         ce;
  logic         we;
  logic [12:0]  addr;
  logic [143:0] wdata;
  logic [143:0] rdata;
  logic         busy;
  logic         in_group;  // named in the lane table of the previous cycle's command

  clocking cb @(posedge clk);
    default input #1step;
    input rdata, busy;
  endclocking

  initial begin
    ce = 0;
    we = 0;
    addr = '0;
    wdata = '0;
  end
endinterface
