// Prints the bench configuration as the synthesis parameters of tj_top and tj_cluster.
module tb_params;
  import tj_pkg::*;
  import tb_cfg_pkg::*;

  initial begin
    $display("top N_CLUSTERS %0d N_MEMS %0d TYPE_MAP %0d'h%h TYPE_RESET %0d'h%h HAS_TAP %0d HAS_FUSE %0d HAS_DIAG %0d",
             N_CLUSTERS, N_MEMS, $bits(TYPE_MAP), TYPE_MAP, $bits(TYPE_RESET), TYPE_RESET, HAS_OPTIONS, HAS_OPTIONS,
             HAS_OPTIONS);
    $display("cluster N_MEMS %0d", N_MEMS);
    $display("ports N_CLUSTERS %0d N_MEMS %0d CMD_W %0d RESP_W %0d LINK_PIN_W %0d", N_CLUSTERS, N_MEMS, CMD_W, RESP_W,
             LINK_W + 1);
    $finish;
  end
endmodule
