// Fuse word reads requested by the boot loader and served by the fuse controller.
interface tj_fuse_rd_if;
  logic        req;  // one cycle, only while not busy
  logic [ 6:0] addr;  // 32-bit word address
  logic        busy;  // a read is in flight, or the controller is programming
  logic        ack;  // one cycle, data valid
  logic [31:0] data;

  modport boot(output req, output addr, input busy, input ack, input data);
  modport fuse(input req, input addr, output busy, output ack, output data);
endinterface
