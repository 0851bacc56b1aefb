// MARCH PROGRAM IMAGE
class tb_program;
  march_elem_t [ELEMENTS-1:0] elem;
  background_t [BACKGROUNDS-1:0] bg;
  section_t [2:0] section;  // indexed by section_e

  function new();
    elem = '0;
    bg = '0;
    section = '0;
  endfunction

  static function march_elem_t march(bit down, bit fast_col, int background, march_op_e ops[$]);
    march_elem_t e = '0;
    e.down = down;
    e.fast_col = fast_col;
    e.background = BG_W'(background);
    e.op_count = 3'(ops.size());
    foreach (ops[i]) e.ops[i] = ops[i];
    return e;
  endfunction

  static function march_elem_t pause(int cycles);
    march_elem_t e = '0;
    e.pause = 1'b1;
    {e.reserved[23:20], e.ops, e.op_count, e.background, e.fast_col, e.down} = PAUSE_W'(cycles);
    return e;
  endfunction

  function void set_section(section_e which, int first, int last);
    section[which].first = ELEM_W'(first);
    section[which].last = ELEM_W'(last);
  endfunction

  // STANDARD PROGRAMS
  // Spare 0..2: a short stuck-at march. Array 3..8: March C-. Verify 9..12: a fast-column
  // checkerboard march with a pause, so every section writes before it reads.
  static function tb_program standard();
    tb_program p = new();
    p.bg[0] = '{invert_odd_col: 1'b0, invert_odd_row: 1'b0, tile: 32'h0000_0000};
    p.bg[1] = '{invert_odd_col: 1'b0, invert_odd_row: 1'b1, tile: 32'h5555_5555};
    p.bg[2] = '{invert_odd_col: 1'b1, invert_odd_row: 1'b1, tile: 32'h0F0F_3C3C};
    p.elem[0] = march(0, 0, 0, '{OP_W0});
    p.elem[1] = march(0, 0, 0, '{OP_R0, OP_W1});
    p.elem[2] = march(1, 0, 0, '{OP_R1});
    p.elem[3] = march(0, 0, 0, '{OP_W0});
    p.elem[4] = march(0, 0, 0, '{OP_R0, OP_W1});
    p.elem[5] = march(0, 0, 0, '{OP_R1, OP_W0});
    p.elem[6] = march(1, 0, 0, '{OP_R0, OP_W1});
    p.elem[7] = march(1, 0, 0, '{OP_R1, OP_W0});
    p.elem[8] = march(0, 0, 0, '{OP_R0});
    p.elem[9] = march(1, 1, 1, '{OP_W1});
    p.elem[10] = pause(7);
    p.elem[11] = march(0, 1, 1, '{OP_R1, OP_W0, OP_R0});
    p.elem[12] = march(1, 0, 2, '{OP_W1, OP_R1});
    p.set_section(SEC_SPARE, 0, 2);
    p.set_section(SEC_ARRAY, 3, 8);
    p.set_section(SEC_VERIFY, 9, 12);
    return p;
  endfunction

  // March C- alone in elements 0..5, every section on it, as the test-time mixes use.
  static function tb_program march_c_minus();
    tb_program p = new();
    p.elem = tj_dv_pkg::march_c_minus();
    p.set_section(SEC_SPARE, 0, 5);
    p.set_section(SEC_ARRAY, 0, 5);
    p.set_section(SEC_VERIFY, 0, 5);
    return p;
  endfunction

  // Random program: every section begins with a full write and holds only complete march
  // elements, so the memory's random initial contents never reach a compared read.
  static function tb_program random(int seed);
    tb_program p = new();
    int next = 0;
    process::self().srandom(seed);
    foreach (p.bg[k])
      p.bg[k] = '{invert_odd_col: 1'($urandom), invert_odd_row: 1'($urandom), tile: $urandom};
    for (int s = 0; s < 3; s++) begin
      int first = next;
      int count = $urandom_range(2, 5);
      march_op_e value = march_op_e'($urandom_range(2, 3));  // W0 or W1
      p.elem[next++] = march($urandom_range(1), $urandom_range(1), $urandom_range(7), '{value});
      for (int k = 1; k < count; k++) begin
        march_op_e ops[$];
        bit [BG_W-1:0] background = p.elem[first].background;
        bit now = value == OP_W1;
        int length = $urandom_range(1, 6);

        if ($urandom_range(5) == 0) begin
          p.elem[next++] = pause($urandom_range(1, 9));
          continue;
        end

        // reads expect what the previous write left, writes flip the expectation
        for (int n = 0; n < length; n++) begin
          if ($urandom_range(1) || n == 0) ops.push_back(now ? OP_R1 : OP_R0);
          else begin
            now = !now;
            ops.push_back(now ? OP_W1 : OP_W0);
          end
        end
        value = now ? OP_W1 : OP_W0;
        p.elem[next++] = march($urandom_range(1), $urandom_range(1), background, ops);
      end
      p.set_section(section_e'(s), first, next - 1);
    end
    return p;
  endfunction
endclass
