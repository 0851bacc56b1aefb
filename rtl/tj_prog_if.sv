// March program as delivered from the registers to every cluster's engine.
interface tj_prog_if;
  import tj_pkg::*;

  march_elem_t [ELEMENTS-1:0]    elem;
  background_t [BACKGROUNDS-1:0] bg;
  section_t [2:0]                section;  // indexed by section_e

  modport regs(output elem, output bg, output section);
  modport march(input elem, input bg, input section);
endinterface
