package tb_fuse_pkg;

  localparam int FUSE_BITS = 4096;
  localparam int FUSE_WORDS = FUSE_BITS / 32;
  localparam int READ_LATENCY = 4;  // fuse_rdata valid in the fourth cycle after the strobe

  // LOGS
  typedef struct {
    longint unsigned start;  // first cycle with pgm high
    int              length;  // cycles with pgm high
    int              addr;
    bit              stable;  // paddr held through the pulse
    bit              refused;
    bit              was_set;  // the bit was already blown
  } pulse_t;

  typedef struct {
    longint unsigned cycle;
    int              addr;
  } read_t;

  // ARRAY STATE
  bit [FUSE_BITS-1:0] contents;
  bit [FUSE_BITS-1:0] refuse;  // bits that stay 0 when pulsed
  int pulse_width = 100;  // expected pulse length in cycles, as written to FUSE_PULSE
  bit check_width = 1;
  bit garble = 1;  // drive noise on rdata outside the data cycle

  pulse_t pulses[$];
  read_t reads[$];
  bit pulse_active;

  // PROTOCOL ERRORS
  // A violation stops the simulation, so no test can pass over one. The unit bench clears
  // stop_on_error to count the violations it provokes.
  int errors;
  string first_error;
  string error_log[$];
  bit stop_on_error = 1;

  function automatic void protocol_error(string text);
    if (errors == 0) first_error = text;
    errors++;
    if (error_log.size() < 20) error_log.push_back(text);
    if (stop_on_error) $error("[%0d] fuse model: %s", tb_sram_pkg::cycle, text);
    else $display("[%0d] FUSE MODEL: %s", tb_sram_pkg::cycle, text);
  endfunction

  // ACCESS FROM TESTS
  function automatic void clear();
    contents = '0;
    refuse = '0;
    clear_logs();
  endfunction

  function automatic void clear_logs();
    pulses.delete();
    reads.delete();
  endfunction

  function automatic void preset(bit [FUSE_BITS-1:0] image);
    contents = image;
  endfunction

  function automatic bit [31:0] word(int index);
    return contents[32*index+:32];
  endfunction

  function automatic void refuse_bit(int addr);
    refuse[addr] = 1'b1;
  endfunction

  // Pulses whose start lies in [from, to), in cycles.
  function automatic int pulses_between(longint unsigned from, longint unsigned to);
    int count = 0;
    foreach (pulses[k]) if (pulses[k].start >= from && pulses[k].start < to) count++;
    return count;
  endfunction

  function automatic int reads_between(longint unsigned from, longint unsigned to);
    int count = 0;
    foreach (reads[k]) if (reads[k].cycle >= from && reads[k].cycle < to) count++;
    return count;
  endfunction

endpackage
