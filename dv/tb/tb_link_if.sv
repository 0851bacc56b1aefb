interface tb_link_if (
    input logic clk
);
  import tj_pkg::*;

  // STAGE COUNTS
  // Read every cycle by the output selects, so change them only while the link is in reset.
  int         stages_down[MAX_CLUSTERS];
  int         stages_up[MAX_CLUSTERS];

  // BEAT HOOKS
  // Applied where the link is delivered: at the cluster's input downstream and at the hub's
  // input upstream, so their timing does not depend on the stage count.
  logic       down_inject[MAX_CLUSTERS];  // beat below replaces the delivered one
  link_beat_t down_beat[MAX_CLUSTERS];
  logic       down_drop[MAX_CLUSTERS];  // delivered message beat removed
  logic       down_shift_drop[MAX_CLUSTERS];  // delivered chain shift removed
  logic       up_inject[MAX_CLUSTERS];
  link_beat_t up_beat[MAX_CLUSTERS];
  logic       up_drop[MAX_CLUSTERS];
  logic       up_bit_drop[MAX_CLUSTERS];  // chain bit leaving the chain removed

  // CHAIN FAULTS
  // Applied at the output of collar chain_at, the last one for a fault at chain_so_i.
  int         chain_at[MAX_CLUSTERS];
  logic       chain_stuck_on[MAX_CLUSTERS];  // held at chain_stuck
  logic       chain_stuck[MAX_CLUSTERS];
  logic       chain_bypass[MAX_CLUSTERS];  // collar chain_at left out of the chain
  int         chain_extra[MAX_CLUSTERS];  // shift flops added after the collar
  logic       chain_enable_on[MAX_CLUSTERS];  // chain_en_i of collar chain_at held at chain_stuck

  // The stage counts are read here and not in tb_top, because two initial
  // blocks at time zero run in no fixed order.
  initial begin
    int count_down;
    int count_up;
    count_down = 0;
    count_up = 0;
    void'($value$plusargs("stages_dn=%d", count_down));
    void'($value$plusargs("stages_up=%d", count_up));
    foreach (stages_down[c]) begin
      stages_down[c] = count_down;
      stages_up[c] = count_up;
      down_inject[c] = 1'b0;
      down_beat[c] = '0;
      down_drop[c] = 1'b0;
      down_shift_drop[c] = 1'b0;
      up_inject[c] = 1'b0;
      up_beat[c] = '0;
      up_drop[c] = 1'b0;
      up_bit_drop[c] = 1'b0;
      chain_at[c] = 0;
      chain_stuck_on[c] = 1'b0;
      chain_stuck[c] = 1'b0;
      chain_bypass[c] = 1'b0;
      chain_extra[c] = 0;
      chain_enable_on[c] = 1'b0;
    end
  end
endinterface
