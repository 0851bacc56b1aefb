// Bound assertions of the loader's fuse reads and chain ports.
module tj_boot_chk
  import tj_pkg::*;
#(
    parameter int N_CLUSTERS = 2,
    parameter int N_MEMS = 4,
    parameter logic [MAX_CLUSTERS*MAX_MEMS*TYPE_W-1:0] TYPE_MAP = '0
) (
    input logic                                          clk,
    input logic                                          rst_n,
    input logic                                          fuse_req,
    input logic                                          fuse_busy,
    input logic                                          fuse_ack,
    input logic                                          busy_o,
    input logic                                          done_o,
    input link_chain_e [N_CLUSTERS-1:0]                  command,
    input logic                                          retry_q,
    input logic                                          started,
    input logic        [N_CLUSTERS-1:0]                  late,
    input logic        [N_CLUSTERS-1:0]                  link_ready,
    input logic        [N_CLUSTERS-1:0]                  cmd_req,
    input logic        [N_CLUSTERS-1:0]                  cmd_busy,
    input logic        [N_CLUSTERS-1:0]                  cmd_ack,
    input logic        [N_CLUSTERS-1:0]                  cmd_refused,
    input logic        [N_CLUSTERS-1:0]                  cmd_marker_ok,
    input logic        [N_CLUSTERS-1:0]                  release_req,
    input logic        [N_CLUSTERS-1:0]                  release_sent,
    input logic        [N_CLUSTERS-1:0]                  chain_err,
    input logic        [N_CLUSTERS-1:0]                  shift,
    input logic        [N_CLUSTERS-1:0]                  shift_data,
    // Only the geometry fields of the table are checked.
    /* verilator lint_off UNUSEDSIGNAL */
    input type_entry_t [     TYPES-1:0]                  type_table_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        [N_CLUSTERS-1:0][CHAIN_LEN_W-1:0] chain_len
);

  // PORT VIEW
  // Open chains and found markers as the command answers show them, kept
  // apart from the loader's own flags.
  logic read_out_q;
  logic [N_CLUSTERS-1:0] asked_q;
  logic [N_CLUSTERS-1:0] open_q;
  logic [N_CLUSTERS-1:0] found_q;
  logic [N_CLUSTERS-1:0] failed_q;  // an update answered without the marker
  logic [N_CLUSTERS-1:0] paced_q;  // opened with LCH_OPEN_PACED
  link_chain_e [N_CLUSTERS-1:0] asked_cmd_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_out_q <= 1'b0;
      asked_q <= '0;
      open_q <= '0;
      found_q <= '0;
      failed_q <= '0;
      paced_q <= '0;
      asked_cmd_q <= '{default: LCH_OPEN_ALL};
    end else begin
      if (fuse_req) begin
        read_out_q <= 1'b1;
      end else if (fuse_ack) begin
        read_out_q <= 1'b0;
      end
      for (int c = 0; c < N_CLUSTERS; c++) begin
        if (cmd_req[c]) begin
          asked_q[c] <= 1'b1;
          asked_cmd_q[c] <= command[c];
          if (command[c] inside {LCH_UPDATE, LCH_CLOSE}) begin
            open_q[c] <= 1'b0;
          end
          if (command[c] inside {LCH_OPEN, LCH_OPEN_PACED}) begin
            paced_q[c] <= command[c] == LCH_OPEN_PACED;
          end
        end else if (!link_ready[c]) begin
          asked_q[c] <= 1'b0;
          open_q[c]  <= 1'b0;
        end else if (cmd_ack[c] && asked_q[c]) begin
          asked_q[c] <= 1'b0;
          if (asked_cmd_q[c] inside {LCH_OPEN, LCH_OPEN_PACED} && !cmd_refused[c]) begin
            open_q[c] <= 1'b1;
          end
          if (asked_cmd_q[c] == LCH_UPDATE && cmd_marker_ok[c] && !cmd_refused[c]) begin
            found_q[c] <= 1'b1;
          end
          if (asked_cmd_q[c] == LCH_UPDATE && !cmd_marker_ok[c] && !cmd_refused[c]) begin
            failed_q[c] <= 1'b1;
          end
        end
      end
    end
  end

  // MARKER FIRST
  // The stuck enable guarantee of every OPEN needs the marker as the first 16
  // bits of the load.
  logic [N_CLUSTERS-1:0][$clog2(MARKER_W+1)-1:0] marker_at_q;

  always_ff @(posedge clk) begin
    for (int c = 0; c < N_CLUSTERS; c++) begin
      if (!rst_n || cmd_req[c]) begin
        marker_at_q[c] <= '0;
      end else if (shift[c] && int'(marker_at_q[c]) < MARKER_W) begin
        marker_at_q[c] <= marker_at_q[c] + 1'b1;
      end
    end
  end

  for (genvar c = 0; c < N_CLUSTERS; c++) begin : g_marker
    a_marker_first :
    assert property (@(posedge clk) disable iff (!rst_n)
        shift[c] && int'(marker_at_q[c]) < MARKER_W |-> shift_data[c] == CHAIN_MARKER[marker_at_q[c][3:0]]);
  end

  // FUSE READS
  a_one_read :
  assert property (@(posedge clk) disable iff (!rst_n) fuse_req |-> !read_out_q && !fuse_busy);

  // CHAIN PORTS
  a_idle_unowned :
  assert property (@(posedge clk) disable iff (!rst_n)
      !busy_o |-> cmd_req == '0 && shift == '0 && shift_data == '0 && release_req == '0);

  a_shift_open :
  assert property (@(posedge clk) disable iff (!rst_n) (shift & ~open_q) == '0);

  a_request_free :
  assert property (@(posedge clk) disable iff (!rst_n) (cmd_req & (cmd_busy | asked_q)) == '0);

  for (genvar c = 0; c < N_CLUSTERS; c++) begin : g_command
    a_command_kind :
    assert property (@(posedge clk) disable iff (!rst_n)
        cmd_req[c] |-> command[c] inside {LCH_OPEN_PACED, LCH_OPEN, LCH_UPDATE, LCH_CLOSE});

    // The first load is paced, and a second load runs a length check,
    // because its shifts may pause.
    a_first_paced :
    assert property (@(posedge clk) disable iff (!rst_n)
        cmd_req[c] && command[c] inside {LCH_OPEN, LCH_OPEN_PACED}
        |-> (command[c] == LCH_OPEN) == retry_q);

    // A chain that missed a record is never updated with that load.
    a_late_not_updated :
    assert property (@(posedge clk) disable iff (!rst_n)
        cmd_req[c] && command[c] == LCH_UPDATE |-> !late[c]);

    // A chain that kept its pace and failed its update is faulty and is
    // never loaded again.
    a_no_reload_faulty :
    assert property (@(posedge clk) disable iff (!rst_n)
        cmd_req[c] && command[c] == LCH_OPEN |-> !failed_q[c]);
  end

  // PACE
  // Once a paced load starts, each open paced chain shifts exactly every
  // other cycle until its marker and data are in.
  logic [N_CLUSTERS-1:0] gap_q;  // the last cycle had a shift

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gap_q <= '0;
    end else begin
      gap_q <= shift;
    end
  end

  for (genvar c = 0; c < N_CLUSTERS; c++) begin : g_pace
    a_never_back_to_back :
    assert property (@(posedge clk) disable iff (!rst_n) !(shift[c] && gap_q[c]));

    // Only the first load is paced, and its shifts come after the start.
    a_paced_first :
    assert property (@(posedge clk) disable iff (!rst_n) shift[c] && paced_q[c] |-> !retry_q);
  end

  // CHAIN LENGTH
  // Written out from the row entry width 1 + rb + row_seg_bits rather than
  // taken from the package, so a layout that still counts rb + 1 is caught.
  function automatic int own_chain_len(int cluster);
    int total = 0;
    for (int m = 0; m < N_MEMS; m++) begin
      logic [TYPE_W-1:0] mem_type;
      int segment;
      mem_type = TYPE_MAP[(cluster*MAX_MEMS+m)*TYPE_W+:TYPE_W];
      segment = int'(type_table_i[mem_type].spare_rows) * (1 + int'(type_table_i[mem_type].addr_bits) -
          int'(type_table_i[mem_type].col_bits) + int'(type_table_i[mem_type].row_seg_bits)) +
          int'(type_table_i[mem_type].spare_cols) * COL_ENTRY_W;
      total += segment == 0 ? 1 : segment;
    end
    return total;
  endfunction

  // shifts since the last command, marker included
  logic [N_CLUSTERS-1:0][CHAIN_LEN_W:0] shifts_q;

  always_ff @(posedge clk) begin
    for (int c = 0; c < N_CLUSTERS; c++) begin
      if (!rst_n || cmd_req[c]) begin
        shifts_q[c] <= '0;
      end else if (shift[c]) begin
        shifts_q[c] <= shifts_q[c] + 1'b1;
      end
    end
  end

  for (genvar c = 0; c < N_CLUSTERS; c++) begin : g_length
    a_open_length :
    assert property (@(posedge clk) disable iff (!rst_n)
        cmd_req[c] && command[c] inside {LCH_OPEN, LCH_OPEN_PACED}
        |-> int'(chain_len[c]) == own_chain_len(c))
    else $error("tj_boot_chk: cluster %0d opened with length %0d, its types give %0d", c, chain_len[c],
                own_chain_len(c));

    // Every field of the walk has the width the length counts.
    a_update_shifts :
    assert property (@(posedge clk) disable iff (!rst_n)
        cmd_req[c] && command[c] == LCH_UPDATE && open_q[c]
        |-> int'(shifts_q[c]) == MARKER_W + int'(chain_len[c]))
    else $error("tj_boot_chk: cluster %0d updated after %0d shifts, chain %0d plus marker", c, shifts_q[c],
                chain_len[c]);
  end

  a_shift_started :
  assert property (@(posedge clk) disable iff (!rst_n) shift != '0 |-> started);

  a_release_found :
  assert property (@(posedge clk) disable iff (!rst_n) (release_req & ~found_q) == '0);

  // RELEASE OUTCOME
  // Each cluster ends the boot either released, its DN_RELEASE sent while
  // its link was ready, or failed with its BOOT_CHAIN_ERR bit, never both
  // and never neither.
  logic requested_q;
  logic [N_CLUSTERS-1:0] owed_q;
  logic [N_CLUSTERS-1:0] released_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      requested_q <= 1'b0;
      owed_q <= '0;
      released_q <= '0;
    end else begin
      requested_q <= requested_q || release_req != '0;
      owed_q <= (owed_q & ~release_sent & link_ready) | release_req;
      released_q <= released_q | (owed_q & release_sent & link_ready);
    end
  end

  a_release_once :
  assert property (@(posedge clk) disable iff (!rst_n) release_req != '0 |-> !requested_q);

  a_released_or_failed :
  assert property (@(posedge clk) disable iff (!rst_n) done_o |-> (released_q ^ chain_err) == '1 && owed_q == '0);

  a_done_held :
  assert property (@(posedge clk) disable iff (!rst_n) done_o |=> done_o && !busy_o);

endmodule

bind tj_boot tj_boot_chk #(
    .N_CLUSTERS(N_CLUSTERS),
    .N_MEMS    (N_MEMS),
    .TYPE_MAP  (TYPE_MAP)
) u_boot_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .fuse_req     (fuse_rd.req),
    .fuse_busy    (fuse_rd.busy),
    .fuse_ack     (fuse_rd.ack),
    .busy_o       (busy_o),
    .done_o       (done_o),
    .command      (command),
    .retry_q      (retry_q),
    .started      (started),
    .late         (late),
    .link_ready   (link_ready),
    .cmd_req      (cmd_req),
    .cmd_busy     (cmd_busy),
    .cmd_ack      (cmd_ack),
    .cmd_refused  (cmd_refused),
    .cmd_marker_ok(cmd_marker_ok),
    .release_req  (release_req),
    .release_sent (release_sent),
    .chain_err    (chain_err_q),
    .shift        (shift),
    .shift_data   (shift_data),
    .type_table_i (type_table_i),
    .chain_len    (chain_len)
);
