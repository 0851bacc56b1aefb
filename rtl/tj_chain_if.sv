// Register access to one cluster's repair chain through the hub chain engine.
interface tj_chain_if;
  import tj_pkg::*;

  logic                         req;  // one cycle, only while not busy
  chain_cmd_e                   cmd;
  logic       [ APB_DATA_W-1:0] wdata;
  logic                         busy;
  logic                         ack;  // one cycle when the command has finished
  logic                         link_error;  // with ack: the link was lost during the command
  logic       [ APB_DATA_W-1:0] rdata;  // the 32 chain bits that left the chain, oldest in bit 0
  logic                         open;
  logic                         error;  // marker not found, or the length check failed
  logic       [CHAIN_LEN_W-1:0] length;  // computed chain length in bits

  modport regs(
      output req,
      output cmd,
      output wdata,
      input busy,
      input ack,
      input link_error,
      input rdata,
      input open,
      input error,
      input length
  );
  modport rchain(
      input req,
      input cmd,
      input wdata,
      output busy,
      output ack,
      output link_error,
      output rdata,
      output open,
      output error,
      output length
  );
endinterface
