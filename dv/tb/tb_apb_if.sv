interface tb_apb_if (
    input logic clk
);
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [15:0] paddr;
  logic [31:0] pwdata;
  logic [3:0]  pstrb;
  logic [2:0]  pprot;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;

  clocking cb @(posedge clk);
    default input #1step;
    input prdata, pready, pslverr;
  endclocking

  initial begin
    psel = 0;
    penable = 0;
    pwrite = 0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
  end

  // PROTOCOL
  property stable_in_access(signal);
    @(posedge clk) psel && penable && !pready |=> $stable(signal);
  endproperty
  paddr_stable: assert property (stable_in_access(paddr));
  pwrite_stable: assert property (stable_in_access(pwrite));
  pwdata_stable: assert property (stable_in_access(pwdata));
  response_known: assert property (@(posedge clk) psel && penable && pready |-> !$isunknown({pslverr, prdata}));
endinterface
