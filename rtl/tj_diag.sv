// Diagnosis log of raw failing words with its register readout.
module tj_diag
  import tj_pkg::*;
#(
    parameter int N_CLUSTERS = 2
) (
    input logic                                             clk,
    input logic                                             rst_n,
    input logic             [N_CLUSTERS-1:0]                valid_i,
    input logic             [N_CLUSTERS-1:0][MEM_IDX_W-1:0] mem_i,
    input section_e         [N_CLUSTERS-1:0]                phase_i,
    input logic             [N_CLUSTERS-1:0][   ADDR_W-1:0] addr_i,
    input logic             [N_CLUSTERS-1:0][   DATA_W-1:0] vec_i,
          tj_regacc_if.regs                                 regs
);

  // LOG SIZE
  localparam int ENTRIES = 512;
  localparam int INDEX_W = 9;
  localparam int COUNT_W = 10;
  localparam int BANK_DEPTH = ENTRIES / 2;
  localparam int BANK_ADDR_W = INDEX_W - 1;
  localparam int WORDS = 6;  // DIAG_DATA words per entry
  localparam int WORD_W = 3;
  localparam int EXTRA_W = $clog2(N_CLUSTERS + 1);
  localparam logic [31:0] SATURATED = '1;

  // REGISTER MAP
  localparam logic [7:0] A_CTRL = 8'h00;
  localparam logic [7:0] A_COUNT = 8'h04;
  localparam logic [7:0] A_OVERFLOW = 8'h08;
  localparam logic [7:0] A_INDEX = 8'h0C;
  localparam logic [7:0] A_DATA = 8'h10;  // word k at A_DATA + 4k
  localparam logic [7:0] A_COLLIDE = 8'h28;

  typedef struct packed {
    logic [DATA_W-1:0]    vec;
    logic [ADDR_W-1:0]    addr;
    section_e             phase;
    logic [MEM_NUM_W-1:0] mem;    // {cluster, index}
  } entry_t;

  localparam int ENTRY_W = $bits(entry_t);

  typedef enum logic [1:0] {
    REG_IDLE,
    REG_READ,  // waiting for a cycle in which the entry's bank is free
    REG_DATA,  // RAM word out, select it
    REG_ACK
  } reg_state_e;

  // ARRIVAL STAGE
  logic                                      arrive_valid_q;
  entry_t                                    arrive_entry_q;
  logic       [EXTRA_W-1:0]                  arrive_extra_q;  // words of other clusters in the same cycle
  entry_t                                    winner;
  logic       [EXTRA_W-1:0]                  word_count;

  // LOG STATE
  logic       [COUNT_W-1:0]                  count_q;
  logic       [       31:0]                  overflow_q;
  logic       [       31:0]                  collide_q;
  logic                                      full;
  logic                                      store;
  logic                                      clear;

  // RAM BANKS
  logic       [        1:0]                  bank_ce;
  logic       [        1:0]                  bank_we;
  logic       [        1:0][BANK_ADDR_W-1:0] bank_addr;
  logic       [        1:0][    ENTRY_W-1:0] bank_rdata;

  // REGISTER ACCESS
  reg_state_e                                reg_state_q;
  logic       [INDEX_W-1:0]                  index_q;
  logic       [ WORD_W-1:0]                  word_q;
  logic       [       31:0]                  rdata_q;
  logic                                      error_q;
  logic       [        7:0]                  offset;
  logic                                      is_data;
  logic       [ WORD_W-1:0]                  data_word;
  logic       [       31:0]                  read_value;
  logic                                      read_only;
  logic                                      hit;
  logic                                      read_bank;
  logic                                      read_go;
  entry_t                                    read_entry;

  // verilator lint_off UNUSEDSIGNAL
  // tj_regs decodes the window, and index writes ignore the upper bits.
  logic                                      unused_request;
  // verilator lint_on UNUSEDSIGNAL

  // ARRIVAL
  // The lowest cluster's word goes on. Others of the same cycle are counted.
  always_comb begin
    winner = '0;
    for (int c = N_CLUSTERS - 1; c >= 0; c--) begin
      if (valid_i[c]) begin
        winner.vec   = vec_i[c];
        winner.addr  = addr_i[c];
        winner.phase = phase_i[c];
        winner.mem   = {CLUSTER_W'(c), mem_i[c]};
      end
    end
    word_count = EXTRA_W'($countones(valid_i));
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      arrive_valid_q <= 1'b0;
      arrive_extra_q <= '0;
    end else begin
      arrive_valid_q <= valid_i != '0;
      arrive_extra_q <= valid_i != '0 ? word_count - 1'b1 : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_i != '0) begin
      arrive_entry_q <= winner;
    end
  end

  // STORE AND COUNT
  assign full  = count_q == COUNT_W'(ENTRIES);
  assign store = arrive_valid_q && !full;

  function automatic logic [31:0] add_saturated(logic [31:0] value, logic [EXTRA_W-1:0] amount);
    logic [32:0] sum;
    sum = {1'b0, value} + 33'(amount);
    return sum[32] ? SATURATED : sum[31:0];
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      count_q    <= '0;
      overflow_q <= '0;
      collide_q  <= '0;
    end else begin
      if (store) begin
        count_q <= count_q + 1'b1;
      end
      if (arrive_valid_q && full) begin
        overflow_q <= add_saturated(overflow_q, EXTRA_W'(1));
      end
      collide_q <= add_saturated(collide_q, arrive_extra_q);
    end
  end

  // Entry n sits in bank n[0] at row n[8:1]. Writes alternate between banks,
  // so a register read waits at most one cycle for its bank.
  assign read_bank = index_q[0];
  assign read_go   = reg_state_q == REG_READ && !(store && count_q[0] == read_bank);

  for (genvar b = 0; b < 2; b++) begin : g_bank
    assign bank_we[b]   = store && count_q[0] == 1'(b);
    assign bank_ce[b]   = bank_we[b] || (read_go && read_bank == 1'(b));
    assign bank_addr[b] = bank_we[b] ? count_q[INDEX_W-1:1] : index_q[INDEX_W-1:1];

    tj_ram_1p #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(ENTRY_W)
    ) u_ram (
        .clk    (clk),
        .ce_i   (bank_ce[b]),
        .we_i   (bank_we[b]),
        .addr_i (bank_addr[b]),
        .wdata_i(arrive_entry_q),
        .rdata_o(bank_rdata[b])
    );
  end

  // REGISTER DECODE
  assign offset    = regs.addr[7:0];
  assign is_data   = offset >= A_DATA && offset < A_DATA + 8'(4 * WORDS);
  assign data_word = WORD_W'((offset - A_DATA) >> 2);

  always_comb begin
    hit        = 1'b1;
    read_only  = 1'b1;
    read_value = '0;
    if (is_data) begin
      read_value = '0;
    end else begin
      unique case (offset)
        A_CTRL:     read_only = 1'b0;
        A_COUNT:    read_value = 32'(count_q);
        A_OVERFLOW: read_value = overflow_q;
        A_INDEX: begin
          read_only  = 1'b0;
          read_value = 32'(index_q);
        end
        A_COLLIDE:  read_value = collide_q;
        default:    hit = 1'b0;
      endcase
    end
  end

  assign unused_request = ^{regs.addr[APB_ADDR_W-1:8], regs.wdata[APB_DATA_W-1:INDEX_W]};

  assign clear = reg_state_q == REG_IDLE && regs.req && regs.write && hit && offset == A_CTRL && regs.wdata[0];

  // REGISTER ACCESS
  // A request is held until its ack and dropped for at least a cycle after,
  // so the idle state takes each one once.
  always_comb begin
    read_entry = entry_t'(bank_rdata[read_bank]);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reg_state_q <= REG_IDLE;
      index_q     <= '0;
      word_q      <= '0;
      rdata_q     <= '0;
      error_q     <= 1'b0;
    end else begin
      unique case (reg_state_q)
        REG_IDLE: begin
          if (regs.req) begin
            reg_state_q <= REG_ACK;
            rdata_q     <= '0;
            error_q     <= !hit || (regs.write && read_only);
            if (regs.write && hit && offset == A_INDEX) begin
              index_q <= regs.wdata[INDEX_W-1:0];
            end
            if (!regs.write && hit) begin
              rdata_q <= read_value;
              if (is_data && 32'(index_q) < 32'(count_q)) begin
                reg_state_q <= REG_READ;
                word_q      <= data_word;
              end
            end
          end
        end
        REG_READ: if (read_go) reg_state_q <= REG_DATA;
        REG_DATA: begin
          reg_state_q <= REG_ACK;
          if (word_q == '0) begin
            rdata_q        <= '0;
            rdata_q[9:0]   <= read_entry.mem;
            rdata_q[11:10] <= read_entry.phase;
            rdata_q[28:16] <= read_entry.addr;
          end else begin
            rdata_q <= 32'({16'h0, read_entry.vec} >> (32 * (int'(word_q) - 1)));
          end
        end
        REG_ACK:  reg_state_q <= REG_IDLE;
        default:  reg_state_q <= REG_IDLE;
      endcase
    end
  end

  assign regs.ack   = reg_state_q == REG_ACK;
  assign regs.rdata = reg_state_q == REG_ACK ? rdata_q : '0;
  assign regs.error = reg_state_q == REG_ACK && error_q;

endmodule
