// Fuse and boot register window, the PROGRAM refusals and the error codes of the unit.
module tj_fuse_regs
  import tj_pkg::*;
  import tj_fuse_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
           tj_regacc_if.regs                    regs,
    input  logic                                run_busy_i,
    input  logic                                boot_busy_i,
    input  logic                                links_ready_i,
    input  logic                                chain_open_i,      // a chain load of APB or REGACC
    input  logic             [            63:0] boot_status_i,
    // pass
    output logic                                start_o,           // one cycle: PROGRAM accepted
    output logic             [     PULSE_W-1:0] pulse_width_o,
    input  logic                                pass_busy_i,
    input  logic                                finished_i,
    input  logic                                error_i,
    input  logic                                refused_i,
    input  logic                                commit_lost_i,
    input  logic             [  PASS_CNT_W-1:0] passes_i,
    input  logic             [ REC_TOTAL_W-1:0] records_i,
    input  logic             [ FUSE_ADDR_W-1:0] next_free_i,
    input  logic             [FUSE_BADDR_W-1:0] err_addr_i,
    input  logic                                err_addr_valid_i,
    input  logic             [ ERR_COUNT_W-1:0] err_count_i,
    // error codes
    input  logic                                seq_err_valid_i,
    input  error_e                              seq_err_code_i,
    input  logic                                bit_error_i,
    output logic                                err_valid_o,
    output error_e                              err_code_o
);

  // ADDRESS MAP
  localparam logic [APB_ADDR_W-1:0] A_FUSE_CTRL = 16'h0400;
  localparam logic [APB_ADDR_W-1:0] A_FUSE_STATUS = 16'h0404;
  localparam logic [APB_ADDR_W-1:0] A_FUSE_PULSE = 16'h0408;
  localparam logic [APB_ADDR_W-1:0] A_FUSE_ERR_ADDR = 16'h040C;
  localparam logic [APB_ADDR_W-1:0] A_FUSE_ERR_COUNT = 16'h0410;
  localparam logic [APB_ADDR_W-1:0] A_BOOT_STATUS = 16'h0414;
  localparam logic [APB_ADDR_W-1:0] A_BOOT_CHAIN_ERR = 16'h0418;

  localparam int RECORDS_FIELD_W = 8;
  localparam int CODE_W = $bits(error_e);
  localparam int CODES = 2 ** CODE_W;

  logic                         ack_q;
  logic   [     APB_DATA_W-1:0] rdata_q;
  logic                         error_q;
  logic   [        PULSE_W-1:0] pulse_q;
  logic   [          CODES-1:0] pending_q;  // codes waiting to be reported, one per cycle
  logic                         err_valid_q;
  error_e                       err_code_q;

  logic                         take;
  logic                         hit;
  logic                         writable;
  logic   [     APB_DATA_W-1:0] read_data;
  logic                         locked;
  logic                         program_cmd;
  error_e                       access_code;
  logic                         access_error;
  logic   [          CODES-1:0] merged;
  logic   [         CODE_W-1:0] next_code;
  logic   [RECORDS_FIELD_W-1:0] records_field;

  /* verilator lint_off UNUSEDSIGNAL */
  logic                         unused_wdata;  // no field above bit 15
  /* verilator lint_on UNUSEDSIGNAL */

  assign unused_wdata = ^regs.wdata[APB_DATA_W-1:PULSE_W];
  assign take = regs.req && !ack_q;
  assign locked = run_busy_i || boot_busy_i || pass_busy_i;
  assign program_cmd = regs.write && regs.addr == A_FUSE_CTRL && regs.wdata[0];
  assign records_field = records_i > REC_TOTAL_W'({RECORDS_FIELD_W{1'b1}}) ? '1 : RECORDS_FIELD_W'(records_i);

  // DECODE AND READ DATA
  always_comb begin
    hit       = 1'b1;
    writable  = 1'b0;
    read_data = '0;
    unique case (regs.addr)
      A_FUSE_CTRL: begin
        writable = 1'b1;
      end
      A_FUSE_STATUS: begin
        read_data[0]     = pass_busy_i;
        read_data[1]     = finished_i;
        read_data[2]     = error_i;
        read_data[3]     = refused_i;
        read_data[6:4]   = passes_i;
        read_data[15:8]  = records_field;
        read_data[28:16] = next_free_i;
        read_data[29]    = commit_lost_i;
      end
      A_FUSE_PULSE: begin
        writable               = 1'b1;
        read_data[PULSE_W-1:0] = pulse_q;
      end
      A_FUSE_ERR_ADDR: begin
        read_data[FUSE_BADDR_W-1:0] = err_addr_i;
        read_data[31]               = err_addr_valid_i;
      end
      A_FUSE_ERR_COUNT: begin
        read_data[ERR_COUNT_W-1:0] = err_count_i;
      end
      A_BOOT_STATUS: begin
        read_data = boot_status_i[31:0];
      end
      A_BOOT_CHAIN_ERR: begin
        read_data = boot_status_i[63:32];
      end
      default: hit = 1'b0;
    endcase
  end

  // ERROR CASES
  // A PROGRAM write is refused for a busy unit or an open chain load first,
  // then for a link that is not ready, then for a zero pulse width.
  always_comb begin
    access_error = 1'b0;
    access_code  = ERR_NONE;
    if (!hit) begin
      access_error = 1'b1;
    end else if (regs.write) begin
      if (!writable) begin
        access_error = 1'b1;
      end else if (regs.addr == A_FUSE_PULSE && locked) begin
        access_error = 1'b1;
      end else if (program_cmd) begin
        access_error = locked || chain_open_i || !links_ready_i || pulse_q == '0;
        access_code  = locked || chain_open_i ? ERR_BUSY : !links_ready_i ? ERR_LINK :
                       pulse_q == '0 ? ERR_CONFIG : ERR_NONE;
      end
    end
  end

  // ACCESS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ack_q   <= 1'b0;
      rdata_q <= '0;
      error_q <= 1'b0;
      pulse_q <= PULSE_W'(PULSE_RESET);
    end else begin
      ack_q <= take;
      if (take) begin
        rdata_q <= regs.write || access_error ? '0 : read_data;
        error_q <= access_error;
        if (regs.write && regs.addr == A_FUSE_PULSE && !access_error) begin
          pulse_q <= regs.wdata[PULSE_W-1:0];
        end
      end
    end
  end

  assign start_o = take && program_cmd && !access_error;
  assign regs.ack = ack_q;
  assign regs.rdata = ack_q ? rdata_q : '0;
  assign regs.error = ack_q && error_q;
  assign pulse_width_o = pulse_q;

  // ERROR CODES
  // Codes raised in one cycle are reported in the following cycles, lowest
  // code first, so none is lost.
  always_comb begin
    merged = pending_q;
    if (take && access_code != ERR_NONE) begin
      merged[access_code] = 1'b1;
    end
    if (seq_err_valid_i) begin
      merged[seq_err_code_i] = 1'b1;
    end
    if (bit_error_i) begin
      merged[ERR_FUSE_BIT] = 1'b1;
    end
    next_code = '0;
    for (int code = CODES - 1; code > 0; code--) begin
      if (merged[code]) begin
        next_code = CODE_W'(code);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_q   <= '0;
      err_valid_q <= 1'b0;
      err_code_q  <= ERR_NONE;
    end else begin
      pending_q   <= merged & ~(CODES'(1) << next_code);
      err_valid_q <= next_code != '0;
      err_code_q  <= error_e'(next_code);
    end
  end

  assign err_valid_o = err_valid_q;
  assign err_code_o  = err_code_q;

endmodule
