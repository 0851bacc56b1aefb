// Chain commands and the chain bit stream of one cluster, as seen in the hub.
interface tj_chain_port_if;
  import tj_pkg::*;

  // COMMANDS
  logic                   cmd_req;  // one cycle, only while cmd_busy is low
  link_chain_e            cmd;
  logic [CHAIN_LEN_W-1:0] cmd_length;  // data bits behind the marker, for the OPEN commands
  logic                   cmd_busy;  // a command is waiting for its answer
  logic                   cmd_ack;  // one cycle, the answer arrived
  logic                   cmd_refused;  // with cmd_ack: refused by the cluster, or the link is not ready
  logic                   cmd_marker_ok;  // with cmd_ack of LCH_UPDATE, LCH_OPEN_ALL or LCH_OPEN_NEW
  logic                   release_req;  // one cycle, repair-done to the cluster's collars
  logic                   release_sent;  // one cycle, a DN_RELEASE left for the cluster

  // BIT STREAM
  logic                   shift;  // one bit into the chain this cycle
  logic                   shift_data;
  logic                   out_valid;  // one bit that left the chain, in shift order
  logic                   out_data;

  // LINK STATE
  logic                   ready;  // link up; commands and shifts are carried

  modport master(
      output cmd_req, output cmd, output cmd_length, input cmd_busy, input cmd_ack, input cmd_refused,
      input cmd_marker_ok, output release_req, input release_sent, output shift, output shift_data, input out_valid,
      input out_data, input ready
  );
  modport link(
      input cmd_req, input cmd, input cmd_length, output cmd_busy, output cmd_ack, output cmd_refused,
      output cmd_marker_ok, input release_req, output release_sent, input shift, input shift_data, output out_valid,
      output out_data, output ready
  );
endinterface
