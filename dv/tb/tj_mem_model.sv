module tj_mem_model
  import tj_pkg::*;
  import tb_sram_pkg::*;
#(
    parameter int ADDR_BITS = 8,
    parameter int WIDTH = 8,
    parameter int COL_BITS = 2,
    parameter bit COL_HIGH = 0,
    parameter int ROW_KEY = 0,
    parameter int LATENCY = 1,
    parameter int SPARE_ROWS = 0,
    parameter int SPARE_COLS = 0,
    parameter int ROW_SEG_BITS = 0
) (
    input  logic                                      clk,
    input  int                                        number,  // cluster * 32 + index
    input  logic                                      ce,
    input  logic                                      we,
    input  logic [ADDR_BITS-1:0]                      addr,
    input  logic [WIDTH-1:0]                          wdata,
    output logic [WIDTH-1:0]                          rdata,
    input  logic [MAX_SPARE_ROWS-1:0]                 rr_en,
    input  logic [MAX_SPARE_ROWS-1:0][ROW_W-1:0]      rr_addr,  // element lines
    input  logic [MAX_SPARE_COLS-1:0]                 rc_en,
    input  logic [MAX_SPARE_COLS-1:0][BIT_W-1:0]      rc_bit,
    // context for the port monitor
    input  logic                                      in_group,
    input  rmode_e                                    rmode
);

  tb_sram sram;
  logic [LATENCY-1:0][WIDTH-1:0] pipe;
  repair_port_t repair;

  // The memory number is a port, so memories of one geometry share one compiled model. The
  // model registers at the first edge, before any test can reach it.
  function automatic void register();
    type_entry_t e;
    e = '0;
    e.addr_bits = 4'(ADDR_BITS);
    e.width = 8'(WIDTH);
    e.col_bits = 3'(COL_BITS);
    e.latency = 2'(LATENCY);
    e.spare_rows = 3'(SPARE_ROWS);
    e.spare_cols = 2'(SPARE_COLS);
    e.col_high = COL_HIGH;
    e.row_key = 11'(ROW_KEY);
    e.row_seg_bits = 2'(ROW_SEG_BITS);
    sram = new(number, e);
    srams[number] = sram;
  endfunction

  assign repair = '{rr_en: rr_en, rr_addr: rr_addr, rc_en: rc_en, rc_bit: rc_bit};

  // PORT
  // Stage 0 holds the word read at the last edge, so data leaves the last stage LATENCY cycles
  // after the read was sampled.
  always @(posedge clk) begin
    logic [WIDTH-1:0] word;
    if (sram == null) register();
    sram.repair_now = repair;
    if (ce === 1'b1) begin
      if (we === 1'b1) begin
        sram.write(ADDR_W'(addr), DATA_W'(wdata), repair);
        word = 'x;
      end else begin
        word = WIDTH'(sram.read(ADDR_W'(addr), repair));
      end
      sram.log_op(we === 1'b1, ADDR_W'(addr), DATA_W'(wdata), repair, in_group, rmode);
    end else begin
      word = 'x;
      if (ce !== 1'b0) sram.port_error("ce unknown");
    end
    for (int k = LATENCY - 1; k > 0; k--) pipe[k] <= pipe[k-1];
    pipe[0] <= word;
  end

  assign rdata = pipe[LATENCY-1];

endmodule
