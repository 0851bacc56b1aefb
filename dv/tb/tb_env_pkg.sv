package tb_env_pkg;
  import tj_pkg::*;
  import tj_dv_pkg::*;
  import tb_sram_pkg::*;
  import tb_cfg_pkg::*;
  import tb_link_pkg::*;

  virtual tb_func_if func_vifs[int];
  virtual tb_reset_if reset_vif;
  virtual tb_link_if link_vif;
  virtual tb_jtag_if jtag_vif;
  cmd_t cmd_now[N_CLUSTERS];  // each cluster's command bus in the current cycle

  typedef enum {
    BLOCK_HUB,
    BLOCK_CLUSTER,  // with its collars
    BLOCK_DOWN_PIPE,
    BLOCK_UP_PIPE
  } tb_block_e;

  typedef enum {
    CHAIN_INTACT,
    CHAIN_BROKEN,  // stuck at the output of a collar
    CHAIN_EXTRA_FLOP,  // flops the type table does not count
    CHAIN_BYPASS,  // a collar left out
    CHAIN_ENABLE_STUCK  // shift enable of one collar held
  } tb_chain_fault_e;

`include "tb_apb_agent.svh"
`include "tb_program.svh"
`include "tb_scoreboard.svh"
`include "tb_env.svh"

endpackage
