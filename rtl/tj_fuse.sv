// Fuse controller: program passes, loader reads and the fuse and boot registers.
module tj_fuse
  import tj_pkg::*;
  import tj_fuse_pkg::*;
#(
    parameter int N_CLUSTERS = 2,
    parameter int N_MEMS = 4,
    parameter logic [MAX_CLUSTERS*MAX_MEMS*TYPE_W-1:0] TYPE_MAP = '0
) (
    input  logic                               clk,
    input  logic                               rst_n,
    // eFuse
    output logic                               fuse_rd_o,
    output logic                   [      6:0] fuse_raddr_o,
    input  logic                   [     31:0] fuse_rdata_i,
    output logic                               fuse_pgm_o,
    output logic                   [     11:0] fuse_paddr_o,
    // units
           tj_regacc_if.regs                   regs,
           tj_fuse_rd_if.fuse                  boot_rd,
           tj_chain_port_if.master             chain        [N_CLUSTERS],
    input  type_entry_t            [TYPES-1:0] type_table_i,
    input  logic                               run_busy_i,
    input  logic                               boot_busy_i,
    input  logic                   [N_CLUSTERS-1:0] chain_open_i,  // per cluster: an APB or REGACC load is open
    input  logic                   [     63:0] boot_status_i,
    output logic                               busy_o,
    output logic                               err_valid_o,
    output error_e                             err_code_o
);

  // CHAIN PORTS
  // Every chain output stays zero while no pass runs, because the hub then
  // gives the ports to another master.
  logic        [N_CLUSTERS-1:0]                  cmd_req;
  link_chain_e                                   cmd;
  logic        [N_CLUSTERS-1:0][CHAIN_LEN_W-1:0] cmd_length;
  logic        [N_CLUSTERS-1:0]                  cmd_busy;
  logic        [N_CLUSTERS-1:0]                  cmd_ack;
  logic        [N_CLUSTERS-1:0]                  cmd_refused;
  logic        [N_CLUSTERS-1:0]                  shift;
  logic        [N_CLUSTERS-1:0]                  shift_data;
  logic        [N_CLUSTERS-1:0]                  out_valid;
  logic        [N_CLUSTERS-1:0]                  out_data;
  logic        [N_CLUSTERS-1:0]                  ready;
  logic        [N_CLUSTERS-1:0]                  cmd_marker_ok;

  logic        [N_CLUSTERS-1:0]                  port_cmd_req;
  link_chain_e                                   port_cmd;
  logic        [N_CLUSTERS-1:0][CHAIN_LEN_W-1:0] port_cmd_length;
  logic        [N_CLUSTERS-1:0]                  port_shift;
  logic        [N_CLUSTERS-1:0]                  port_shift_data;

  assign port_cmd_req    = busy_o ? cmd_req : '0;
  assign port_cmd        = busy_o ? cmd : LCH_OPEN_ALL;
  assign port_cmd_length = busy_o ? cmd_length : '0;
  assign port_shift      = busy_o ? shift : '0;
  assign port_shift_data = busy_o ? shift_data : '0;

  for (genvar c = 0; c < N_CLUSTERS; c++) begin : g_chain
    assign chain[c].cmd_req     = port_cmd_req[c];
    assign chain[c].cmd         = port_cmd;
    assign chain[c].cmd_length  = port_cmd_length[c];
    assign chain[c].release_req = 1'b0;
    assign chain[c].shift       = port_shift[c];
    assign chain[c].shift_data  = port_shift_data[c];
    assign cmd_busy[c]          = chain[c].cmd_busy;
    assign cmd_ack[c]           = chain[c].cmd_ack;
    assign cmd_refused[c]       = chain[c].cmd_refused;
    assign cmd_marker_ok[c]     = chain[c].cmd_marker_ok;
    assign out_valid[c]         = chain[c].out_valid;
    assign out_data[c]          = chain[c].out_data;
    assign ready[c]             = chain[c].ready;
  end

  // UNIT WIRING
  logic                      start;
  logic   [     PULSE_W-1:0] pulse_width;
  logic                      armed;
  logic                      finished;
  logic                      pass_error;
  logic                      refused;
  logic                      commit_lost;
  logic   [  PASS_CNT_W-1:0] passes;
  logic   [ REC_TOTAL_W-1:0] records;
  logic   [ FUSE_ADDR_W-1:0] next_free;
  logic                      seq_err_valid;
  error_e                    seq_err_code;

  logic                      walk_rd_req;
  logic   [FUSE_WADDR_W-1:0] walk_rd_addr;
  logic                      write_rd_req;
  logic   [FUSE_WADDR_W-1:0] write_rd_addr;
  logic                      rd_ack;
  logic   [ FUSE_WORD_W-1:0] rd_data;
  logic                      pgm_req;
  logic   [FUSE_BADDR_W-1:0] pgm_addr;
  logic                      pgm_done;

  logic                      chain_open;
  logic                      chain_deliver;
  logic                      chain_commit;
  logic                      chain_done;
  logic                      chain_marker_ok;
  logic                      chain_link_lost;
  logic                      chain_watch;
  logic   [ REC_TOTAL_W-1:0] chain_count;
  logic                      rec_end;
  logic   [    RECORD_W-1:0] rec;
  logic                      rec_valid;
  logic                      rec_ready;

  logic                      write_clear;
  logic                      write_start;
  logic   [ FUSE_ADDR_W-1:0] write_addr;
  logic   [     COUNT_W-1:0] write_count;
  logic                      header_done;
  logic                      header_ok;
  logic                      write_done;
  logic                      write_mismatch;
  logic                      bit_error;
  logic   [FUSE_BADDR_W-1:0] err_addr;
  logic                      err_addr_valid;
  logic   [ ERR_COUNT_W-1:0] err_count;

  // REGISTERS
  tj_fuse_regs u_regs (
      .clk             (clk),
      .rst_n           (rst_n),
      .regs            (regs),
      .run_busy_i      (run_busy_i),
      .boot_busy_i     (boot_busy_i),
      .links_ready_i   (ready == '1),
      .chain_open_i    (chain_open_i != '0),
      .boot_status_i   (boot_status_i),
      .start_o         (start),
      .pulse_width_o   (pulse_width),
      .pass_busy_i     (busy_o),
      .finished_i      (finished),
      .error_i         (pass_error),
      .refused_i       (refused),
      .commit_lost_i   (commit_lost),
      .passes_i        (passes),
      .records_i       (records),
      .next_free_i     (next_free),
      .err_addr_i      (err_addr),
      .err_addr_valid_i(err_addr_valid),
      .err_count_i     (err_count),
      .seq_err_valid_i (seq_err_valid),
      .seq_err_code_i  (seq_err_code),
      .bit_error_i     (bit_error),
      .err_valid_o     (err_valid_o),
      .err_code_o      (err_code_o)
  );

  // SEQUENCE
  tj_fuse_seq u_seq (
      .clk               (clk),
      .rst_n             (rst_n),
      .start_i           (start),
      .busy_o            (busy_o),
      .armed_o           (armed),
      .finished_o        (finished),
      .error_o           (pass_error),
      .refused_o         (refused),
      .commit_lost_o     (commit_lost),
      .passes_o          (passes),
      .records_o         (records),
      .next_free_o       (next_free),
      .err_valid_o       (seq_err_valid),
      .err_code_o        (seq_err_code),
      .rd_req_o          (walk_rd_req),
      .rd_addr_o         (walk_rd_addr),
      .rd_ack_i          (rd_ack),
      .rd_data_i         (rd_data),
      .chain_open_o      (chain_open),
      .chain_deliver_o   (chain_deliver),
      .chain_commit_o    (chain_commit),
      .chain_done_i      (chain_done),
      .chain_marker_ok_i (chain_marker_ok),
      .chain_link_lost_i (chain_link_lost),
      .chain_watch_i     (chain_watch),
      .links_ready_i     (ready == '1),
      .chain_count_i     (chain_count),
      .write_clear_o     (write_clear),
      .write_start_o     (write_start),
      .write_addr_o      (write_addr),
      .write_count_o     (write_count),
      .header_done_i     (header_done),
      .header_ok_i       (header_ok),
      .write_done_i      (write_done),
      .write_mismatch_i  (write_mismatch),
      .write_bit_errors_i(err_count != '0)
  );

  // CHAIN READ-OUT
  tj_fuse_chain #(
      .N_CLUSTERS(N_CLUSTERS),
      .N_MEMS    (N_MEMS),
      .TYPE_MAP  (TYPE_MAP)
  ) u_chain (
      .clk            (clk),
      .rst_n          (rst_n),
      .open_i         (chain_open),
      .deliver_i      (chain_deliver),
      .commit_i       (chain_commit),
      .done_o         (chain_done),
      .marker_ok_o    (chain_marker_ok),
      .link_lost_o    (chain_link_lost),
      .watch_o        (chain_watch),
      .rec_end_o      (rec_end),
      .rec_o          (rec),
      .rec_valid_o    (rec_valid),
      .rec_ready_i    (rec_ready),
      .count_o        (chain_count),
      .type_table_i   (type_table_i),
      .cmd_req_o      (cmd_req),
      .cmd_o          (cmd),
      .cmd_length_o   (cmd_length),
      .cmd_busy_i     (cmd_busy),
      .cmd_ack_i      (cmd_ack),
      .cmd_refused_i  (cmd_refused),
      .cmd_marker_ok_i(cmd_marker_ok),
      .shift_o        (shift),
      .shift_data_o   (shift_data),
      .out_valid_i    (out_valid),
      .out_data_i     (out_data),
      .ready_i        (ready)
  );

  // BIT WRITER
  tj_fuse_write u_write (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear_i         (write_clear),
      .start_i         (write_start),
      .start_addr_i    (write_addr),
      .count_i         (write_count),
      .header_done_o   (header_done),
      .header_ok_o     (header_ok),
      .done_o          (write_done),
      .mismatch_o      (write_mismatch),
      .rec_i           (rec),
      .rec_valid_i     (rec_valid),
      .rec_ready_o     (rec_ready),
      .rec_end_i       (rec_end),
      .chain_ok_i      (chain_marker_ok && !chain_link_lost),
      .bit_error_o     (bit_error),
      .err_addr_o      (err_addr),
      .err_addr_valid_o(err_addr_valid),
      .err_count_o     (err_count),
      .rd_req_o        (write_rd_req),
      .rd_addr_o       (write_rd_addr),
      .rd_ack_i        (rd_ack),
      .rd_data_i       (rd_data),
      .pgm_req_o       (pgm_req),
      .pgm_addr_o      (pgm_addr),
      .pgm_done_i      (pgm_done)
  );

  // FUSE PINS
  // The walk and the writer never read at the same time.
  tj_fuse_port u_port (
      .clk         (clk),
      .rst_n       (rst_n),
      .pass_busy_i (busy_o),
      .armed_i     (armed),
      .rd_req_i    (walk_rd_req || write_rd_req),
      .rd_addr_i   (walk_rd_req ? walk_rd_addr : write_rd_addr),
      .rd_ack_o    (rd_ack),
      .rd_data_o   (rd_data),
      .boot_req_i  (boot_rd.req),
      .boot_addr_i (boot_rd.addr),
      .boot_busy_o (boot_rd.busy),
      .boot_ack_o  (boot_rd.ack),
      .boot_data_o (boot_rd.data),
      .pgm_req_i   (pgm_req),
      .pgm_addr_i  (pgm_addr),
      .pgm_width_i (pulse_width),
      .pgm_done_o  (pgm_done),
      .fuse_rd_o   (fuse_rd_o),
      .fuse_raddr_o(fuse_raddr_o),
      .fuse_rdata_i(fuse_rdata_i),
      .fuse_pgm_o  (fuse_pgm_o),
      .fuse_paddr_o(fuse_paddr_o)
  );

endmodule
