// DIAGNOSIS LOG ENTRY
typedef struct {
  int              number;  // cluster * 32 + index
  section_e        phase;
  bit [ADDR_W-1:0] addr;
  bit [DATA_W-1:0] vec;
} tj_log_entry_t;

localparam int LOG_ENTRIES = 512;
localparam int LOG_WORDS = 6;  // DIAG_DATA words per entry

// DIAGNOSIS LOG
// Words arrive one memory at a time, each memory's words in march order. Memory order comes
// from the scheduler, so the caller adds memories in the order the log shows them.
class tj_diag_model;
  tj_log_entry_t entries[$];
  longint unsigned overflow;
  longint unsigned received;

  function void clear();
    entries.delete();
    overflow = 0;
    received = 0;
  endfunction

  function void add(tj_log_entry_t entry);
    received++;
    if (entries.size() < LOG_ENTRIES) entries.push_back(entry);
    else if (overflow != 64'hFFFF_FFFF) overflow++;
  endfunction

  static function section_e section_of(tj_fail_phase_e phase);
    case (phase)
      FAIL_SPARE_ROW, FAIL_SPARE_COL: return SEC_SPARE;
      FAIL_ARRAY: return SEC_ARRAY;
      default: return SEC_VERIFY;
    endcase
  endfunction

  // Failing words one memory sends when it runs alone. A group of one whose last analysis
  // found it unrepairable skips verify, so the model's verify words of that round never arrive.
  static function void memory_words(tj_mem_outcome out, ref tj_log_entry_t words[$]);
    words.delete();
    foreach (out.fails[n]) begin
      tj_log_entry_t entry;
      if (out.fails[n].phase == FAIL_VERIFY && out.fails[n].round == out.retries && !out.repairable &&
          out.phases.array)
        continue;
      entry.number = out.cluster * MAX_MEMS + out.mem;
      entry.phase = section_of(out.fails[n].phase);
      entry.addr = out.fails[n].addr;
      entry.vec = out.fails[n].vec & width_mask_of(out.entry);
      words.push_back(entry);
    end
  endfunction

  function void add_memory(tj_mem_outcome out);
    tj_log_entry_t words[$];
    memory_words(out, words);
    foreach (words[n]) add(words[n]);
  endfunction

  // DIAG_DATA word k of an entry.
  static function bit [31:0] data_word(tj_log_entry_t entry, int k);
    bit [31:0] word = '0;
    if (k == 0) begin
      word[9:0] = 10'(entry.number);
      word[11:10] = 2'(entry.phase);
      word[28:16] = entry.addr;
      return word;
    end
    return entry.vec[32*(k-1)+:32];
  endfunction

  static function tj_log_entry_t entry_of(bit [31:0] words[LOG_WORDS]);
    tj_log_entry_t entry;
    entry.number = int'(words[0][9:0]);
    entry.phase = section_e'(words[0][11:10]);
    entry.addr = words[0][28:16];
    entry.vec = '0;
    for (int k = 1; k < LOG_WORDS; k++) entry.vec[32*(k-1)+:32] = words[k];
    return entry;
  endfunction

  static function string entry_text(tj_log_entry_t entry);
    return $sformatf("memory %0d.%0d phase %0d address 0x%0h vector %h", entry.number / MAX_MEMS,
                     entry.number % MAX_MEMS, entry.phase, entry.addr, entry.vec);
  endfunction
endclass
