// PREDICTED OUTCOME OF ONE MEMORY
class tj_mem_outcome;
  int cluster;
  int mem;
  type_entry_t entry;
  phase_sel_t phases;
  repair_state_t start_state;

  bit [MAX_SPARE_ROWS-1:0] bad_rows;
  bit [MAX_SPARE_COLS-1:0] bad_cols;
  int retries;
  bit array_fail;  // the last array pass saw a failing word
  bit repairable;  // of the last analysis
  repair_state_t repair;  // new spares of the last analysis
  bit [MAX_SPARE_ROWS-1:0] suspect_rows;  // of the last verify pass
  bit [MAX_SPARE_COLS-1:0] suspect_cols;
  bit uncovered;
  verdict_e verdict;
  repair_state_t final_state;  // active register when the group is done
  mem_result_t result;

  tj_fail_t fails[$];  // every failing word in march order
  int all_failed_after[$];  // per array pass, failing words until every sub-analyzer failed, or -1
  longint cycles;  // operation and pause cycles of the passes this memory ran

  function string describe();
    return $sformatf("memory %0d.%0d %s bad rows %b cols %b retries %0d new rows %b cols %b", cluster, mem,
                     verdict.name(), bad_rows, bad_cols, retries, result.new_rows, result.new_cols);
  endfunction
endclass

