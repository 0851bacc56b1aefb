// Group launch, completion and result reads between the scheduler and one hub link port.
interface tj_launch_if;
  import tj_pkg::*;

  // LAUNCH
  logic                                       launch;  // one cycle, only while idle
  logic        [    LANES-1:0]                lane_valid;
  logic        [    LANES-1:0][MEM_IDX_W-1:0] lane_mem;
  type_entry_t                                entry;
  phase_sel_t                                 phases;
  logic                                       abort;  // level, held until done

  // COMPLETION
  logic                                       idle;  // no group outstanding, copy current or link down and no UP_READY
  logic                                       done;  // one cycle, UP_DONE arrived or the link was lost
  verdict_e    [    LANES-1:0]                verdict;

  // RESULT TABLE
  logic                                       clear;  // every result to NOT_TESTED
  logic                                       mark;  // verdict without a group
  logic        [MEM_IDX_W-1:0]                mark_mem;
  verdict_e                                   mark_verdict;

  // RESULT READ
  logic                                       result_req;  // one cycle, only while no read is outstanding
  logic        [MEM_IDX_W-1:0]                result_mem;
  logic                                       result_ack;  // one cycle
  logic                                       result_refused;  // with result_ack: the link is not ready
  mem_result_t                                result;

  modport sched(
      output launch,
      output lane_valid,
      output lane_mem,
      output entry,
      output phases,
      output abort,
      input idle,
      input done,
      input verdict,
      output clear,
      output mark,
      output mark_mem,
      output mark_verdict,
      output result_req,
      output result_mem,
      input result_ack,
      input result_refused,
      input result
  );
  modport cluster(
      input launch,
      input lane_valid,
      input lane_mem,
      input entry,
      input phases,
      input abort,
      output idle,
      output done,
      output verdict,
      input clear,
      input mark,
      input mark_mem,
      input mark_verdict,
      input result_req,
      input result_mem,
      output result_ack,
      output result_refused,
      output result
  );
endinterface
