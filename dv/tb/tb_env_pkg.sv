package tb_env_pkg;
  import tj_pkg::*;
  import tj_dv_pkg::*;
  import tb_sram_pkg::*;
  import tb_cfg_pkg::*;

  virtual tb_func_if func_vifs[int];
  cmd_t cmd_now[N_CLUSTERS];  // each cluster's command bus in the current cycle

`include "tb_apb_agent.svh"
`include "tb_program.svh"
`include "tb_scoreboard.svh"
`include "tb_env.svh"

endpackage
