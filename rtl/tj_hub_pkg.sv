// Pin layout and message sizes of the hub side of the cluster links.
package tj_hub_pkg;
  import tj_pkg::*;

  // LINK PINS
  localparam int LINK_VALID_W = 2;
  localparam int LINK_PIN_W = LINK_W + 1;  // beat and chain bit
  localparam int LINK_VALID_BEAT = 0;
  localparam int LINK_VALID_SHIFT = 1;
  localparam int LINK_CHAIN_BIT = LINK_W;

  // DOWNSTREAM MESSAGES
  // No downstream message is longer than two beats.
  localparam int DN_PAYLOAD_W = LINK_HEAD_W + LINK_BODY_W;

  // UPSTREAM MESSAGES
  localparam int UP_DIAG_BEATS = 5;
  localparam int UP_PAYLOAD_W = LINK_PAYLOAD_W;

endpackage