// WHOLE-RUN MODEL
// A memory's outcome does not depend on its group partners, so every memory is predicted alone.
class tj_model;
  int clusters = 1;
  int mems = 1;  // memories per cluster
  type_entry_t types[TYPES];
  march_elem_t elem[ELEMENTS];
  background_t bg[BACKGROUNDS];
  section_t sections[3];  // indexed by section_e
  int budget;
  int type_map[MAX_CLUSTERS][MAX_MEMS];
  bit enable[MAX_CLUSTERS][MAX_MEMS];
  tj_fault_map faults[MAX_CLUSTERS][MAX_MEMS];
  repair_state_t start_state[MAX_CLUSTERS][MAX_MEMS];
  tj_mem_outcome outcome[MAX_CLUSTERS][MAX_MEMS];

  tj_march_model march;
  tj_bira_model bira;

  function new();
    march = new();
    bira = new();
    foreach (types[t]) types[t] = '0;
    foreach (elem[k]) elem[k] = '0;
    foreach (bg[k]) bg[k] = '0;
    foreach (sections[k]) sections[k] = '0;
    foreach (type_map[c, m]) begin
      type_map[c][m] = 0;
      enable[c][m] = 0;
      faults[c][m] = new();
      start_state[c][m] = '0;
    end
  endfunction

  // CONFIGURATION
  function type_entry_t entry_of(int cluster, int mem);
    return types[type_map[cluster][mem]];
  endfunction

  function void set_program(march_elem_t [ELEMENTS-1:0] elements, background_t [BACKGROUNDS-1:0] backgrounds,
                            section_t spare, section_t array, section_t verify);
    foreach (elem[k]) elem[k] = elements[k];
    foreach (bg[k]) bg[k] = backgrounds[k];
    sections[SEC_SPARE] = spare;
    sections[SEC_ARRAY] = array;
    sections[SEC_VERIFY] = verify;
  endfunction

  function void set_type_map(logic [MAX_CLUSTERS*MAX_MEMS*TYPE_W-1:0] map);
    foreach (type_map[c, m]) type_map[c][m] = int'(map[(c*MAX_MEMS+m)*TYPE_W+:TYPE_W]);
  endfunction

  // Fixed mix with the March C- program in every section and fault-free memories.
  function void load_mix(tj_mix_e mix);
    type_entry_t [TYPES-1:0] table_reset = mix_types(mix);
    background_t [BACKGROUNDS-1:0] backgrounds = '0;
    clusters = mix_clusters(mix);
    mems = mix_mems(mix);
    budget = mix_budget(mix);
    foreach (types[t]) types[t] = table_reset[t];
    set_type_map(mix_type_map(mix));
    foreach (enable[c, m]) begin
      bit [MAX_MEMS-1:0] mask = mix_enable(mix, c);
      enable[c][m] = c < clusters && m < mems && mask[m];
      faults[c][m].clear();
      start_state[c][m] = '0;
    end
    set_program(march_c_minus(), backgrounds, section_range(0, 5), section_range(0, 5), section_range(0, 5));
  endfunction

  // ONE PASS OVER THE BEHAVIORAL MEMORY
  protected function int run_pass(tj_mem_store store, type_entry_t e, section_e sec, bit row_map, tj_rport_t port,
                                  bit [DATA_W-1:0] compare_mask, tj_fail_phase_e phase, int round,
                                  tj_mem_outcome out, ref tj_fail_t fails[$]);
    tj_op_t ops[$];
    march.predict(e, elem, bg, sections[sec], row_map, ops);
    out.cycles += ops.size();
    fails.delete();
    foreach (ops[n]) begin
      bit [DATA_W-1:0] expected = replicate_tile(ops[n].tile);
      if (!ops[n].valid) continue;
      if (ops[n].write) store.write(ops[n].addr, expected, port);
      else if (ops[n].compare) begin
        bit [DATA_W-1:0] vec = (store.read(ops[n].addr, port) ^ expected) & compare_mask;
        if (vec != '0) begin
          tj_fail_t fail;
          fail.phase = phase;
          fail.round = round;
          fail.addr = ADDR_W'(ops[n].addr);
          fail.vec = vec;
          fails.push_back(fail);
          out.fails.push_back(fail);
        end
      end
    end
    return fails.size();
  endfunction

  // GROUP FLOW OF ONE MEMORY
  function tj_mem_outcome predict_memory(int cluster, int mem, phase_sel_t phases);
    tj_mem_outcome out = new();
    type_entry_t e = entry_of(cluster, mem);
    int rows = int'(e.spare_rows);
    int cols = int'(e.spare_cols);
    bit [DATA_W-1:0] width_mask = width_mask_of(e);
    repair_state_t active;
    tj_mem_store store;
    tj_fail_t fails[$];

    out.cluster = cluster;
    out.mem = mem;
    out.entry = e;
    out.phases = phases;
    out.start_state = state_clean(e, start_state[cluster][mem]);
    out.bad_rows = '0;
    out.bad_cols = '0;
    out.retries = 0;
    out.repair = '0;
    out.cycles = 0;
    active = out.start_state;
    store = new(e, faults[cluster][mem]);

    // spare test
    if (phases.spare && rows > 0) begin
      void'(run_pass(store, e, SEC_SPARE, 1'b1, rport_of(e, RMODE_ROW_MAP, active), width_mask, FAIL_SPARE_ROW, 0,
                     out, fails));
      foreach (fails[n]) begin
        int i = line_of(e, int'(fails[n].addr));
        if (i < rows && !active.row_committed[i]) out.bad_rows[i] = 1'b1;
      end
    end
    if (phases.spare && cols > 0) begin
      bit [DATA_W-1:0] spare_bits = '0;
      for (int j = 0; j < cols; j++) spare_bits[j] = 1'b1;
      void'(run_pass(store, e, SEC_SPARE, 1'b0, rport_of(e, RMODE_COL_MAP, active), spare_bits & width_mask,
                     FAIL_SPARE_COL, 0, out, fails));
      foreach (fails[n])
        for (int j = 0; j < cols; j++) if (fails[n].vec[j] && !active.col_committed[j]) out.bad_cols[j] = 1'b1;
    end

    // array, repair, verify and retry rounds
    if (phases.array) begin
      for (int round = 0;; round++) begin
        int failed_after = -1;
        bit verify_fail;

        bira.load(e, ~out.bad_rows, ~out.bad_cols, active);
        void'(run_pass(store, e, SEC_ARRAY, 1'b0, rport_of(e, RMODE_COMMITTED, active), width_mask, FAIL_ARRAY,
                       round, out, fails));
        foreach (fails[n]) begin
          bira.word(fails[n].addr, fails[n].vec);
          if (failed_after < 0 && bira.all_failed()) failed_after = n + 1;
        end
        out.all_failed_after.push_back(failed_after);
        out.array_fail = fails.size() > 0;
        bira.finish(out.repairable, out.repair);

        if (phases.repair) begin
          active = state_clear_new(active);
          if (out.repairable) active = state_write_new(active, out.repair);
        end

        if (!phases.verify) begin
          out.verdict = analysis_verdict(out, phases);
          break;
        end
        verify_fail = run_verify(store, e, active, round, out);
        if (!verify_fail || !out.repairable) begin
          out.verdict = verify_fail ? VERDICT_UNREPAIRABLE : analysis_verdict(out, phases);
          break;
        end
        if (!phases.repair || !retry_allowed(out, active) || out.retries >= rows + cols) begin
          out.verdict = VERDICT_VERIFY_FAIL;
          break;
        end
        out.bad_rows |= out.suspect_rows;
        out.bad_cols |= out.suspect_cols;
        active = state_clear_new(active);
        out.retries++;
      end
    end else if (phases.verify) begin
      out.verdict = run_verify(store, e, active, 0, out) ? VERDICT_VERIFY_FAIL : VERDICT_PASS;
    end else begin
      out.verdict = VERDICT_PASS;
    end

    // end of group
    if (out.verdict inside {VERDICT_UNREPAIRABLE, VERDICT_VERIFY_FAIL, VERDICT_ABORTED})
      active = state_clear_new(active);
    out.final_state = active;
    out.result = '0;
    out.result.verdict = out.verdict;
    out.result.retries = 3'(out.retries > 7 ? 7 : out.retries);
    out.result.bad_rows = out.bad_rows;
    out.result.bad_cols = out.bad_cols;
    if (out.verdict == VERDICT_REPAIRED || out.verdict == VERDICT_REPAIRABLE) begin
      out.result.new_rows = out.repair.row_en;
      out.result.new_cols = out.repair.col_en;
    end
    outcome[cluster][mem] = out;
    return out;
  endfunction

  protected function verdict_e analysis_verdict(tj_mem_outcome out, phase_sel_t phases);
    if (!out.repairable) return VERDICT_UNREPAIRABLE;
    if (!out.array_fail) return VERDICT_PASS;
    return phases.repair ? VERDICT_REPAIRED : VERDICT_REPAIRABLE;
  endfunction

  protected function bit retry_allowed(tj_mem_outcome out, repair_state_t active);
    if (out.uncovered) return 0;
    return (out.suspect_rows & active.row_committed) == '0 && (out.suspect_cols & active.col_committed) == '0;
  endfunction

  // Runs the verify pass and returns 1 when it saw a failing word.
  protected function bit run_verify(tj_mem_store store, type_entry_t e, repair_state_t active, int round,
                                    tj_mem_outcome out);
    tj_fail_t fails[$];
    bira.load_verify(e, active);
    void'(run_pass(store, e, SEC_VERIFY, 1'b0, rport_of(e, RMODE_ACTIVE, active), width_mask_of(e), FAIL_VERIFY,
                   round, out, fails));
    foreach (fails[n]) bira.verify_word(fails[n].addr, fails[n].vec);
    bira.suspects(out.suspect_rows, out.suspect_cols, out.uncovered);
    return fails.size() > 0;
  endfunction

  // Every enabled memory; a memory heavier than the budget is skipped, a disabled one not tested.
  function void predict_all(phase_sel_t phases);
    for (int c = 0; c < clusters; c++)
      for (int m = 0; m < mems; m++) begin
        tj_mem_outcome out;
        type_entry_t e = entry_of(c, m);
        if (enable[c][m] && int'(e.weight) <= budget) begin
          void'(predict_memory(c, m, phases));
          continue;
        end
        out = new();
        out.cluster = c;
        out.mem = m;
        out.entry = e;
        out.phases = phases;
        out.start_state = state_clean(e, start_state[c][m]);
        out.final_state = out.start_state;
        out.verdict = enable[c][m] ? VERDICT_SKIPPED : VERDICT_NOT_TESTED;
        out.result = '0;
        out.result.verdict = out.verdict;
        outcome[c][m] = out;
      end
  endfunction

  // TEST TIME
  // Operation and pause cycles of a fault-free memory of type e through the selected phases.
  function longint group_time(type_entry_t e, phase_sel_t phases);
    longint total = 0;
    if (phases.spare && e.spare_rows != 0) total += march.section_cycles(e, elem, sections[SEC_SPARE], 1'b1);
    if (phases.spare && e.spare_cols != 0) total += march.section_cycles(e, elem, sections[SEC_SPARE], 1'b0);
    if (phases.array) total += march.section_cycles(e, elem, sections[SEC_ARRAY], 1'b0);
    if (phases.verify) total += march.section_cycles(e, elem, sections[SEC_VERIFY], 1'b0);
    return total;
  endfunction

  // Enabled memories of each cluster in full groups of up to four of one type. The terms are
  // the busiest cluster's summed group time and the sum of weight times time over all groups.
  protected function void bound_terms(phase_sel_t phases, output longint busiest, output longint weighted);
    busiest = 0;
    weighted = 0;
    for (int c = 0; c < clusters; c++) begin
      longint cluster_time = 0;
      for (int t = 0; t < TYPES; t++) begin
        int count = 0;
        longint time_of_group = group_time(types[t], phases);
        for (int m = 0; m < mems; m++)
          if (enable[c][m] && type_map[c][m] == t && int'(types[t].weight) <= budget) count++;
        for (int left = count; left > 0; left -= LANES) begin
          int members = left < LANES ? left : LANES;
          cluster_time += time_of_group;
          weighted += longint'(members) * types[t].weight * time_of_group;
        end
      end
      if (cluster_time > busiest) busiest = cluster_time;
    end
  endfunction

  // Rounded up to whole cycles.
  function longint lower_bound_cycles(phase_sel_t phases);
    longint busiest, weighted, spread;
    bound_terms(phases, busiest, weighted);
    spread = budget > 0 ? (weighted + budget - 1) / budget : 0;
    return busiest > spread ? busiest : spread;
  endfunction

  // The same bound without rounding (68,437.3 cycles for MIX_C).
  function real lower_bound_real(phase_sel_t phases);
    longint busiest, weighted;
    real spread;
    bound_terms(phases, busiest, weighted);
    spread = budget > 0 ? real'(weighted) / budget : 0.0;
    return real'(busiest) > spread ? real'(busiest) : spread;
  endfunction

  // REPAIR CHAIN
  // Appends one memory's segment, bit 0 (the first to leave the chain) first.
  static function void chain_segment(type_entry_t e, repair_state_t st, ref bit bits[$]);
    int line_bits = int'(line_bits_of(e));
    for (int i = 0; i < int'(e.spare_rows); i++) begin
      bits.push_back(st.row_en[i]);
      for (int k = 0; k < line_bits; k++) bits.push_back(st.row_addr[i][k]);
    end
    for (int j = 0; j < int'(e.spare_cols); j++) begin
      bits.push_back(st.col_en[j]);
      for (int k = 0; k < BIT_W; k++) bits.push_back(st.col_bit[j][k]);
    end
    if (e.spare_rows == 0 && e.spare_cols == 0) bits.push_back(1'b0);  // pad flop, holds no repair
  endfunction

  // A cluster's chain contents in stream order (slot 0, the last collar, first), taken from
  // the predicted final states, or from the starting states of memories not predicted.
  function void cluster_chain(int cluster, bit new_only, ref bit bits[$]);
    bits.delete();
    for (int slot = 0; slot < mems; slot++) begin
      int m = mems - 1 - slot;
      type_entry_t e = entry_of(cluster, m);
      repair_state_t st = outcome[cluster][m] != null ? outcome[cluster][m].final_state
                                                      : state_clean(e, start_state[cluster][m]);
      chain_segment(e, new_only ? state_new_only(st) : st, bits);
    end
  endfunction

  // FUSE PASS
  // Records of a pass as captured with MG_CAPTURE_NEW from the final states, in the pass order
  // of the fuse model.
  function void pass_records(ref tj_fuse_record_t records[$]);
    tj_fuse_model order = new();
    repair_state_t states[int];
    order.clusters = clusters;
    order.mems = mems;
    order.types = types;
    order.type_map = type_map;
    for (int c = 0; c < clusters; c++)
      for (int m = 0; m < mems; m++) begin
        type_entry_t e = entry_of(c, m);
        repair_state_t st = outcome[c][m] != null ? outcome[c][m].final_state : state_clean(e, start_state[c][m]);
        states[c*MAX_MEMS+m] = state_new_only(st);
      end
    order.records_of(states, records);
  endfunction

  // Repair state of one memory after boot from valid passes, oldest first. A later record for
  // the same spare wins, and every loaded spare is committed.
  function repair_state_t boot_state(int cluster, int mem, tj_fuse_record_t records[$]);
    repair_state_t st = '0;
    foreach (records[n]) begin
      if (records[n].cluster != cluster || records[n].mem != mem) continue;
      if (records[n].col) begin
        st.col_en[records[n].spare] = 1'b1;
        st.col_bit[records[n].spare] = BIT_W'(records[n].addr);
      end else begin
        st.row_en[records[n].spare] = 1'b1;
        st.row_addr[records[n].spare] = ROW_W'(records[n].addr);
      end
    end
    st.row_committed = st.row_en;
    st.col_committed = st.col_en;
    return state_clean(entry_of(cluster, mem), st);
  endfunction

  function int chain_length(int cluster);
    int length = 0;
    for (int m = 0; m < mems; m++) length += int'(seg_len_of(entry_of(cluster, m)));
    return length;
  endfunction
endclass
