// Second register requester, served by tj_regs after APB.
interface tj_regacc_if;
  import tj_pkg::*;

  logic                  req;  // held until ack, low for at least the cycle after ack
  logic                  write;
  logic [APB_ADDR_W-1:0] addr;
  logic [APB_DATA_W-1:0] wdata;  // whole word, every byte written
  logic                  ack;  // one cycle
  logic [APB_DATA_W-1:0] rdata;
  logic                  error;  // with ack, same cases as PSLVERR

  modport requester(output req, output write, output addr, output wdata, input ack, input rdata, input error);
  modport regs(input req, input write, input addr, input wdata, output ack, output rdata, output error);
endinterface
