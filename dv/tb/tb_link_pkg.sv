package tb_link_pkg;
  import tj_pkg::*;

  typedef struct {
    longint unsigned cycle;
    link_beat_t      beat;
  } tb_beat_t;

  typedef struct {
    longint unsigned         cycle;  // of the first beat
    int                      op;
    int                      beats;
    bit [LINK_PAYLOAD_W-1:0] payload;
  } tb_message_t;

  // BEAT LOGS
  // Message beats as delivered: downstream at the cluster's input, upstream at the hub's input.
  tb_beat_t down_log[MAX_CLUSTERS][$];
  tb_beat_t up_log[MAX_CLUSTERS][$];
  longint unsigned shift_log[MAX_CLUSTERS][$];  // cycles of downstream chain shifts
  tb_beat_t hub_log[MAX_CLUSTERS][$];  // downstream beats on the hub's pins, cluster reset or not
  bit record = 1;

  function automatic void clear_logs();
    foreach (down_log[c]) begin
      down_log[c].delete();
      up_log[c].delete();
      shift_log[c].delete();
      hub_log[c].delete();
    end
  endfunction

  function automatic void log_shift(int cluster, longint unsigned cycle);
    if (record) shift_log[cluster].push_back(cycle);
  endfunction

  function automatic void log_beat(bit up, int cluster, longint unsigned cycle, link_beat_t beat);
    tb_beat_t entry;
    if (!record) return;
    entry.cycle = cycle;
    entry.beat = beat;
    if (up) up_log[cluster].push_back(entry);
    else down_log[cluster].push_back(entry);
  endfunction

  function automatic int opcode_of(link_beat_t beat);
    return beat.first ? int'(beat.data[LINK_DATA_W-1-:LINK_OP_W]) : -1;
  endfunction

  // Messages of one log in order. A later beat joins the message before it only in the next
  // cycle, so a cut-off message keeps the beats it got and an orphan beat is left out.
  function automatic void messages(tb_beat_t log[$], ref tb_message_t out[$]);
    longint unsigned last = 0;
    out.delete();
    foreach (log[k]) begin
      tb_message_t message;
      if (log[k].beat.first) begin
        message.cycle = log[k].cycle;
        message.op = opcode_of(log[k].beat);
        message.beats = 1;
        message.payload = '0;
        message.payload[LINK_HEAD_W-1:0] = log[k].beat.data[LINK_HEAD_W-1:0];
        out.push_back(message);
      end else if (out.size() != 0 && log[k].cycle == last + 1 && out[$].beats < LINK_MAX_BEATS) begin
        message = out[$];
        message.payload[LINK_HEAD_W+LINK_BODY_W*(message.beats-1)+:LINK_BODY_W] = log[k].beat.data;
        message.beats++;
        out[$] = message;
      end
      last = log[k].cycle;
    end
  endfunction

  // HUB LINK STATE
  // Follows the start handshake at the hub's own ports: a DN_SYNC leaving the hub sets the epoch
  // it waits for, an UP_READY with that epoch arriving makes the link ready, and UP_HELLO on a
  // ready link takes it down again. A DN_SYNC leaving while the link is ready means the hub gave
  // up an owed answer after LINK_TIMEOUT and took the link down itself.
  bit ready[MAX_CLUSTERS];
  bit sync_sent[MAX_CLUSTERS];
  bit [EPOCH_W-1:0] epoch[MAX_CLUSTERS];
  longint unsigned ready_since[MAX_CLUSTERS];
  int link_losses[MAX_CLUSTERS];

  function automatic void hub_reset(int clusters);
    close_open(clusters);
    for (int c = 0; c < clusters; c++) begin
      ready[c] = 0;
      sync_sent[c] = 0;
    end
  endfunction

  int link_timeouts[MAX_CLUSTERS];
  int syncs_sent[MAX_CLUSTERS];
  // cycles of DN_ABORT and DN_SYNC on the hub's pins
  longint unsigned aborts_at[MAX_CLUSTERS][$];
  longint unsigned syncs_at[MAX_CLUSTERS][$];

  function automatic void hub_sent(int cluster, longint unsigned cycle, link_beat_t beat);
    check_payload(cluster, cycle, beat);
    if (record) begin
      tb_beat_t entry;
      entry.cycle = cycle;
      entry.beat = beat;
      hub_log[cluster].push_back(entry);
    end
    if (opcode_of(beat) == int'(DN_ABORT)) aborts_at[cluster].push_back(cycle);
    if (opcode_of(beat) != int'(DN_SYNC)) return;
    syncs_at[cluster].push_back(cycle);
    syncs_sent[cluster]++;
    if (ready[cluster]) begin
      ready[cluster] = 0;
      link_losses[cluster]++;
      link_timeouts[cluster]++;
    end
    epoch[cluster] = beat.data[EPOCH_W-1:0];
    sync_sent[cluster] = 1;
  endfunction

  function automatic void hub_received(int cluster, longint unsigned cycle, link_beat_t beat);
    int op = opcode_of(beat);
    if (op == int'(UP_READY) && sync_sent[cluster] && !ready[cluster] && beat.data[EPOCH_W-1:0] == epoch[cluster]) begin
      ready[cluster] = 1;
      ready_since[cluster] = cycle;
    end
    if (op == int'(UP_HELLO) && ready[cluster]) begin
      ready[cluster] = 0;
      sync_sent[cluster] = 0;
      link_losses[cluster]++;
    end
  endfunction

  // DOWNSTREAM PAYLOAD RULE
  // Payload bits above a message's payload width must be zero on the hub's pins. An opcode
  // the specification does not define gets width -1 and is not checked.
  localparam int FIRST_PAYLOAD_BITS = 34;  // payload bits of a first beat
  localparam int LATER_PAYLOAD_BITS = 39;  // payload bits of each later beat

  function automatic void down_format(int op, output int beats, output int width);
    beats = 1;
    width = -1;
    case (op)
      1: width = 8;  // DN_SYNC
      2, 3: begin  // DN_ELEM, DN_BG
        beats = 2;
        width = 37;
      end
      4: width = 30;  // DN_SECTIONS
      5: begin  // DN_LAUNCH
        beats = 2;
        width = 73;
      end
      6, 7, 11: width = 0;  // DN_ABORT, DN_CLEAR, DN_RELEASE
      8: width = 8;  // DN_MARK
      9: width = 5;  // DN_RESULT
      10: width = 15;  // DN_CHAIN
      default: ;
    endcase
  endfunction

  int payload_errors;
  string first_payload_error;
  int payload_checked;  // message beats checked against a width
  int open_op[MAX_CLUSTERS] = '{default: -1};  // message in progress on the hub's pins
  int open_beats[MAX_CLUSTERS];
  longint unsigned open_last[MAX_CLUSTERS];

  function automatic void close_open(int clusters);
    for (int c = 0; c < clusters; c++) open_op[c] = -1;
  endfunction

  function automatic void check_payload(int cluster, longint unsigned cycle, link_beat_t beat);
    bit [39:0] raw = beat;
    int beats;
    int width;
    int low;
    int bits;

    if (raw[39]) begin
      open_op[cluster] = int'(raw[38:34]);
      open_beats[cluster] = 0;
    end else if (open_op[cluster] < 0 || cycle != open_last[cluster] + 1) begin
      open_op[cluster] = -1;
      return;
    end
    open_last[cluster] = cycle;
    down_format(open_op[cluster], beats, width);
    if (open_beats[cluster] >= beats) begin
      open_op[cluster] = -1;
      return;
    end
    low = open_beats[cluster] == 0 ? 0 : FIRST_PAYLOAD_BITS + LATER_PAYLOAD_BITS * (open_beats[cluster] - 1);
    bits = open_beats[cluster] == 0 ? FIRST_PAYLOAD_BITS : LATER_PAYLOAD_BITS;
    open_beats[cluster]++;
    if (width < 0) return;
    payload_checked++;
    for (int b = 0; b < bits; b++)
      if (low + b >= width && raw[b]) begin
        string text = $sformatf("cycle %0d cluster %0d opcode %0d beat %0d: payload bit %0d set (beat 0x%010h), width %0d",
                                cycle, cluster, open_op[cluster], open_beats[cluster] - 1, low + b, raw, width);
        if (payload_errors == 0) first_payload_error = text;
        payload_errors++;
        if (payload_errors <= 10) $display("[%0d] LINK PAYLOAD: %s", cycle, text);
        return;
      end
  endfunction

  function automatic bit all_ready(int clusters);
    for (int c = 0; c < clusters; c++) if (!ready[c]) return 0;
    return 1;
  endfunction
endpackage
