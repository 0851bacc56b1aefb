interface tb_sys_if (
    input logic clk
);
  logic rst_n;
  logic repair_done;
  logic irq;

  clocking cb @(posedge clk);
    default input #1step;
    input repair_done, irq;
  endclocking

  initial rst_n = 0;
endinterface
