// Repair chain controller of one cluster: length, register access and marker check.
module tj_rchain
  import tj_pkg::*;
#(
    parameter int N_MEMS = 4,
    parameter logic [MAX_MEMS*TYPE_W-1:0] TYPE_MAP = '0  // type of memory m at [m*4 +: 4]
) (
    input  logic                          clk,
    input  logic                          rst_n,
           tj_chain_if.rchain             access,
    input  type_entry_t       [TYPES-1:0] type_table,
    // loader bit path
    input  logic                          boot_sel_i,
    input  logic                          boot_en_i,
    input  logic                          boot_si_i,
    output logic                          boot_so_o,
    // management request, addressed to every collar
    output logic                          mg_valid_o,
    output mg_op_e                        mg_op_o,
    // chain pins
    output logic                          chain_en_o,
    output logic                          chain_si_o,
    input  logic                          chain_so_i
);

  localparam int WORD_W = APB_DATA_W;
  localparam int WORD_CNT_W = $clog2(WORD_W + 1);
  localparam int LAST_MEM = N_MEMS - 1;

  // A capture sent in cycle t reaches the collar shadow registers at the end
  // of t+2 (command flop, then the collar's own register), so the first shift
  // waits that long.
  localparam int CAPTURE_GAP = 2;

  if (N_MEMS < 1 || N_MEMS > MAX_MEMS) begin : g_bad_mems
    $error("tj_rchain: N_MEMS %0d out of range", N_MEMS);
  end

  chain_cmd_e command;

  assign command = access.cmd;

  // CHAIN LENGTH
  // One memory per cycle, round and round. An open restarts the sum and waits
  // for a whole fresh pass, so a type table write is always seen.
  logic [MEM_IDX_W-1:0] len_mem_q;
  logic seg_valid_q;
  logic seg_first_q;
  logic seg_last_q;
  logic [SEG_LEN_W-1:0] seg_q;
  logic [CHAIN_LEN_W-1:0] len_acc_q;
  logic [CHAIN_LEN_W-1:0] length_q;
  logic [CHAIN_LEN_W-1:0] len_total;
  logic len_ready;
  logic len_restart;
  logic [TYPE_W-1:0] len_type;

  assign len_type  = TYPE_MAP[int'(len_mem_q)*TYPE_W+:TYPE_W];
  assign len_total = (seg_first_q ? '0 : len_acc_q) + CHAIN_LEN_W'(seg_q);
  assign len_ready = seg_valid_q && seg_last_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      len_mem_q <= '0;
      seg_valid_q <= 1'b0;
      seg_first_q <= 1'b0;
      seg_last_q <= 1'b0;
      seg_q <= '0;
      len_acc_q <= '0;
      length_q <= '0;
    end else begin
      if (len_restart) begin
        len_mem_q   <= '0;
        seg_valid_q <= 1'b0;
      end else begin
        len_mem_q <= int'(len_mem_q) == LAST_MEM ? '0 : len_mem_q + MEM_IDX_W'(1'b1);
        seg_valid_q <= 1'b1;
        seg_first_q <= len_mem_q == '0;
        seg_last_q <= int'(len_mem_q) == LAST_MEM;
        seg_q <= seg_len_of(type_table[len_type]);
      end
      if (seg_valid_q) begin
        len_acc_q <= len_total;
      end
      if (len_ready) begin
        length_q <= len_total;
      end
    end
  end

  // COMMAND STATE
  typedef enum logic [2:0] {
    RC_IDLE,
    RC_LENGTH,   // waiting for a fresh length
    RC_CAPTURE,
    RC_GAP,
    RC_SHIFT,    // issuing shifts and sampling the out stream
    RC_CHECK,
    RC_HOLD,     // update on its way to the collars
    RC_ACK
  } rchain_state_e;

  typedef enum logic [1:0] {
    KIND_OPEN,
    KIND_DATA,
    KIND_FILL
  } shift_kind_e;

  rchain_state_e state_q;
  shift_kind_e kind_q;
  mg_op_e capture_op_q;
  logic open_q;
  logic error_q;
  logic ack_q;
  logic [WORD_W-1:0] rdata_q;
  logic [CHAIN_LEN_W-1:0] load_len_q;  // length of the open load
  logic [CHAIN_LEN_W-1:0] data_count_q;  // data bits shifted since the open
  logic [1:0] gap_q;

  // SHIFT ENGINE
  logic [CHAIN_LEN_W-1:0] issue_left_q;
  logic [WORD_W-1:0] tx_q;
  logic [WORD_CNT_W-1:0] rx_count_q;
  logic [WORD_W-1:0] rx_q;
  logic [MARKER_W-1:0] carry_q;
  logic [MARKER_W-1:0] window_q;
  logic chain_en_q;
  logic chain_si_q;
  logic mg_valid_q;
  mg_op_e mg_op_q;
  logic issue;
  logic shifts_done;
  logic [CHAIN_LEN_W-1:0] data_left;
  logic [CHAIN_LEN_W-1:0] word_bits;

  assign issue = state_q == RC_SHIFT && issue_left_q != '0;
  assign shifts_done = state_q == RC_SHIFT && issue_left_q == '0 && !chain_en_q;
  assign data_left = load_len_q - data_count_q;
  assign word_bits = int'(data_left) > WORD_W ? CHAIN_LEN_W'(WORD_W) : data_left;

  // out stream sampling, one cycle behind the issue
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rx_count_q <= '0;
      rx_q <= '0;
      window_q <= '0;
    end else begin
      if (state_q == RC_IDLE) begin
        rx_count_q <= '0;
        rx_q <= '0;
      end else if (chain_en_q && !boot_sel_i) begin
        rx_count_q <= rx_count_q + WORD_CNT_W'(1'b1);
        rx_q[rx_count_q[WORD_CNT_W-2:0]] <= chain_so_i;
        window_q <= {chain_so_i, window_q[MARKER_W-1:1]};
      end
    end
  end

  // COMMAND SEQUENCE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= RC_IDLE;
      kind_q <= KIND_OPEN;
      capture_op_q <= MG_NONE;
      open_q <= 1'b0;
      error_q <= 1'b0;
      ack_q <= 1'b0;
      rdata_q <= '0;
      load_len_q <= '0;
      data_count_q <= '0;
      gap_q <= '0;
      issue_left_q <= '0;
      tx_q <= '0;
      carry_q <= '0;
      chain_en_q <= 1'b0;
      chain_si_q <= 1'b0;
      mg_valid_q <= 1'b0;
      mg_op_q <= MG_NONE;
    end else begin
      ack_q <= 1'b0;
      mg_valid_q <= 1'b0;
      mg_op_q <= MG_NONE;
      chain_en_q <= issue;
      chain_si_q <= tx_q[0];
      if (issue) begin
        issue_left_q <= issue_left_q - CHAIN_LEN_W'(1'b1);
        tx_q <= {1'b0, tx_q[WORD_W-1:1]};
        if (kind_q != KIND_OPEN) begin
          data_count_q <= data_count_q + CHAIN_LEN_W'(1'b1);
        end
      end

      case (state_q)
        RC_IDLE: begin
          if (access.req) begin
            case (command)
              CHAIN_OPEN_ALL, CHAIN_OPEN_NEW, CHAIN_OPEN: begin
                capture_op_q <= command == CHAIN_OPEN_ALL ? MG_CAPTURE_ALL :
                                command == CHAIN_OPEN_NEW ? MG_CAPTURE_NEW : MG_NONE;
                open_q <= 1'b0;
                error_q <= 1'b0;
                state_q <= RC_LENGTH;
              end
              CHAIN_SHIFT: begin
                if (open_q) begin
                  kind_q <= KIND_DATA;
                  issue_left_q <= word_bits;
                  tx_q <= access.wdata;
                  state_q <= RC_SHIFT;
                end else begin
                  rdata_q <= '0;
                  state_q <= RC_ACK;
                end
              end
              CHAIN_UPDATE: begin
                if (open_q) begin
                  kind_q <= KIND_FILL;
                  issue_left_q <= data_left;
                  tx_q <= '0;
                  state_q <= RC_SHIFT;
                end else begin
                  error_q <= 1'b1;
                  state_q <= RC_ACK;
                end
              end
              default: begin
                open_q  <= 1'b0;
                state_q <= RC_ACK;
              end
            endcase
          end
        end

        RC_LENGTH: begin
          if (len_ready) begin
            load_len_q <= len_total;
            data_count_q <= '0;
            state_q <= capture_op_q == MG_NONE ? RC_GAP : RC_CAPTURE;
            gap_q <= '0;
          end
        end

        RC_CAPTURE: begin
          mg_valid_q <= 1'b1;
          mg_op_q <= capture_op_q;
          gap_q <= 2'(CAPTURE_GAP);
          state_q <= RC_GAP;
        end

        RC_GAP: begin
          gap_q <= gap_q - 2'd1;
          if (gap_q == '0) begin
            kind_q <= KIND_OPEN;
            issue_left_q <= CHAIN_LEN_W'(MARKER_W);
            tx_q <= WORD_W'(CHAIN_MARKER);
            state_q <= RC_SHIFT;
          end
        end

        RC_SHIFT: begin
          if (shifts_done) begin
            case (kind_q)
              KIND_OPEN: begin
                carry_q <= rx_q[MARKER_W-1:0];
                open_q  <= 1'b1;
                state_q <= RC_ACK;
              end
              KIND_DATA: begin
                rdata_q <= {rx_q[MARKER_W-1:0], carry_q};
                carry_q <= rx_q[WORD_W-1:MARKER_W];
                state_q <= RC_ACK;
              end
              default: state_q <= RC_CHECK;
            endcase
          end
        end

        RC_CHECK: begin
          // The old contents have left the chain and the marker must follow them exactly.
          if (window_q == CHAIN_MARKER) begin
            mg_valid_q <= 1'b1;
            mg_op_q <= MG_UPDATE;
            gap_q <= 2'(CAPTURE_GAP);
            state_q <= RC_HOLD;
          end else begin
            error_q <= 1'b1;
            state_q <= RC_ACK;
          end
          open_q <= 1'b0;
        end

        // The update takes effect in the collars when busy drops, so the
        // next command or group sees the new repair state.
        RC_HOLD: begin
          gap_q <= gap_q - 2'd1;
          if (gap_q == '0) begin
            state_q <= RC_ACK;
          end
        end

        RC_ACK: begin
          ack_q   <= 1'b1;
          state_q <= RC_IDLE;
        end

        default: state_q <= RC_IDLE;
      endcase
    end
  end

  assign len_restart = state_q == RC_IDLE && access.req && (command == CHAIN_OPEN_ALL
      || command == CHAIN_OPEN_NEW || command == CHAIN_OPEN);

  // OUTPUTS
  // The loader path bypasses the register sequence bit by bit. It is not yet
  // driven inside the cluster.
  assign chain_en_o = boot_sel_i ? boot_en_i : chain_en_q;
  assign chain_si_o = boot_sel_i ? boot_si_i : chain_si_q;
  assign boot_so_o = chain_so_i;
  assign mg_valid_o = mg_valid_q;
  assign mg_op_o = mg_op_q;

  assign access.busy = !rst_n || state_q != RC_IDLE;
  assign access.ack = ack_q;
  assign access.rdata = rdata_q;
  assign access.open = open_q;
  assign access.error = error_q;
  assign access.length = length_q;

endmodule
