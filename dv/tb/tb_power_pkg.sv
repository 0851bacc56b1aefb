package tb_power_pkg;
  import tj_pkg::*;

  // REGISTER MIRROR
  // BUDGET and the type weights as completed register writes left them. A requester other than
  // APB (the TAP) must report its writes through note_write, or the mirror falls behind.
  logic [POWER_W-1:0] budget;
  logic [WEIGHT_W-1:0] weight[TYPES];

  // RESULTS
  int violations;
  string first_violation;
  int peak;  // highest real power seen
  int peak_budget;  // budget in force at that peak
  longint unsigned active_cycles;  // cycles with any memory in a group
  longint unsigned unreserved_cycles;  // cluster cycles with a group on a link that is not ready

  function automatic void reset_mirror(type_entry_t [TYPES-1:0] table_reset);
    budget = '0;
    foreach (weight[t]) weight[t] = table_reset[t].weight;
  endfunction

  function automatic void clear_results();
    violations = 0;
    first_violation = "";
    peak = 0;
    peak_budget = 0;
    active_cycles = 0;
    unreserved_cycles = 0;
  endfunction

  function automatic void note_write(bit [15:0] addr, bit [31:0] data, bit [3:0] strb);
    if (addr == 16'h001C) begin
      if (strb[0]) budget[7:0] = data[7:0];
      if (strb[1]) budget[15:8] = data[15:8];
    end
    if (addr >= 16'h0104 && addr < 16'h0200 && addr[2:0] == 3'd4 && strb[2]) weight[int'(addr-16'h0104)/8] = data[23:16];
  endfunction
endpackage
