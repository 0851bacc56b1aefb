// Clock and reset of one analyzer under test.
interface tb_bira_sys_if (
    input logic clk
);
  logic rst_n;
endinterface
