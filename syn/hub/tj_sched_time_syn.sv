// Flat-port shell that lays out the scheduler's group time estimate alone.
module tj_sched_time_syn
  import tj_pkg::*;
#(
    parameter int G_W = 24,
    parameter int E_W = 32
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             start_i,
    input  logic        [      2:0]          section_sel_i,
    input  type_entry_t [TYPES-1:0]          type_table_i,
    output logic                             done_o,
    output logic        [TYPES-1:0][G_W-1:0] gtime_o,
    output logic        [TYPES-1:0][E_W-1:0] gwork_o,

    // MARCH PROGRAM
    input march_elem_t [   ELEMENTS-1:0] prog_elem_i,
    input background_t [BACKGROUNDS-1:0] prog_bg_i,
    input section_t    [            2:0] prog_section_i,
    input logic                          prog_wr_elem_i,
    input logic                          prog_wr_bg_i,
    input logic                          prog_wr_sections_i,
    input logic        [     ELEM_W-1:0] prog_wr_index_i
);

  tj_prog_if prog ();

  assign prog.elem = prog_elem_i;
  assign prog.bg = prog_bg_i;
  assign prog.section = prog_section_i;
  assign prog.wr_elem = prog_wr_elem_i;
  assign prog.wr_bg = prog_wr_bg_i;
  assign prog.wr_sections = prog_wr_sections_i;
  assign prog.wr_index = prog_wr_index_i;

  tj_sched_time #(
      .G_W(G_W),
      .E_W(E_W)
  ) u_time (
      .clk          (clk),
      .rst_n        (rst_n),
      .start_i      (start_i),
      .section_sel_i(section_sel_i),
      .prog         (prog),
      .type_table_i (type_table_i),
      .done_o       (done_o),
      .gtime_o      (gtime_o),
      .gwork_o      (gwork_o)
  );

endmodule
