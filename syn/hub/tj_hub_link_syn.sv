// Flat-port shell that lays out one cluster's hub link with its program copy.
module tj_hub_link_syn
  import tj_pkg::*;
  import tj_hub_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // LINK PINS
    output logic [LINK_VALID_W-1:0] dn_valid_o,
    output logic [  LINK_PIN_W-1:0] dn_data_o,
    input  logic [LINK_VALID_W-1:0] up_valid_i,
    input  logic [  LINK_PIN_W-1:0] up_data_i,

    // LAUNCH
    input  logic                                       launch_i,
    input  logic        [    LANES-1:0]                lane_valid_i,
    input  logic        [    LANES-1:0][MEM_IDX_W-1:0] lane_mem_i,
    input  type_entry_t                                entry_i,
    input  phase_sel_t                                 phases_i,
    input  logic                                       abort_i,
    output logic                                       idle_o,
    output logic                                       done_o,
    output verdict_e    [    LANES-1:0]                verdict_o,
    input  logic                                       clear_i,
    input  logic                                       mark_i,
    input  logic        [MEM_IDX_W-1:0]                mark_mem_i,
    input  verdict_e                                   mark_verdict_i,
    input  logic                                       result_req_i,
    input  logic        [MEM_IDX_W-1:0]                result_mem_i,
    output logic                                       result_ack_o,
    output logic                                       result_refused_o,
    output mem_result_t                                result_o,

    // MARCH PROGRAM
    input march_elem_t [   ELEMENTS-1:0] prog_elem_i,
    input background_t [BACKGROUNDS-1:0] prog_bg_i,
    input section_t    [            2:0] prog_section_i,
    input logic                          prog_wr_elem_i,
    input logic                          prog_wr_bg_i,
    input logic                          prog_wr_sections_i,
    input logic        [     ELEM_W-1:0] prog_wr_index_i,

    // CHAIN PORT
    input  logic                          chain_cmd_req_i,
    input  link_chain_e                   chain_cmd_i,
    input  logic        [CHAIN_LEN_W-1:0] chain_cmd_length_i,
    output logic                          chain_cmd_busy_o,
    output logic                          chain_cmd_ack_o,
    output logic                          chain_cmd_refused_o,
    output logic                          chain_cmd_marker_ok_o,
    input  logic                          chain_release_req_i,
    output logic                          chain_release_sent_o,
    input  logic                          chain_shift_i,
    input  logic                          chain_shift_data_i,
    output logic                          chain_out_valid_o,
    output logic                          chain_out_data_o,
    output logic                          chain_ready_o,
    output logic                          chain_accept_o,
    input  logic                          release_i,

    // DIAGNOSIS AND STATUS
    output logic                        diag_valid_o,
    output logic        [MEM_IDX_W-1:0] diag_mem_o,
    output section_e                    diag_phase_o,
    output logic        [   ADDR_W-1:0] diag_addr_o,
    output logic        [   DATA_W-1:0] diag_vec_o,
    output net_status_t                 status_o,
    output logic                        error_o
);

  tj_launch_if launch ();
  tj_prog_if prog ();
  tj_chain_port_if chain ();

  // LAUNCH
  assign launch.launch = launch_i;
  assign launch.lane_valid = lane_valid_i;
  assign launch.lane_mem = lane_mem_i;
  assign launch.entry = entry_i;
  assign launch.phases = phases_i;
  assign launch.abort = abort_i;
  assign idle_o = launch.idle;
  assign done_o = launch.done;
  assign verdict_o = launch.verdict;
  assign launch.clear = clear_i;
  assign launch.mark = mark_i;
  assign launch.mark_mem = mark_mem_i;
  assign launch.mark_verdict = mark_verdict_i;
  assign launch.result_req = result_req_i;
  assign launch.result_mem = result_mem_i;
  assign result_ack_o = launch.result_ack;
  assign result_refused_o = launch.result_refused;
  assign result_o = launch.result;

  // MARCH PROGRAM
  assign prog.elem = prog_elem_i;
  assign prog.bg = prog_bg_i;
  assign prog.section = prog_section_i;
  assign prog.wr_elem = prog_wr_elem_i;
  assign prog.wr_bg = prog_wr_bg_i;
  assign prog.wr_sections = prog_wr_sections_i;
  assign prog.wr_index = prog_wr_index_i;

  // CHAIN PORT
  assign chain.cmd_req = chain_cmd_req_i;
  assign chain.cmd = chain_cmd_i;
  assign chain.cmd_length = chain_cmd_length_i;
  assign chain_cmd_busy_o = chain.cmd_busy;
  assign chain_cmd_ack_o = chain.cmd_ack;
  assign chain_cmd_refused_o = chain.cmd_refused;
  assign chain_cmd_marker_ok_o = chain.cmd_marker_ok;
  assign chain.release_req = chain_release_req_i;
  assign chain_release_sent_o = chain.release_sent;
  assign chain.shift = chain_shift_i;
  assign chain.shift_data = chain_shift_data_i;
  assign chain_out_valid_o = chain.out_valid;
  assign chain_out_data_o = chain.out_data;
  assign chain_ready_o = chain.ready;

  tj_hub_link u_link (
      .clk           (clk),
      .rst_n         (rst_n),
      .dn_valid_o    (dn_valid_o),
      .dn_data_o     (dn_data_o),
      .up_valid_i    (up_valid_i),
      .up_data_i     (up_data_i),
      .launch        (launch),
      .prog          (prog),
      .chain         (chain),
      .chain_accept_o(chain_accept_o),
      .release_i     (release_i),
      .diag_valid_o  (diag_valid_o),
      .diag_mem_o    (diag_mem_o),
      .diag_phase_o  (diag_phase_o),
      .diag_addr_o   (diag_addr_o),
      .diag_vec_o    (diag_vec_o),
      .status_o      (status_o),
      .error_o       (error_o)
  );

endmodule
