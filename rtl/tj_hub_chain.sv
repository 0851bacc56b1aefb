// Register access to one cluster's repair chain, run from the hub over the link.
module tj_hub_chain
  import tj_pkg::*;
#(
    parameter int N_MEMS = 4,
    parameter logic [MAX_MEMS*TYPE_W-1:0] TYPE_MAP = '0  // type of memory m at [m*4 +: 4]
) (
    input logic                               clk,
    input logic                               rst_n,
          tj_chain_if.rchain                  access,
          tj_chain_port_if.master             port,
    input type_entry_t            [TYPES-1:0] type_table_i,
    input logic                               taken_i        // the loader or the fuse controller owns the chain
);

  localparam int WORD_W = APB_DATA_W;
  localparam int WORD_CNT_W = $clog2(WORD_W + 1);
  localparam int LAST_MEM = N_MEMS - 1;
  localparam logic [MAX_MEMS-1:0][TYPE_W-1:0] MEM_TYPES = TYPE_MAP;

  if (N_MEMS < 1 || N_MEMS > MAX_MEMS) begin : g_bad_mems
    $error("tj_hub_chain: N_MEMS %0d out of range", N_MEMS);
  end

  // CHAIN LENGTH
  // One memory per cycle, round and round. An open restarts the sum and waits
  // for a whole fresh pass, so a type table write is always seen.
  logic [  MEM_IDX_W-1:0] len_mem_q;
  logic                   seg_valid_q;
  logic                   seg_first_q;
  logic                   seg_last_q;
  logic [  SEG_LEN_W-1:0] seg_q;
  logic [CHAIN_LEN_W-1:0] len_acc_q;
  logic [CHAIN_LEN_W-1:0] length_q;
  logic [CHAIN_LEN_W-1:0] len_total;
  logic                   len_ready;
  logic                   len_restart;
  logic [     TYPE_W-1:0] len_type;

  assign len_type  = MEM_TYPES[len_mem_q];
  assign len_total = (seg_first_q ? '0 : len_acc_q) + CHAIN_LEN_W'(seg_q);
  assign len_ready = seg_valid_q && seg_last_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      len_mem_q   <= '0;
      seg_valid_q <= 1'b0;
      seg_first_q <= 1'b0;
      seg_last_q  <= 1'b0;
      seg_q       <= '0;
      len_acc_q   <= '0;
      length_q    <= '0;
    end else begin
      if (len_restart) begin
        len_mem_q   <= '0;
        seg_valid_q <= 1'b0;
      end else begin
        len_mem_q   <= int'(len_mem_q) == LAST_MEM ? '0 : len_mem_q + MEM_IDX_W'(1'b1);
        seg_valid_q <= 1'b1;
        seg_first_q <= len_mem_q == '0;
        seg_last_q  <= int'(len_mem_q) == LAST_MEM;
        seg_q       <= seg_len_of(type_table_i[len_type]);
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
    CE_IDLE,
    CE_LENGTH,  // waiting for a fresh length
    CE_CMD,     // link command on its way, waiting for the answer
    CE_SHIFT,   // issuing shifts and collecting the bits that leave
    CE_GAP,     // one cycle between the last shift and UPDATE
    CE_ACK
  } engine_state_e;

  typedef enum logic [1:0] {
    KIND_MARKER,
    KIND_DATA,
    KIND_FILL
  } shift_kind_e;

  engine_state_e                   state_q;
  shift_kind_e                     kind_q;
  link_chain_e                     link_cmd_q;
  logic                            cmd_req_q;
  logic                            open_q;
  logic                            error_q;
  logic                            ack_q;
  logic                            link_error_q;
  logic          [     WORD_W-1:0] rdata_q;
  logic          [CHAIN_LEN_W-1:0] load_len_q;  // length of the open load
  logic          [CHAIN_LEN_W-1:0] data_count_q;  // data bits shifted since the open

  // SHIFT ENGINE
  logic          [CHAIN_LEN_W-1:0] issue_left_q;
  logic          [ WORD_CNT_W-1:0] expect_q;  // bits still to come back
  logic          [     WORD_W-1:0] tx_q;
  logic          [ WORD_CNT_W-1:0] rx_count_q;
  logic          [     WORD_W-1:0] rx_q;
  logic          [   MARKER_W-1:0] carry_q;
  logic                            issue;
  logic                            collect;
  logic                            shifts_done;
  logic          [CHAIN_LEN_W-1:0] data_left;
  logic          [CHAIN_LEN_W-1:0] word_bits;
  logic                            lost;
  logic                            issued_q;  // a shift left in the last cycle

  assign issue = state_q == CE_SHIFT && issue_left_q != '0 && !issued_q;
  assign collect = state_q == CE_SHIFT && kind_q != KIND_FILL && port.out_valid;
  assign shifts_done = state_q == CE_SHIFT && issue_left_q == '0 && (kind_q == KIND_FILL || expect_q == '0);
  assign data_left = load_len_q - data_count_q;
  assign word_bits = int'(data_left) > WORD_W ? CHAIN_LEN_W'(WORD_W) : data_left;
  assign lost = !port.ready && state_q != CE_IDLE && state_q != CE_ACK;

  // one idle cycle after every shift
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issued_q <= 1'b0;
    end else begin
      issued_q <= issue;
    end
  end

  // bits that left the chain, in shift order
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rx_count_q <= '0;
      rx_q       <= '0;
    end else if (state_q == CE_IDLE) begin
      rx_count_q <= '0;
      rx_q       <= '0;
    end else if (collect) begin
      rx_count_q <= rx_count_q + WORD_CNT_W'(1'b1);
      rx_q[rx_count_q[WORD_CNT_W-2:0]] <= port.out_data;
    end
  end

  // COMMAND SEQUENCE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q      <= CE_IDLE;
      kind_q       <= KIND_MARKER;
      link_cmd_q   <= LCH_CLOSE;
      cmd_req_q    <= 1'b0;
      open_q       <= 1'b0;
      error_q      <= 1'b0;
      ack_q        <= 1'b0;
      link_error_q <= 1'b0;
      rdata_q      <= '0;
      load_len_q   <= '0;
      data_count_q <= '0;
      issue_left_q <= '0;
      expect_q     <= '0;
      tx_q         <= '0;
      carry_q      <= '0;
    end else begin
      ack_q     <= 1'b0;
      cmd_req_q <= 1'b0;
      if (issue) begin
        issue_left_q <= issue_left_q - CHAIN_LEN_W'(1'b1);
        tx_q <= {1'b0, tx_q[WORD_W-1:1]};
        if (kind_q != KIND_MARKER) begin
          data_count_q <= data_count_q + CHAIN_LEN_W'(1'b1);
        end
      end
      if (collect) begin
        expect_q <= expect_q - WORD_CNT_W'(1'b1);
      end

      unique case (state_q)
        CE_IDLE: begin
          link_error_q <= 1'b0;
          if (!port.ready || taken_i) begin
            open_q <= 1'b0;
          end
          if (access.req) begin
            unique case (access.cmd)
              CHAIN_OPEN_ALL, CHAIN_OPEN_NEW, CHAIN_OPEN: begin
                link_cmd_q <= access.cmd == CHAIN_OPEN_ALL ? LCH_OPEN_ALL :
                              access.cmd == CHAIN_OPEN_NEW ? LCH_OPEN_NEW : LCH_OPEN;
                open_q <= 1'b0;
                error_q <= 1'b0;
                state_q <= CE_LENGTH;
              end
              CHAIN_SHIFT: begin
                if (open_q) begin
                  kind_q       <= KIND_DATA;
                  issue_left_q <= word_bits;
                  expect_q     <= WORD_CNT_W'(word_bits);
                  tx_q         <= access.wdata;
                  state_q      <= CE_SHIFT;
                end else begin
                  rdata_q <= '0;
                  state_q <= CE_ACK;
                end
              end
              CHAIN_UPDATE: begin
                if (open_q) begin
                  kind_q       <= KIND_FILL;
                  issue_left_q <= data_left;
                  expect_q     <= '0;
                  tx_q         <= '0;
                  state_q      <= CE_SHIFT;
                end else begin
                  error_q <= 1'b1;
                  state_q <= CE_ACK;
                end
              end
              default: begin
                open_q     <= 1'b0;
                link_cmd_q <= LCH_CLOSE;
                cmd_req_q  <= 1'b1;
                state_q    <= CE_CMD;
              end
            endcase
          end
        end

        CE_LENGTH: begin
          if (len_ready) begin
            load_len_q   <= len_total;
            data_count_q <= '0;
            cmd_req_q    <= 1'b1;
            state_q      <= CE_CMD;
          end
        end

        CE_CMD: begin
          if (port.cmd_ack) begin
            unique case (link_cmd_q)
              LCH_UPDATE: begin
                error_q <= !port.cmd_marker_ok;
                state_q <= CE_ACK;
              end
              LCH_CLOSE: state_q <= CE_ACK;
              // A failed length check still opens the chain, so the captured
              // bits can be read, and only sets the error.
              default: begin
                if (port.cmd_refused) begin
                  error_q <= 1'b1;
                  state_q <= CE_ACK;
                end else begin
                  error_q      <= !port.cmd_marker_ok;
                  kind_q       <= KIND_MARKER;
                  issue_left_q <= CHAIN_LEN_W'(MARKER_W);
                  expect_q     <= WORD_CNT_W'(MARKER_W);
                  tx_q         <= WORD_W'(CHAIN_MARKER);
                  state_q      <= CE_SHIFT;
                end
              end
            endcase
          end
        end

        CE_SHIFT: begin
          if (shifts_done) begin
            unique case (kind_q)
              KIND_MARKER: begin
                carry_q <= rx_q[MARKER_W-1:0];
                open_q  <= 1'b1;
                state_q <= CE_ACK;
              end
              KIND_DATA: begin
                rdata_q <= {rx_q[MARKER_W-1:0], carry_q};
                carry_q <= rx_q[WORD_W-1:MARKER_W];
                state_q <= CE_ACK;
              end
              default: begin
                open_q  <= 1'b0;
                state_q <= CE_GAP;
              end
            endcase
          end
        end

        // The cluster must count the last shift before the UPDATE reaches it.
        CE_GAP: begin
          link_cmd_q <= LCH_UPDATE;
          cmd_req_q  <= 1'b1;
          state_q    <= CE_CMD;
        end

        CE_ACK: begin
          ack_q   <= 1'b1;
          state_q <= CE_IDLE;
        end

        default: state_q <= CE_IDLE;
      endcase

      // A lost link ends the command at once, and the cluster has dropped its
      // chain. A command due in the next cycle is not sent.
      if (lost) begin
        cmd_req_q    <= 1'b0;
        open_q       <= 1'b0;
        link_error_q <= 1'b1;
        issue_left_q <= '0;
        state_q      <= CE_ACK;
      end
    end
  end

  assign len_restart = state_q == CE_IDLE && access.req && (access.cmd == CHAIN_OPEN_ALL ||
      access.cmd == CHAIN_OPEN_NEW || access.cmd == CHAIN_OPEN);

  // OUTPUTS
  assign port.cmd_req = cmd_req_q;
  assign port.cmd = link_cmd_q;
  assign port.cmd_length = load_len_q;
  assign port.release_req = 1'b0;
  assign port.shift = issue;
  assign port.shift_data = tx_q[0];

  assign access.busy = state_q != CE_IDLE;
  assign access.ack = ack_q;
  assign access.link_error = link_error_q;
  assign access.rdata = rdata_q;
  assign access.open = open_q;
  assign access.error = error_q;
  assign access.length = length_q;

endmodule
