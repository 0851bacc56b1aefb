// Section start and operation stream between a cluster's group sequencer and its march engine.
interface tj_march_if;
  import tj_pkg::*;

  // CONTROL
  logic              start;  // one cycle, only while not busy
  section_e          section;
  logic              row_map;  // walk port rows 0 to Rs/S-1, row key bypassed
  type_entry_t       entry;
  logic              abort;  // stop at the next operation boundary
  logic              hold;  // issue nothing this cycle (diagnosis runs only)
  logic              busy;
  logic              done;  // one cycle after the last operation of the section

  // OPERATIONS
  logic              op_valid;
  logic              op_write;
  logic              op_compare;
  logic [ADDR_W-1:0] op_addr;
  logic [TILE_W-1:0] op_tile;  // already inverted for this address

  modport seq(
      output start, output section, output row_map, output entry, output abort, output hold,
      input busy, input done,
      input op_valid, input op_write, input op_compare, input op_addr, input op_tile
  );
  modport march(
      input start, input section, input row_map, input entry, input abort, input hold,
      output busy, output done,
      output op_valid, output op_write, output op_compare, output op_addr, output op_tile
  );
endinterface
