// Segment network of the TAP: one SIB and one status and enable segment per cluster.
module tj_tap_net
  import tj_pkg::*;
#(
    parameter int N_CLUSTERS = 2,
    parameter int N_MEMS     = MAX_MEMS  // memories per cluster
) (
    input  logic         clk,
    input  logic         rst_n,
    // tck side, from the TAP controller
    input  logic         tck,
    input  logic         trst_n,
    input  logic         tap_reset,  // Test-Logic-Reset
    input  logic         select,     // NETWORK is the current instruction
    input  logic         capture,
    input  logic         shift,
    input  logic         update,
    input  logic         tdi,
    output logic         tdo,
    // clk side
           tj_net_if.tap net
);

  // SEGMENT LAYOUT
  // [31:0] ENABLE mask, [47:32] status, [48] stale
  localparam int SEG_W = MAX_MEMS + NET_STATUS_W + 1;

  localparam int TAG_W = 2;
  localparam logic [MAX_MEMS-1:0] PRESENT = MAX_MEMS'((64'd1 << N_MEMS) - 64'd1);
  localparam int INDEX_W = N_CLUSTERS > 1 ? $clog2(N_CLUSTERS) : 1;

  typedef logic [N_CLUSTERS-1:0][MAX_MEMS-1:0] masks_t;
  typedef logic [N_CLUSTERS-1:0][NET_STATUS_W-1:0] statuses_t;

  typedef struct packed {
    logic [TAG_W-1:0]      tag;
    logic [N_CLUSTERS-1:0] write;  // cluster c gets mask[c]
    masks_t                mask;
  } request_t;

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    statuses_t        status;
    masks_t           enable;
  } snapshot_t;

  typedef enum logic [2:0] {
    NET_IDLE,
    NET_PICK,    // next cluster to write, or the snapshot
    NET_WRITE,   // write held until wr_ack
    NET_ANSWER,  // snapshot waiting for the response crossing
    NET_RELEASE  // request word handed back to the crossing
  } net_state_e;

  // TCK SIDE STATE
  logic       [N_CLUSTERS-1:0]            sib_q;  // open SIBs
  logic       [N_CLUSTERS-1:0]            sib_shift_q;
  logic       [N_CLUSTERS-1:0][SEG_W-1:0] seg_shift_q;
  logic       [N_CLUSTERS-1:0]            scan_in;
  logic       [N_CLUSTERS-1:0]            pending_q;  // written by Update-DR, not yet sent
  masks_t                                 pending_mask_q;
  logic       [N_CLUSTERS-1:0]            in_flight_q;  // sent, snapshot not yet back
  logic                                   outstanding_q;
  logic                                   snapshot_ok_q;  // a snapshot arrived since reset or loss
  logic       [     TAG_W-1:0]            tag_q;
  logic       [N_CLUSTERS-1:0]            written;
  logic       [N_CLUSTERS-1:0]            changes;  // last write differs from the copy
  logic       [N_CLUSTERS-1:0]            stale;
  request_t                               request;

  // CROSSING SIGNALS
  logic                                   req_src_valid;
  logic                                   req_src_ready;
  logic                                   req_src_accept;
  logic                                   req_src_drop;
  logic                                   req_dst_valid;
  logic                                   req_dst_ready;
  request_t                               req_dst_data;
  logic                                   resp_src_valid;
  logic                                   resp_src_ready;
  logic                                   resp_src_peer_rst;
  logic                                   resp_dst_valid;
  snapshot_t                              snapshot;
  snapshot_t                              snapshot_now;
  logic                                   resp_match;
  logic                                   req_src_peer_rst;
  logic                                   clk_reset_q;  // clk reset already seen by the request crossing
  logic                                   clk_reset_new;

  // verilator lint_off UNUSEDSIGNAL
  // Status outputs of the crossings that this side does not need
  logic                                   req_src_done;
  logic                                   req_dst_peer_rst;
  logic                                   resp_src_done;
  logic                                   resp_src_drop;
  logic                                   resp_dst_peer_rst;
  logic                                   unused_status;
  logic                                   unused_wr_error;  // the network writes present clusters only
  // verilator lint_on UNUSEDSIGNAL

  // CLK SIDE STATE
  net_state_e                             net_state_q;
  logic       [N_CLUSTERS-1:0]            todo_q;
  logic       [   INDEX_W-1:0]            current_q;
  logic       [   INDEX_W-1:0]            next_index;

  // SHIFT PATH
  // TDI enters at the last cluster. Each SIB sits on the tdo side of its own
  // segment, so SIB 0 leaves first.
  for (genvar c = 0; c < N_CLUSTERS; c++) begin : g_scan_in
    if (c == N_CLUSTERS - 1) begin : g_first
      assign scan_in[c] = tdi;
    end else begin : g_chained
      assign scan_in[c] = sib_shift_q[c+1];
    end
  end

  always_ff @(posedge tck) begin
    for (int c = 0; c < N_CLUSTERS; c++) begin
      if (select && capture) begin
        sib_shift_q[c] <= sib_q[c];
        if (sib_q[c]) begin
          seg_shift_q[c] <= {stale[c], snapshot.status[c], snapshot.enable[c]};
        end
      end else if (select && shift) begin
        sib_shift_q[c] <= sib_q[c] ? seg_shift_q[c][0] : scan_in[c];
        if (sib_q[c]) begin
          seg_shift_q[c] <= {scan_in[c], seg_shift_q[c][SEG_W-1:1]};
        end
      end
    end
  end

  assign tdo = sib_shift_q[0];

  // WRITES AND SNAPSHOTS
  // A segment updates its mask only if its SIB was open for the whole scan.
  assign written = select && update ? sib_q : '0;

  // A write that repeats the copy's mask leaves the copy fresh, so a tester
  // polling with back-to-back scans sees STALE fall once its mask is in force.
  // Bits of absent memories read as zero and are left out.
  for (genvar c = 0; c < N_CLUSTERS; c++) begin : g_changes
    assign changes[c] = ((pending_mask_q[c] ^ snapshot.enable[c]) & PRESENT) != '0;
  end

  assign stale = (pending_q | in_flight_q) & changes | {N_CLUSTERS{!snapshot_ok_q}};
  assign resp_match = resp_dst_valid && outstanding_q && snapshot.tag == tag_q;

  // Requests run back to back while NETWORK is selected, so the segments
  // capture a snapshot at most one round trip old.
  assign req_src_valid = !outstanding_q && (select || pending_q != '0);
  assign req_src_accept = req_src_valid && req_src_ready;

  always_comb begin
    request.tag   = tag_q + 1'b1;
    request.write = pending_q;
    request.mask  = pending_mask_q;
  end

  // A clk reset reaches this side as the crossing's peer reset flag, at the
  // latest on the third tck edge after it. Writes taken before then belong to the
  // registers that the reset has cleared, so they are dropped and never made
  // after it, and the copy counts as stale until a new one arrives. The flag
  // also ends a request whose word was already acknowledged, because its copy
  // can be lost in the reset and would otherwise be waited for forever.
  assign clk_reset_new = req_src_peer_rst && !clk_reset_q;

  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      clk_reset_q <= 1'b0;
    end else begin
      clk_reset_q <= req_src_peer_rst;
    end
  end

  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      sib_q          <= '0;
      pending_q      <= '0;
      pending_mask_q <= '0;
      in_flight_q    <= '0;
      outstanding_q  <= 1'b0;
      snapshot_ok_q  <= 1'b0;
      tag_q          <= '0;
    end else if (tap_reset) begin
      // tag_q is kept so a snapshot still in flight cannot match a new request
      sib_q          <= '0;
      pending_q      <= '0;
      pending_mask_q <= '0;
      in_flight_q    <= '0;
      outstanding_q  <= 1'b0;
      snapshot_ok_q  <= 1'b0;
    end else begin
      if (req_src_accept) begin
        outstanding_q <= 1'b1;
        tag_q         <= tag_q + 1'b1;
        in_flight_q   <= pending_q;
        pending_q     <= written;
      end else begin
        pending_q <= clk_reset_new ? written : pending_q | written;
        if (resp_match) begin
          outstanding_q <= 1'b0;
          in_flight_q   <= '0;
          snapshot_ok_q <= 1'b1;
        end else if (outstanding_q && (req_src_drop || req_src_peer_rst)) begin
          outstanding_q <= 1'b0;
          in_flight_q   <= '0;
          snapshot_ok_q <= 1'b0;
        end
        if (clk_reset_new) begin
          snapshot_ok_q <= 1'b0;
        end
      end

      for (int c = 0; c < N_CLUSTERS; c++) begin
        if (written[c]) begin
          pending_mask_q[c] <= seg_shift_q[c][MAX_MEMS-1:0];
        end
      end

      if (select && update) begin
        sib_q <= sib_shift_q;
      end
    end
  end

  // CROSSINGS
  tj_handshake #(
      .DATA_W         ($bits(request_t)),
      .SRC_ASYNC_RESET(1'b1),
      .DST_ASYNC_RESET(1'b0)
  ) u_request (
      .src_clk       (tck),
      .src_rst_n     (trst_n),
      .src_valid_i   (req_src_valid),
      .src_ready_o   (req_src_ready),
      .src_data_i    (request),
      .src_done_o    (req_src_done),
      .src_drop_o    (req_src_drop),
      .src_peer_rst_o(req_src_peer_rst),
      .dst_clk       (clk),
      .dst_rst_n     (rst_n),
      .dst_valid_o   (req_dst_valid),
      .dst_ready_i   (req_dst_ready),
      .dst_data_o    (req_dst_data),
      .dst_peer_rst_o(req_dst_peer_rst)
  );

  // The snapshot is sampled when the crossing accepts it, one cycle or more
  // after the last write's acknowledge.
  always_comb begin
    snapshot_now.tag    = req_dst_data.tag;
    snapshot_now.status = net.status;
    snapshot_now.enable = net.enable;
  end

  // The destination word holds the last snapshot between arrivals, so it is
  // the tck-side copy that the segments capture.
  tj_handshake #(
      .DATA_W         ($bits(snapshot_t)),
      .SRC_ASYNC_RESET(1'b0),
      .DST_ASYNC_RESET(1'b1)
  ) u_response (
      .src_clk       (clk),
      .src_rst_n     (rst_n),
      .src_valid_i   (resp_src_valid),
      .src_ready_o   (resp_src_ready),
      .src_data_i    (snapshot_now),
      .src_done_o    (resp_src_done),
      .src_drop_o    (resp_src_drop),
      .src_peer_rst_o(resp_src_peer_rst),
      .dst_clk       (tck),
      .dst_rst_n     (trst_n),
      .dst_valid_o   (resp_dst_valid),
      .dst_ready_i   (1'b1),
      .dst_data_o    (snapshot),
      .dst_peer_rst_o(resp_dst_peer_rst)
  );

  assign unused_status = ^{req_src_done, req_src_peer_rst, req_dst_peer_rst, resp_src_done, resp_src_drop,
                           resp_dst_peer_rst};

  // CLK SIDE
  always_comb begin
    next_index = '0;
    for (int c = N_CLUSTERS - 1; c >= 0; c--) begin
      if (todo_q[c]) begin
        next_index = INDEX_W'(c);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      net_state_q <= NET_IDLE;
      todo_q      <= '0;
      current_q   <= '0;
    end else begin
      unique case (net_state_q)
        NET_IDLE: begin
          if (req_dst_valid) begin
            net_state_q <= NET_PICK;
            todo_q      <= req_dst_data.write;
          end
        end
        NET_PICK: begin
          if (todo_q == '0) begin
            net_state_q <= NET_ANSWER;
          end else begin
            net_state_q <= NET_WRITE;
            current_q   <= next_index;
          end
        end
        NET_WRITE: begin
          if (net.wr_ack) begin
            net_state_q       <= NET_PICK;
            todo_q[current_q] <= 1'b0;
          end
        end
        // With the tck side in reset the snapshot is dropped rather than held.
        NET_ANSWER: if (resp_src_ready || resp_src_peer_rst) net_state_q <= NET_RELEASE;
        NET_RELEASE: net_state_q <= NET_IDLE;
        default: net_state_q <= NET_IDLE;
      endcase
    end
  end

  assign resp_src_valid  = net_state_q == NET_ANSWER;
  assign req_dst_ready   = net_state_q == NET_RELEASE;

  assign net.wr_req      = net_state_q == NET_WRITE;
  assign net.wr_cluster  = CLUSTER_W'(32'(current_q));
  assign net.wr_mask     = req_dst_data.mask[current_q];

  assign unused_wr_error = net.wr_error;

endmodule
