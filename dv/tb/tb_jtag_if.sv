interface tb_jtag_if;
  logic tck;
  logic trst_n;
  logic tms;
  logic tdi;
  logic tdo;
  logic tdo_en;

  // Idle with the TAP held in reset until a test drives the pins. trst_n
  // falls after time zero, because an asynchronous reset acts on the edge in
  // simulation and a flop that starts out random would otherwise keep its value.
  initial begin
    tck = 1'b0;
    trst_n = 1'b0;
    tms = 1'b1;
    tdi = 1'b0;
    #1 trst_n = 1'b1;
    #1 trst_n = 1'b0;
  end
endinterface
