// Real active power at the collars against the budget register, every cycle.
module tb_power_check
  import tj_pkg::*;
  import tb_cfg_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,  // the hub's
    input logic                    psel,
    input logic                    penable,
    input logic                    pwrite,
    input logic [15:0]             paddr,
    input logic [31:0]             pwdata,
    input logic [3:0]              pstrb,
    input logic                    pready,
    input logic                    pslverr,
    input logic [N_CLUSTERS-1:0]   cluster_rst_n,
    input cmd_t [N_CLUSTERS-1:0]   cmd  // each cluster's command bus as its collars receive it
);

  int mem_type[N_CLUSTERS][N_MEMS];

  initial begin
    for (int c = 0; c < N_CLUSTERS; c++) for (int m = 0; m < N_MEMS; m++) mem_type[c][m] = type_of(c, m);
    tb_power_pkg::reset_mirror(TYPE_RESET);
    tb_power_pkg::clear_results();
  end

  // REGISTER MIRROR
  always @(posedge clk) begin
    if (!rst_n) tb_power_pkg::reset_mirror(TYPE_RESET);
    else if (psel && penable && pready && pwrite && !pslverr) tb_power_pkg::note_write(paddr, pwdata, pstrb);
  end

  // REAL POWER
  // A memory draws its weight in every cycle in which the command bus names it in the lane
  // table, which is when its collar runs the group's operations and holds the port. A group
  // left running by a reset of the hub alone has no reservation until its cluster is synchronized
  // again, so a cluster whose link the hub does not hold ready is counted apart.
  always @(posedge clk) begin
    logic [N_CLUSTERS-1:0][MAX_MEMS-1:0] named;
    int power;
    int budget;
    power = 0;
    for (int c = 0; c < N_CLUSTERS; c++) begin
      named[c] = '0;
      if (!cluster_rst_n[c]) continue;
      for (int k = 0; k < LANES; k++) if (cmd[c].lane_valid[k]) named[c][cmd[c].lane_mem[k]] = 1'b1;
      if (!tb_link_pkg::ready[c]) begin
        if (named[c] != '0) tb_power_pkg::unreserved_cycles++;
        named[c] = '0;
      end
      for (int m = 0; m < N_MEMS; m++) if (named[c][m]) power += int'(tb_power_pkg::weight[mem_type[c][m]]);
    end
    budget = int'(tb_power_pkg::budget);
    if (power != 0) tb_power_pkg::active_cycles++;
    if (power > tb_power_pkg::peak) begin
      tb_power_pkg::peak = power;
      tb_power_pkg::peak_budget = budget;
    end
    if (power > budget) begin
      string members;
      members = "";
      for (int c = 0; c < N_CLUSTERS; c++)
        for (int m = 0; m < N_MEMS; m++) if (named[c][m]) members = {members, $sformatf(" %0d.%0d", c, m)};
      if (tb_power_pkg::violations == 0)
        tb_power_pkg::first_violation = $sformatf("cycle %0d: real power %0d above budget %0d (memories%s)",
                                                  tb_sram_pkg::cycle, power, budget, members);
      tb_power_pkg::violations++;
      $display("[%0d] POWER: real power %0d above budget %0d (memories%s)", tb_sram_pkg::cycle, power, budget,
               members);
    end
  end

endmodule
