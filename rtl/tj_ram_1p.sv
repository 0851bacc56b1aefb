// Single-port RAM with one cycle of read latency.
module tj_ram_1p #(
    parameter int DEPTH = 512,
    parameter int WIDTH = 32,
    parameter int ADDR_BITS = $clog2(DEPTH)
) (
    input  logic                 clk,
    input  logic                 ce_i,
    input  logic                 we_i,
    input  logic [ADDR_BITS-1:0] addr_i,
    input  logic [    WIDTH-1:0] wdata_i,
    output logic [    WIDTH-1:0] rdata_o
);

  // Read data is valid in the cycle after a read and holds until the next
  // read. A write leaves it unchanged.
  localparam int MACRO_DEPTH = 256;
  localparam int MACRO_WIDTH = 32;
  localparam int MACRO_ADDR_BITS = 8;

`ifdef SYNTHESIS
  localparam int FLOP_LIMIT = 4096;  // the flow refuses larger inferred memories
  localparam bit USE_MACROS = DEPTH * WIDTH > FLOP_LIMIT;
`else
  localparam bit USE_MACROS = 1'b0;
`endif

  if (ADDR_BITS != $clog2(DEPTH) || DEPTH < 2) begin : g_bad_depth
    $error("tj_ram_1p: ADDR_BITS %0d does not match DEPTH %0d", ADDR_BITS, DEPTH);
  end

  if (!USE_MACROS) begin : g_array
    logic [WIDTH-1:0] mem[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk) begin
      if (ce_i) begin
        if (we_i) begin
          mem[addr_i] <= wdata_i;
        end else begin
          rdata_q <= mem[addr_i];
        end
      end
    end

    assign rdata_o = rdata_q;
  end else begin : g_macros
    localparam int BANKS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int SLICES = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int BANK_BITS = BANKS > 1 ? $clog2(BANKS) : 1;

    logic [BANK_BITS-1:0] bank;
    logic [BANK_BITS-1:0] read_bank_q;
    logic [MACRO_ADDR_BITS-1:0] macro_addr;
    logic [SLICES*MACRO_WIDTH-1:0] wdata_wide;
    logic [BANKS-1:0][SLICES*MACRO_WIDTH-1:0] rdata_bank;

    // BANK SELECT
    if (ADDR_BITS > MACRO_ADDR_BITS) begin : g_banked
      assign bank = BANK_BITS'(addr_i[ADDR_BITS-1:MACRO_ADDR_BITS]);
      assign macro_addr = addr_i[MACRO_ADDR_BITS-1:0];
    end else begin : g_single
      assign bank = '0;

      always_comb begin
        macro_addr = '0;
        macro_addr[ADDR_BITS-1:0] = addr_i;
      end
    end

    always_comb begin
      wdata_wide = '0;
      wdata_wide[WIDTH-1:0] = wdata_i;
    end

    // The output mux follows the bank of the last read, so its select is a flop.
    always_ff @(posedge clk) begin
      if (ce_i && !we_i) begin
        read_bank_q <= bank;
      end
    end

    // MACRO ARRAY
    for (genvar b = 0; b < BANKS; b++) begin : g_bank
      localparam logic [BANK_BITS-1:0] BANK_ID = BANK_BITS'(b);

      logic bank_ce;

      assign bank_ce = ce_i && bank == BANK_ID;

      for (genvar s = 0; s < SLICES; s++) begin : g_slice
        fakeram7_256x32 u_macro (
            .clk    (clk),
            .ce_in  (bank_ce),
            .we_in  (we_i),
            .addr_in(macro_addr),
            .wd_in  (wdata_wide[s*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (rdata_bank[b][s*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

    // verilator lint_off UNUSEDSIGNAL
    // Padding bits of the last slice are never read.
    logic [SLICES*MACRO_WIDTH-1:0] rdata_wide;
    // verilator lint_on UNUSEDSIGNAL

    always_comb begin
      rdata_wide = '0;
      for (int b = 0; b < BANKS; b++) begin
        if (read_bank_q == BANK_BITS'(unsigned'(b))) begin
          rdata_wide = rdata_bank[b];
        end
      end
    end
    assign rdata_o = rdata_wide[WIDTH-1:0];
  end

endmodule
