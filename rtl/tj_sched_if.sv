// Run control, configuration, status and result reads between the registers and the scheduler.
interface tj_sched_if #(
    parameter int N_CLUSTERS = 2,
    parameter int N_MEMS = 4
);
  import tj_pkg::*;

  // RUN COMMAND
  logic                                     start;  // one cycle, configuration already checked
  logic                                     abort_cmd;  // one cycle
  phase_sel_t                               phases;
  logic        [   POWER_W-1:0]             budget;
  logic        [APB_DATA_W-1:0]             policy;
  logic        [N_CLUSTERS-1:0][N_MEMS-1:0] enable;
  type_entry_t [     TYPES-1:0]             type_table;

  // RUN STATUS
  logic                                     busy;
  logic                                     done;  // one cycle at the end of a run
  logic                                     any_fail;  // unrepairable or verify failed since start
  logic        [   POWER_W-1:0]             power;
  logic        [   POWER_W-1:0]             peak;
  logic        [APB_DATA_W-1:0]             cycles;
  logic                                     boot_busy;
  logic                                     fuse_busy;

  // RESULT READOUT
  logic                                     result_req;  // one cycle, only while no readout is in flight
  logic        [ CLUSTER_W-1:0]             result_cluster;
  logic        [ MEM_IDX_W-1:0]             result_mem;
  logic                                     result_ack;  // one cycle, result_data valid
  logic                                     result_refused;  // with result_ack: the cluster's link is not ready
  mem_result_t                              result_data;

  modport regs(
      output start,
      output abort_cmd,
      output phases,
      output budget,
      output policy,
      output enable,
      output type_table,
      input busy,
      input done,
      input any_fail,
      input power,
      input peak,
      input cycles,
      input boot_busy,
      input fuse_busy,
      output result_req,
      output result_cluster,
      output result_mem,
      input result_ack,
      input result_refused,
      input result_data
  );
  modport sched(
      input start,
      input abort_cmd,
      input phases,
      input budget,
      input policy,
      input enable,
      input type_table,
      output busy,
      output done,
      output any_fail,
      output power,
      output peak,
      output cycles,
      output boot_busy,
      output fuse_busy,
      input result_req,
      input result_cluster,
      input result_mem,
      output result_ack,
      output result_refused,
      output result_data
  );
endinterface
