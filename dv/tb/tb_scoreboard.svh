// PORT SCOREBOARD
// Splits one memory's port log into sections by the repair mode in force and matches each
// section, cycle by cycle from its first operation, against the march model.
typedef struct {
  rmode_e          rmode;
  longint unsigned first_cycle;
  longint unsigned last_cycle;
  int              first_op;  // index into the memory's log
  int              op_count;
} tb_section_t;

class tb_scoreboard;
  tj_march_model march = new();
  int checked_sections;
  int checked_ops;
  string problems[$];

  function void problem(string text);
    problems.push_back(text);
    if (problems.size() <= 20) $display("[%0d] SCOREBOARD: %s", cycle, text);
  endfunction

  static function string mem_name(int number);
    return $sformatf("%0d.%0d", number / MAX_MEMS, number % MAX_MEMS);
  endfunction

  // SECTIONS OF ONE LOG
  function void split(tb_sram sram, ref tb_section_t sections[$]);
    sections.delete();
    foreach (sram.ops[k]) begin
      mem_op_t op = sram.ops[k];
      if (!op.in_group) continue;
      if (sections.size() == 0 || sections[$].rmode != op.rmode) begin
        tb_section_t s;
        s.rmode = op.rmode;
        s.first_cycle = op.cycle;
        s.first_op = k;
        s.op_count = 0;
        sections.push_back(s);
      end
      sections[$].last_cycle = op.cycle;
      sections[$].op_count++;
    end
  endfunction

  static function bit section_of(rmode_e mode, output section_e sec, output bit row_map);
    row_map = 0;
    case (mode)
      RMODE_ROW_MAP: begin
        sec = SEC_SPARE;
        row_map = 1;
      end
      RMODE_COL_MAP: sec = SEC_SPARE;
      RMODE_COMMITTED: sec = SEC_ARRAY;
      RMODE_ACTIVE: sec = SEC_VERIFY;
      default: return 0;
    endcase
    return 1;
  endfunction

  // Match one section. A section may stop early only where cut_ok says so (early exit or abort).
  function bit check_section(tb_sram sram, tb_program prog, tb_section_t s, bit cut_ok,
                             repair_state_t committed, output bit cut);
    section_e sec;
    bit row_map;
    march_elem_t elems[32];
    background_t bgs[8];
    tj_op_t expected[$];
    int k;
    bit ok = 1;
    string name = mem_name(sram.number);
    tj_rport_t port;

    cut = 0;
    if (!section_of(s.rmode, sec, row_map)) begin
      problem($sformatf("memory %s: %0d operations with repair mode %s at cycle %0d", name, s.op_count,
                        s.rmode.name(), s.first_cycle));
      return 0;
    end
    foreach (elems[e]) elems[e] = prog.elem[e];
    foreach (bgs[b]) bgs[b] = prog.bg[b];
    march.predict(sram.entry, elems, bgs, prog.section[sec], row_map, expected);
    checked_sections++;

    // repair port of the section, except verify, whose spares the run itself chose
    if (s.rmode != RMODE_ACTIVE) port = rport_of(sram.entry, s.rmode, committed);

    k = s.first_op;
    for (int n = 0; n < expected.size(); n++) begin
      longint unsigned at = s.first_cycle + longint'(n);
      bit present = k < s.first_op + s.op_count && sram.ops[k].cycle == at;
      if (!expected[n].valid) begin
        if (present) begin
          problem($sformatf("memory %s %s: operation at cycle %0d, expected idle (step %0d)", name, s.rmode.name(), at, n));
          return 0;
        end
        continue;
      end
      if (!present) begin
        if (cut_ok && k >= s.first_op + s.op_count) begin
          cut = 1;
          return ok;
        end
        problem($sformatf("memory %s %s: no operation at cycle %0d (step %0d of %0d, expected %s 0x%0h)", name,
                          s.rmode.name(), at, n, expected.size(), expected[n].write ? "write" : "read",
                          expected[n].addr));
        return 0;
      end
      if (sram.ops[k].write != expected[n].write || int'(sram.ops[k].addr) != expected[n].addr) begin
        problem($sformatf("memory %s %s: cycle %0d step %0d is %s 0x%0h, expected %s 0x%0h", name, s.rmode.name(), at,
                          n, sram.ops[k].write ? "write" : "read", sram.ops[k].addr,
                          expected[n].write ? "write" : "read", expected[n].addr));
        return 0;
      end
      if (expected[n].write &&
          (sram.ops[k].wdata & sram.width_mask) != (replicate_tile(expected[n].tile) & sram.width_mask)) begin
        problem($sformatf("memory %s %s: cycle %0d write data %h, expected tile %h", name, s.rmode.name(), at,
                          sram.ops[k].wdata, expected[n].tile));
        ok = 0;
      end
      if (s.rmode != RMODE_ACTIVE && ok && !same_port(sram, sram.ops[k].repair, port)) begin
        problem($sformatf("memory %s %s: cycle %0d repair port %h, expected %h", name, s.rmode.name(), at,
                          sram.ops[k].repair, port));
        ok = 0;
      end
      checked_ops++;
      k++;
    end
    if (k != s.first_op + s.op_count) begin
      problem($sformatf("memory %s %s: %0d operations past the section's end at cycle %0d", name, s.rmode.name(),
                        s.first_op + s.op_count - k, sram.ops[k].cycle));
      ok = 0;
    end
    return ok;
  endfunction

  // Enables must agree, and the address or bit of every enabled spare.
  static function bit same_port(tb_sram sram, tj_rport_t seen, tj_rport_t expected);
    for (int i = 0; i < MAX_SPARE_ROWS; i++) begin
      if (seen.rr_en[i] != expected.rr_en[i]) return 0;
      if (expected.rr_en[i] && seen.rr_addr[i] != expected.rr_addr[i]) return 0;
    end
    for (int j = 0; j < MAX_SPARE_COLS; j++) begin
      if (seen.rc_en[j] != expected.rc_en[j]) return 0;
      if (expected.rc_en[j] && seen.rc_bit[j] != expected.rc_bit[j]) return 0;
    end
    return 1;
  endfunction
endclass
