// March program as held by the registers, with a strobe for every write that changes it.
interface tj_prog_if;
  import tj_pkg::*;

  march_elem_t [   ELEMENTS-1:0] elem;
  background_t [BACKGROUNDS-1:0] bg;
  section_t    [            2:0] section;  // indexed by section_e

  // WRITE STROBE
  logic                          wr_elem;  // one cycle, element wr_index written
  logic                          wr_bg;  // one cycle, background wr_index written
  logic                          wr_sections;  // one cycle, a section range written
  logic        [     ELEM_W-1:0] wr_index;

  modport regs(
      output elem,
      output bg,
      output section,
      output wr_elem,
      output wr_bg,
      output wr_sections,
      output wr_index
  );
  modport march(input elem, input bg, input section, input wr_elem, input wr_bg, input wr_sections, input wr_index);
endinterface
