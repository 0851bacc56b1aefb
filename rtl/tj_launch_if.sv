// Group launch, completion and per-memory results between scheduler and one cluster.
interface tj_launch_if;
  import tj_pkg::*;

  // LAUNCH
  logic                            launch;  // one cycle, only while idle
  logic [LANES-1:0]                lane_valid;
  logic [LANES-1:0][MEM_IDX_W-1:0] lane_mem;
  type_entry_t                     entry;
  phase_sel_t                      phases;
  logic                            abort;  // level, held until idle

  // COMPLETION
  logic                            idle;
  logic                            done;  // one cycle, results already written
  verdict_e [LANES-1:0]            verdict;

  // RESULT TABLE
  logic                            clear;  // all results to not tested
  logic                            mark;  // write verdict without a group
  logic [MEM_IDX_W-1:0]            mark_mem;
  verdict_e                        mark_verdict;
  logic [MEM_IDX_W-1:0]            result_sel;
  mem_result_t                     result;

  modport sched(
      output launch, output lane_valid, output lane_mem, output entry, output phases, output abort,
      input idle, input done, input verdict,
      output clear, output mark, output mark_mem, output mark_verdict, output result_sel,
      input result
  );
  modport cluster(
      input launch, input lane_valid, input lane_mem, input entry, input phases, input abort,
      output idle, output done, output verdict,
      input clear, input mark, input mark_mem, input mark_verdict, input result_sel,
      output result
  );
endinterface
