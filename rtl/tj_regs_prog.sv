// March program, section ranges and type table registers, with the run-start checks.
module tj_regs_prog
  import tj_pkg::*;
#(
    parameter int N_CLUSTERS = 2,
    parameter int N_MEMS = 4,
    parameter logic [MAX_CLUSTERS*MAX_MEMS*TYPE_W-1:0] TYPE_MAP = '0,
    parameter type_entry_t [TYPES-1:0] TYPE_RESET = '0
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    // register access
    input  logic                                        write_i,        // checked write, one cycle
    input  logic           [APB_ADDR_W-1:0]             addr_i,
    input  logic           [APB_DATA_W-1:0]             wdata_i,
    input  logic           [           3:0]             strb_i,
    output logic                                        hit_o,
    output logic           [APB_DATA_W-1:0]             rdata_o,
    // run-start check
    input  logic           [N_CLUSTERS-1:0][N_MEMS-1:0] enable_i,
    input  logic           [           2:0]             section_sel_i,  // selected sections by section_e
    output logic                                        config_ok_o,
    // contents
           tj_prog_if.regs                              prog,
    output type_entry_t    [     TYPES-1:0]             type_table_o
);

  localparam int ROW_BITS_MIN = 4;

  section_t    [            2:0] section_q;
  march_elem_t [   ELEMENTS-1:0] elem_q;
  background_t [BACKGROUNDS-1:0] bg_q;
  type_entry_t [      TYPES-1:0] type_q;
  logic        [      TYPES-1:0] type_ok_q;
  logic        [      TYPES-1:0] type_used_q;
  logic        [   ELEMENTS-1:0] elem_ok_q;

  // ADDRESS RANGES
  logic                          is_section;
  logic                          is_tile;
  logic                          is_flags;
  logic                          is_elem;
  logic                          is_type;
  logic        [            1:0] section_index;
  logic        [       BG_W-1:0] bg_index;
  logic        [     ELEM_W-1:0] elem_index;
  logic        [     TYPE_W-1:0] type_index;

  function automatic logic [TYPE_W-1:0] type_of(int cluster, int mem);
    return TYPE_MAP[(cluster*MAX_MEMS+mem)*TYPE_W+:TYPE_W];
  endfunction

  // Each register word holds only some fields of its structure, and reserved
  // bits of a merged word are dropped.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [APB_DATA_W-1:0] geom_word(type_entry_t entry);
    logic [APB_DATA_W-1:0] word;
    word = '0;
    word[3:0] = entry.addr_bits;
    word[11:4] = entry.width;
    word[14:12] = entry.col_bits;
    word[17:16] = entry.latency;
    word[22:20] = entry.spare_rows;
    word[25:24] = entry.spare_cols;
    word[27:26] = entry.row_seg_bits;
    word[28] = entry.col_high;
    return word;
  endfunction

  function automatic logic [APB_DATA_W-1:0] aux_word(type_entry_t entry);
    logic [APB_DATA_W-1:0] word;
    word = '0;
    word[10:0] = entry.row_key;
    word[23:16] = entry.weight;
    return word;
  endfunction

  function automatic logic [APB_DATA_W-1:0] section_word(section_t sec);
    logic [APB_DATA_W-1:0] word;
    word = '0;
    word[4:0] = sec.first;
    word[12:8] = sec.last;
    return word;
  endfunction

  function automatic type_entry_t geom_update(type_entry_t entry, logic [APB_DATA_W-1:0] wdata, logic [3:0] strobe);
    logic [APB_DATA_W-1:0] word;
    type_entry_t updated;
    word = merge_bytes(geom_word(entry), wdata, strobe);
    updated = entry;
    updated.addr_bits = word[3:0];
    updated.width = word[11:4];
    updated.col_bits = word[14:12];
    updated.latency = word[17:16];
    updated.spare_rows = word[22:20];
    updated.spare_cols = word[25:24];
    updated.row_seg_bits = word[27:26];
    updated.col_high = word[28];
    return updated;
  endfunction

  function automatic type_entry_t aux_update(type_entry_t entry, logic [APB_DATA_W-1:0] wdata, logic [3:0] strobe);
    logic [APB_DATA_W-1:0] word;
    type_entry_t updated;
    word = merge_bytes(aux_word(entry), wdata, strobe);
    updated = entry;
    updated.row_key = word[10:0];
    updated.weight = word[23:16];
    return updated;
  endfunction

  function automatic section_t section_update(section_t sec, logic [APB_DATA_W-1:0] wdata, logic [3:0] strobe);
    logic [APB_DATA_W-1:0] word;
    section_t updated;
    word = merge_bytes(section_word(sec), wdata, strobe);
    updated.first = word[4:0];
    updated.last = word[12:8];
    return updated;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic elem_valid(march_elem_t elem);
    if (elem.pause) begin
      return pause_cycles_of(elem) != '0;
    end
    return elem.reserved == '0 && elem.op_count != '0 && elem.op_count <= 3'(MAX_OPS);
  endfunction

  function automatic logic section_valid(section_t sec, logic [ELEMENTS-1:0] ok);
    logic valid;
    valid = sec.first <= sec.last;
    for (int e = 0; e < ELEMENTS; e++) begin
      if (ELEM_W'(e) >= sec.first && ELEM_W'(e) <= sec.last && !ok[e]) begin
        valid = 1'b0;
      end
    end
    return valid;
  endfunction

  // DECODE
  // SEC_SPARE to SEC_VERIFY at 0x28 to 0x30, BG_TILE at 0x40, BG_FLAGS at 0x60,
  // ELEM at 0x80 and the type table at 0x100.
  assign section_index = 2'((addr_i - 16'h0028) >> 2);
  assign bg_index = addr_i[4:2];
  assign elem_index = addr_i[6:2];
  assign type_index = addr_i[6:3];
  assign is_section = addr_i == 16'h0028 || addr_i == 16'h002C || addr_i == 16'h0030;
  assign is_tile = addr_i[15:5] == 11'b0000_0000_010 && addr_i[1:0] == 2'b00;
  assign is_flags = addr_i[15:5] == 11'b0000_0000_011 && addr_i[1:0] == 2'b00;
  assign is_elem = addr_i[15:7] == 9'b0000_0000_1 && addr_i[1:0] == 2'b00;
  assign is_type = addr_i[15:7] == 9'b0000_0001_0 && addr_i[1:0] == 2'b00;
  assign hit_o = is_section || is_tile || is_flags || is_elem || is_type;

  always_comb begin
    rdata_o = '0;
    if (is_section) begin
      rdata_o = section_word(section_q[section_index]);
    end
    if (is_tile) begin
      rdata_o = bg_q[bg_index].tile;
    end
    if (is_flags) begin
      rdata_o[0] = bg_q[bg_index].invert_odd_row;
      rdata_o[1] = bg_q[bg_index].invert_odd_col;
    end
    if (is_elem) begin
      rdata_o = elem_q[elem_index];
    end
    if (is_type) begin
      rdata_o = addr_i[2] ? aux_word(type_q[type_index]) : geom_word(type_q[type_index]);
    end
  end

  // WRITES
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      section_q <= '0;
      elem_q    <= '0;
      bg_q      <= '0;
      type_q    <= TYPE_RESET;
    end else if (write_i) begin
      if (is_section) begin
        section_q[section_index] <= section_update(section_q[section_index], wdata_i, strb_i);
      end
      if (is_tile) begin
        bg_q[bg_index].tile <= merge_bytes(bg_q[bg_index].tile, wdata_i, strb_i);
      end
      if (is_flags && strb_i[0]) begin
        bg_q[bg_index].invert_odd_row <= wdata_i[0];
        bg_q[bg_index].invert_odd_col <= wdata_i[1];
      end
      if (is_elem) begin
        elem_q[elem_index] <= merge_bytes(elem_q[elem_index], wdata_i, strb_i);
      end
      if (is_type) begin
        if (addr_i[2]) begin
          type_q[type_index] <= aux_update(type_q[type_index], wdata_i, strb_i);
        end else begin
          type_q[type_index] <= geom_update(type_q[type_index], wdata_i, strb_i);
        end
      end
    end
  end

  // RUN-START CHECK
  // The flags are registered from the stored values. The next access reaches
  // its decode at least two cycles after a write, so a START sees current flags.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      type_ok_q   <= '0;
      type_used_q <= '0;
      elem_ok_q   <= '0;
    end else begin
      for (int t = 0; t < TYPES; t++) begin
        type_ok_q[t]   <= type_entry_valid(type_q[t]) && row_bits_of(type_q[t]) >= 4'(ROW_BITS_MIN);
        type_used_q[t] <= 1'b0;
        for (int c = 0; c < N_CLUSTERS; c++) begin
          for (int m = 0; m < N_MEMS; m++) begin
            if (enable_i[c][m] && type_of(c, m) == TYPE_W'(t)) begin
              type_used_q[t] <= 1'b1;
            end
          end
        end
      end
      for (int e = 0; e < ELEMENTS; e++) begin
        elem_ok_q[e] <= elem_valid(elem_q[e]);
      end
    end
  end

  always_comb begin
    config_ok_o = (type_used_q & ~type_ok_q) == '0;
    if (section_sel_i[SEC_SPARE] && !section_valid(section_q[SEC_SPARE], elem_ok_q)) begin
      config_ok_o = 1'b0;
    end
    if (section_sel_i[SEC_ARRAY] && !section_valid(section_q[SEC_ARRAY], elem_ok_q)) begin
      config_ok_o = 1'b0;
    end
    if (section_sel_i[SEC_VERIFY] && !section_valid(section_q[SEC_VERIFY], elem_ok_q)) begin
      config_ok_o = 1'b0;
    end
  end

  // PROGRAM WRITE STROBES
  // Every accepted write marks its item for the clusters' program copies, even
  // when the value does not change. They are driven here, beside the rest of
  // the modport, because a parent driver splits the net in a hierarchical netlist.
  assign prog.wr_elem = write_i && addr_i[15:7] == 9'h001;
  assign prog.wr_bg = write_i && addr_i[15:6] == 10'h001;
  assign prog.wr_sections = write_i && addr_i[15:6] == 10'h000;
  assign prog.wr_index = addr_i[6:2];

  // OUTPUTS
  assign prog.elem = elem_q;
  assign prog.bg = bg_q;
  assign prog.section = section_q;
  assign type_table_o = type_q;

endmodule
