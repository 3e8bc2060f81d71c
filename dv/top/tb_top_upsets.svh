  // instance paths from the design's hierarchy listing
  `define CRS_RING_MACRO(m) u0.u_dut.u_capture.g_ring[m].u_ring.g_macro.u_ram.u_macro
  `define CRS_BANK_MACRO(b, m) u0.u_dut.u_tree.g_bank[b].u_bank.g_macro[m].u_ram.g_macro.u_ram.u_macro
  `define CRS_TMR_COPY(c) u0.u_dut.u_regfile.u_config.g_cfg[0].g_word.u_active.g_copy[c].u_copy

  task automatic flip_ring(int macro_index, int address, int bit_index);
    case (macro_index)
      0: `CRS_RING_MACRO(0).flip_bit(address, bit_index);
      1: `CRS_RING_MACRO(1).flip_bit(address, bit_index);
      2: `CRS_RING_MACRO(2).flip_bit(address, bit_index);
      3: `CRS_RING_MACRO(3).flip_bit(address, bit_index);
      4: `CRS_RING_MACRO(4).flip_bit(address, bit_index);
      5: `CRS_RING_MACRO(5).flip_bit(address, bit_index);
      6: `CRS_RING_MACRO(6).flip_bit(address, bit_index);
      default: `CRS_RING_MACRO(7).flip_bit(address, bit_index);
    endcase
  endtask

  task automatic flip_bank(int bank, int node, int bit_index);
    case ({bank[0], node[12:11]})
      0: `CRS_BANK_MACRO(0, 0).flip_bit(node[10:0], bit_index);
      1: `CRS_BANK_MACRO(0, 1).flip_bit(node[10:0], bit_index);
      2: `CRS_BANK_MACRO(0, 2).flip_bit(node[10:0], bit_index);
      3: `CRS_BANK_MACRO(0, 3).flip_bit(node[10:0], bit_index);
      4: `CRS_BANK_MACRO(1, 0).flip_bit(node[10:0], bit_index);
      5: `CRS_BANK_MACRO(1, 1).flip_bit(node[10:0], bit_index);
      6: `CRS_BANK_MACRO(1, 2).flip_bit(node[10:0], bit_index);
      default: `CRS_BANK_MACRO(1, 3).flip_bit(node[10:0], bit_index);
    endcase
  endtask

  // one copy of the active WINDOW word; flipped between clock edges
  task automatic flip_tmr(int copy, int bit_index);
    @(negedge clk);
    case (copy)
      0: `CRS_TMR_COPY(0).word_reg[bit_index] = ~`CRS_TMR_COPY(0).word_reg[bit_index];
      1: `CRS_TMR_COPY(1).word_reg[bit_index] = ~`CRS_TMR_COPY(1).word_reg[bit_index];
      default: `CRS_TMR_COPY(2).word_reg[bit_index] = ~`CRS_TMR_COPY(2).word_reg[bit_index];
    endcase
  endtask

  // error log entries as read and popped, and the flips they must match
  typedef struct {
    int memory;
    int address;
    bit uncorrectable;
  } errlog_entry_t;
  errlog_entry_t errlog_entries[$];
  errlog_entry_t errlog_expected[$];
  bit errlog_overflow_seen = 0;

  function automatic void expect_logged(int memory, int address, bit uncorrectable);
    errlog_entry_t entry;
    entry.memory = memory;
    entry.address = address;
    entry.uncorrectable = uncorrectable;
    errlog_expected.push_back(entry);
  endfunction

  // read the oldest entry and pop it, as many times as the log holds entries
  task automatic pop_errlog();
    logic [31:0] status;
    logic [31:0] entry;
    u0.read_ok(REG_ERRLOG_STATUS, status);
    if (status[8]) errlog_overflow_seen = 1;
    check(status[4:0] <= 16, $sformatf("ERRLOG_STATUS %08h: more than 16 entries held", status));
    repeat (int'(status[4:0])) begin
      errlog_entry_t seen;
      u0.read_ok(REG_ERRLOG_ENTRY, entry);
      check(entry[31], $sformatf("ERRLOG_ENTRY with %0d entries held: expected VALID, seen %08h", status[4:0], entry));
      seen.memory = int'(entry[21:16]);
      seen.address = int'(entry[15:0]);
      seen.uncorrectable = entry[30];
      if (entry[31]) errlog_entries.push_back(seen);
      u0.queue_write(REG_CMD, 32'h8);
      u0.flush();
    end
  endtask

  // every entry matches a flip (memory -1 matches any), every flip with a memory is logged, the log is
  // empty afterwards, and without overflow the entries add up to CE and UE
  task automatic check_errlog(bit counts_exact = 1);
    logic [31:0] status;
    logic [31:0] entry;
    logic [31:0] corrected;
    logic [31:0] uncorrectable;
    int logged_ce = 0;
    int logged_ue = 0;
    pop_errlog();
    u0.read_ok(REG_ERRLOG_STATUS, status);
    check(status[4:0] == 0, $sformatf("ERRLOG_STATUS after popping every entry: expected 0 held, seen %08h", status));
    u0.read_ok(REG_ERRLOG_ENTRY, entry);
    check(!entry[31], $sformatf("ERRLOG_ENTRY of an empty log: expected VALID 0, seen %08h", entry));
    foreach (errlog_entries[i]) begin
      bit matched = 0;
      foreach (errlog_expected[j])
        if ((errlog_expected[j].memory < 0 || errlog_expected[j].memory == errlog_entries[i].memory) &&
            errlog_expected[j].address == errlog_entries[i].address &&
            errlog_expected[j].uncorrectable == errlog_entries[i].uncorrectable)
          matched = 1;
      check(matched, $sformatf("error log entry memory %0d word %0d UE %0b matches no flip", errlog_entries[i].memory,
                               errlog_entries[i].address, errlog_entries[i].uncorrectable));
      if (errlog_entries[i].uncorrectable) logged_ue++;
      else logged_ce++;
    end
    foreach (errlog_expected[j]) begin
      bit found = 0;
      if (errlog_expected[j].memory < 0) continue;
      foreach (errlog_entries[i])
        if (errlog_expected[j].memory == errlog_entries[i].memory &&
            errlog_expected[j].address == errlog_entries[i].address)
          found = 1;
      check(found || errlog_overflow_seen, $sformatf("flip in memory %0d word %0d (UE %0b) never logged",
                                                     errlog_expected[j].memory, errlog_expected[j].address,
                                                     errlog_expected[j].uncorrectable));
    end
    u0.read_ok(CNT_CE, corrected);
    u0.read_ok(CNT_UE, uncorrectable);
    $display("error log: %0d corrected and %0d uncorrectable entries popped, CE %0d, UE %0d, overflow %0b", logged_ce,
             logged_ue, corrected, uncorrectable, errlog_overflow_seen);
    if (counts_exact && !errlog_overflow_seen) begin
      check(logged_ce == int'(corrected), $sformatf("error log: %0d corrected entries, CE %0d", logged_ce, corrected));
      check(logged_ue == int'(uncorrectable),
            $sformatf("error log: %0d uncorrectable entries, UE %0d", logged_ue, uncorrectable));
    end
  endtask

  // ring word of channel c holding frame seq: macro c / 2, word {c[0], seq / 4 mod 1024}
  task automatic flip_capture(int channel, longint unsigned seq, int bits, bit watched = 0);
    int address = (channel % 2) * 1024 + int'((seq / 4) % 1024);
    int first = $urandom_range(63);
    if (watched) watch_word(channel / 2, address, bits);
    flip_ring(channel / 2, address, first);
    if (bits == 2) flip_ring(channel / 2, address, (first + 1 + $urandom_range(62)) % 64);
    expect_logged(channel / 2, address, bits == 2);
  endtask

  // the record of the event at the flip: checked against the model with the UE flags taken from the DUT,
  // and never classified when a UE flag is set
  task automatic check_flagged_records();
    for (int position = 0; position < int'(u0.desc_prod_seen); position++) begin
      logic [63:0] word0 = memory_read(longint'(DESC_RING) + 256 * (position % 16));
      logic [63:0] word3 = memory_read(longint'(DESC_RING) + 256 * (position % 16) + 24);
      logic [15:0] flags = word0[31:16];
      if (flags[FLAG_WINDOW_UE] || flags[FLAG_BANK_UE] || flags[FLAG_FE_UE])
        check(word3[19:16] == 4'hF && flags[FLAG_UNCLASSIFIED],
              $sformatf("event %0d flagged %04h after a double flip has class %0d", word0[63:32], flags,
                        word3[19:16]));
    end
  endtask

  // single flips in a ring word of a window and in a TMR word: outputs unchanged, CE and TMR_FIX counted
  task automatic test_upset_single();
    longint unsigned onset;
    bring_up(512, 128, 64);
    onset = u0.u_adc.frame + 400;
    impact_in(400);
    u0.wait_frames(420);
    flip_capture(3, onset - 40, 1);
    flip_tmr(1, 5);
    u0.wait_frames(1200);
    onset = u0.u_adc.frame + 300;
    impact_in(300, 2500.0, 12, 1);
    u0.wait_frames(330);
    flip_capture(12, onset + 4, 1);
    u0.wait_frames(1200);
    finish();
    expect_counter(CNT_CE, "CE after two single flips", 2, 4);
    expect_counter(CNT_UE, "UE after single flips", 0);
    expect_counter(CNT_TMR_FIX, "TMR_FIX after one flipped copy", 1);
    check_errlog();
  endtask

  // double flips: the ring word's event is flagged WINDOW_UE and unclassified; two TMR copies are voted out
  task automatic test_upset_double();
    longint unsigned onset;
    bring_up(512, 128, 64);
    u0.observed_flags = CRS_UE_FLAGS;
    onset = u0.u_adc.frame + 400;
    impact_in(400);
    u0.wait_frames(420);
    flip_capture(3, onset - 40, 2);
    flip_tmr(0, 2);
    flip_tmr(2, 9);
    u0.wait_frames(1200);
    impact_in(300, 2500.0, 12, 1);
    u0.wait_frames(1400);
    finish();
    check_flagged_records();
    expect_counter(CNT_UE, "UE after one double flip", 1, 2);
    expect_counter(CNT_TMR_FIX, "TMR_FIX after two flipped copies", 1, 2);
    check_errlog();
  endtask

  // the DUT's BANKb_STATE.BAD against the model's, which must know it by now
  task automatic check_bank_bad(int bank, string when);
    logic [31:0] value;
    int state = crs_model_bank_state(u0.model, bank);
    u0.read_ok(reg_bank_state(bank), value);
    check(state >= 0, $sformatf("bank %0d %s: the model does not know yet whether it is BAD", bank, when));
    if (state >= 0)
      check(value[8] == state[0], $sformatf("bank %0d %s: BAD %0b, model %0d (BANKb_STATE %08h)", bank, when,
                                            value[8], state, value));
  endtask

  // BANK_CLEAR of a bank that nothing uses, and its init sweep
  task automatic clear_bank(int bank, string name);
    logic [31:0] value;
    u0.command(bank == 0, bank == 1, 0, 0);
    u0.flush();
    u0.wait_cycles(2300);
    u0.read_ok(reg_bank_state(bank), value);
    check(value[9:8] == 0, $sformatf("%s: bank %0d after BANK_CLEAR: expected neither BAD nor busy, seen %08h", name,
                                     bank, value));
  endtask

  // a double flip in a root node of the active bank, told to the model: the walk that meets it gives BANK_UE and
  // marks the bank BAD, the commit back to it is refused, and BANK_CLEAR makes it loadable again
  task automatic test_upset_bank();
    bit refused;
    int node;
    bring_up(512, 128, 64);
    u0.build_ensemble(0, 32, 3, 35);
    u0.load_bank(0, 32, 3, 16'hB0B0);
    u0.flush();
    node = u0.bank_roots[1][$urandom_range(63)];
    flip_bank(1, node, 7);
    flip_bank(1, node, 40);
    u0.note_bank_upset(1, 0, node, 2);
    expect_logged(12 + node / 2048, node % 2048, 1);
    impact_in(300);
    u0.wait_frames(1400);
    check_bank_bad(1, "after a walk over the double-flipped node");
    u0.set_classify(1, 0);
    u0.commit(refused);
    u0.read_check(REG_COMMIT, "COMMIT after a commit selecting bank 1");
    check(refused == (crs_model_bank_state(u0.model, 1) == 1),
          $sformatf("commit selecting bank 1: REFUSED %0b, model bank state %0d", refused,
                    crs_model_bank_state(u0.model, 1)));
    u0.set_classify(0, 0);
    u0.commit_ok();
    impact_in(300, 4000.0, 6, 2);
    u0.wait_frames(1400);
    clear_bank(1, "upset_bank");
    check_bank_bad(1, "after BANK_CLEAR");
    u0.build_ensemble(1, 8, 2, 50);
    u0.load_bank(1, 8, 2, 16'hB111);
    u0.flush();
    u0.check_bank(1, 4);
    u0.set_classify(1, 0);
    u0.commit_ok();
    impact_in(300, 3500.0, 1, 2);
    u0.wait_frames(1400);
    finish();
    check_flagged_records();
    check_errlog();
  endtask

  // empty the log, then COUNTERS_CLEAR, so that CE, UE, OVERFLOW and the record count start from zero for the
  // next burst
  task automatic open_burst(string name);
    logic [31:0] value;
    pop_errlog();
    u0.clear_counters();
    u0.clear_irq((32'h1 << IRQ_ERRLOG_OVERFLOW) | (32'h1 << IRQ_CE) | (32'h1 << IRQ_UE));
    u0.flush();
    u0.read_ok(REG_ERRLOG_STATUS, value);
    check(value == 0, $sformatf("error_burst %s: ERRLOG_STATUS %08h after popping and COUNTERS_CLEAR, expected 0",
                                name, value));
    u0.read_ok(CNT_CE, value);
    check(value == 0, $sformatf("error_burst %s: CE %0d after COUNTERS_CLEAR", name, value));
    u0.read_ok(CNT_UE, value);
    check(value == 0, $sformatf("error_burst %s: UE %0d after COUNTERS_CLEAR", name, value));
    errlog_entries.delete();
    errlog_expected.delete();
    errlog_overflow_seen = 0;
    crs_tb_arrays_pkg::post(crs_tb_arrays_pkg::ARRAY_UNWATCH, -1, 0, 0);
    crs_tb_mem_ids_pkg::watched_user_reads.delete();
    crs_tb_arrays_pkg::watch_found_ce.delete();
    crs_tb_arrays_pkg::watch_found_ue.delete();
    crs_tb_arrays_pkg::watch_found_worse.delete();
    crs_tb_arrays_pkg::watch_distance.delete();
    burst_words.delete();
    burst_found.delete();
  endtask

  // macro words flipped in a burst, each watched from before its first flip
  typedef struct {
    int memory;
    int address;
    int array;
    int bits;
  } burst_word_t;
  burst_word_t burst_words[$];

  // reads that found each flipped word in error, keyed by memory * 4096 + address
  int burst_found[int];

  task automatic watch_word(int memory, int address, int bits);
    burst_word_t word;
    word.memory = memory;
    word.address = address;
    word.bits = bits;
    word.array = -1;
    foreach (crs_tb_arrays_pkg::array_path[a]) if (macro_memory(a) == memory) word.array = a;
    check(word.array >= 0, $sformatf("error_burst: no macro of memory %0d in the registry", memory));
    if (word.array < 0) return;
    crs_tb_arrays_pkg::post(crs_tb_arrays_pkg::ARRAY_WATCH, word.array, address, 0);
    crs_tb_mem_ids_pkg::watched_user_reads[memory*4096+address] = 0;
    burst_words.push_back(word);
  endtask

  // The counting rule of the interface specification (Errors) over the watched words. CE and UE must equal the
  // reads, by any reader, that returned a watched word with one or two bits flipped. Every flipped word must be
  // found. With the sweep off, a single flip may be found by its user reads and by one rescan read of its block,
  // and a double flip by each user read and each rescan of its block. A rescan needs a mark, which only a user
  // read's correction in that block sets, so the user reads of the block's single flips bound the rescans. Every
  // single flip must be written back by the end.
  task automatic check_burst_reads(string name, output int expected_ce, output int expected_ue);
    int block_single_reads[int];
    int found_ce[$];
    int found_ue[$];
    int user_reads[$];
    int extra_ce = 0;
    int extra_ue = 0;
    expected_ce = 0;
    expected_ue = 0;
    foreach (crs_tb_arrays_pkg::array_path[a])
      if (crs_tb_arrays_pkg::array_macro[a]) crs_tb_arrays_pkg::post(crs_tb_arrays_pkg::ARRAY_MEASURE, a, 0, 0);
    foreach (burst_words[i]) begin
      int key = crs_tb_arrays_pkg::watch_key(burst_words[i].array, burst_words[i].address);
      int reads = crs_tb_mem_ids_pkg::watched_user_reads[burst_words[i].memory*4096+burst_words[i].address];
      found_ce.push_back(crs_tb_arrays_pkg::watch_found_ce[key]);
      found_ue.push_back(crs_tb_arrays_pkg::watch_found_ue[key]);
      user_reads.push_back(reads);
      check(crs_tb_arrays_pkg::watch_found_worse[key] == 0,
            $sformatf("error_burst %s: memory %0d word %0d read with more than two bits flipped", name,
                      burst_words[i].memory, burst_words[i].address));
      if (burst_words[i].bits == 1) begin
        int block = burst_words[i].memory * 64 + burst_words[i].address / 64;
        if (!block_single_reads.exists(block)) block_single_reads[block] = 0;
        block_single_reads[block] += reads;
      end
    end
    foreach (burst_words[i]) begin
      int block = burst_words[i].memory * 64 + burst_words[i].address / 64;
      int rescans = block_single_reads.exists(block) ? block_single_reads[block] : 0;
      int key = crs_tb_arrays_pkg::watch_key(burst_words[i].array, burst_words[i].address);
      string word = $sformatf("error_burst %s: memory %0d word %0d flipped %0s", name, burst_words[i].memory,
                              burst_words[i].address, burst_words[i].bits == 2 ? "twice" : "once");
      expected_ce += found_ce[i];
      expected_ue += found_ue[i];
      burst_found[burst_words[i].memory*4096+burst_words[i].address] = found_ce[i] + found_ue[i];
      if (burst_words[i].bits == 1) begin
        check(found_ue[i] == 0 && found_ce[i] >= 1 && found_ce[i] <= user_reads[i] + (rescans > 0 ? 1 : 0),
              $sformatf("%s: found corrected by %0d reads and uncorrectable by %0d, with %0d user reads %s %0d",
                        word, found_ce[i], found_ue[i], user_reads[i], "and user reads of the block's single flips",
                        rescans));
        check(crs_tb_arrays_pkg::watch_distance[key] == 0,
              $sformatf("%s: %0d bits differ at the end, expected the word written back", word,
                        crs_tb_arrays_pkg::watch_distance[key]));
        extra_ce += found_ce[i] - 1;
      end else begin
        check(found_ce[i] == 0 && found_ue[i] >= 1 && found_ue[i] <= user_reads[i] + rescans,
              $sformatf("%s: found corrected by %0d reads and uncorrectable by %0d, with %0d user reads %s %0d",
                        word, found_ce[i], found_ue[i], user_reads[i], "and user reads of the block's single flips",
                        rescans));
        extra_ue += found_ue[i] - 1;
      end
    end
    $display("error_burst %s: %0d watched words found by %0d corrected and %0d uncorrectable reads, %0d and %0d %s",
             name, burst_words.size(), expected_ce, expected_ue, extra_ce, extra_ue, "of them after the first");
  endtask

  // CE and UE equal the expected counts; the log holds min(16, errors) entries, each matching a flip of this burst
  // with its UE bit and no word more often than reads found it, and OVERFLOW is set exactly when there were more
  // errors than places
  task automatic check_burst(string name, int singles, int doubles, int expected_ce, int expected_ue);
    logic [31:0] corrected;
    logic [31:0] uncorrectable;
    logic [31:0] status;
    logic [31:0] value;
    int errors = expected_ce + expected_ue;
    int held = errors > 16 ? 16 : errors;
    int logged_ce = 0;
    int logged_ue = 0;
    int seen[int];
    u0.read_ok(CNT_CE, corrected);
    u0.read_ok(CNT_UE, uncorrectable);
    u0.read_ok(REG_ERRLOG_STATUS, status);
    $display("error_burst %s: %0d words flipped once and %0d twice, CE %0d, UE %0d, ERRLOG_STATUS %08h", name,
             singles, doubles, corrected, uncorrectable, status);
    check(corrected == expected_ce, $sformatf("error_burst %s: CE %0d, expected %0d", name, corrected, expected_ce));
    check(uncorrectable == expected_ue,
          $sformatf("error_burst %s: UE %0d, expected %0d", name, uncorrectable, expected_ue));
    check(status[4:0] == held && status[8] == (errors > 16),
          $sformatf("error_burst %s: ERRLOG_STATUS %08h after %0d errors, expected %0d held and OVERFLOW %0b", name,
                    status, errors, held, errors > 16));
    u0.read_ok(REG_IRQ_STATUS, value);
    check(value[IRQ_CE] && value[IRQ_UE] && value[IRQ_ERRLOG_OVERFLOW] == (errors > 16),
          $sformatf("error_burst %s: IRQ_STATUS %08h, expected CE, UE and ERRLOG_OVERFLOW %0b", name, value,
                    errors > 16));

    pop_errlog();
    check(errlog_entries.size() == held, $sformatf("error_burst %s: %0d entries popped, expected %0d", name,
                                                   errlog_entries.size(), held));
    foreach (errlog_entries[i]) begin
      int match = -1;
      int key = errlog_entries[i].memory * 4096 + errlog_entries[i].address;
      int allowed = burst_found.exists(key) ? burst_found[key] : 1;
      foreach (errlog_expected[j])
        if (errlog_expected[j].memory == errlog_entries[i].memory &&
            errlog_expected[j].address == errlog_entries[i].address)
          match = j;
      check(match >= 0 && (!seen.exists(match) || seen[match] < allowed),
            $sformatf("error_burst %s: entry memory %0d word %0d %s", name, errlog_entries[i].memory,
                      errlog_entries[i].address, match < 0 ? "matches no flip" :
                      $sformatf("logged more often than the %0d reads that found it", allowed)));
      if (match >= 0) begin
        check(errlog_entries[i].uncorrectable == errlog_expected[match].uncorrectable,
              $sformatf("error_burst %s: entry memory %0d word %0d has UE %0b, the word was flipped %0s", name,
                        errlog_entries[i].memory, errlog_entries[i].address, errlog_entries[i].uncorrectable,
                        errlog_expected[match].uncorrectable ? "twice" : "once"));
        seen[match] = seen.exists(match) ? seen[match] + 1 : 1;
      end
      if (errlog_entries[i].uncorrectable) logged_ue++;
      else logged_ce++;
    end
    check(corrected >= singles && uncorrectable >= doubles,
          $sformatf("error_burst %s: CE %0d and UE %0d for %0d words flipped once and %0d twice", name, corrected,
                    uncorrectable, singles, doubles));
    if (errors <= 16)
      check(logged_ce == expected_ce && logged_ue == expected_ue,
            $sformatf("error_burst %s: %0d corrected and %0d uncorrectable entries, expected %0d and %0d", name,
                      logged_ce, logged_ue, expected_ce, expected_ue));
    u0.clear_irq((32'h1 << IRQ_ERRLOG_OVERFLOW) | (32'h1 << IRQ_CE) | (32'h1 << IRQ_UE));
    u0.flush();
  endtask

  // many words of one ring window, one 5/3 context array and one tree bank flipped at once, single flips in some and
  // double in others, with the scrubber off. A 5/3 context word is read once before its rewrite. A macro word may
  // also be read by the rescan of its block, so the macros are checked against the reads that found their words.
  task automatic test_error_burst();
    longint unsigned onset;
    int singles;
    int doubles;
    int expected_ce;
    int expected_ue;
    int context_array = -1;
    int channels[4] = '{2, 7, 10, 13};
    // every rescan of a macro ends within 8,192 free cycles of its port
    int rescan_wait = 10000;
    // the only 16-word 5/3 array holds the level-1 contexts
    int context_memory = 19;

    foreach (crs_tb_arrays_pkg::array_path[a])
      if (path_has(crs_tb_arrays_pkg::array_path[a], "u_dwt53") && crs_tb_arrays_pkg::array_depth[a] == 16 &&
          !crs_tb_arrays_pkg::array_macro[a])
        context_array = a;
    check(context_array >= 0, "error_burst: no 16-word 5/3 context array in the registry");
    if (context_array >= 0) $display("error_burst: 5/3 context array %s", crs_tb_arrays_pkg::array_path[context_array]);

    bring_up(512, 128, 64);
    u0.observed_flags = 1 << FLAG_WINDOW_UE;
    u0.set_ctrl(1, 1, 0);
    u0.flush();

    // ring window: 8 words of each of four channels, read once by the readout, every other one flipped twice
    open_burst("ring window");
    onset = u0.u_adc.frame + 300;
    impact_in(300);
    u0.wait_frames(300 + 250);
    singles = 0;
    doubles = 0;
    u0.ue_samples_allowed = 0;
    foreach (channels[i]) begin
      for (int k = 0; k < 8; k++) begin
        int bits = (k + i) % 2 + 1;
        flip_capture(channels[i], onset + 170 + 8 * k, bits, 1);
        if (bits == 2) doubles++;
        else singles++;
        if (bits == 2) u0.ue_samples_allowed += 4;
      end
    end
    wait_records(1, 300000);
    u0.wait_cycles(rescan_wait);
    check_burst_reads("ring window", expected_ce, expected_ue);
    check_burst("ring window", singles, doubles, expected_ce, expected_ue);

    // 5/3 level-1 contexts in the middle of a readout, flipped while an ADC gap holds the readout at the write
    // position, so that no context word is between its read and its rewrite; each is read at its channel's next slot
    if (context_array >= 0) begin
      open_burst("5/3 contexts");
      impact_in(300, 2500.0, 9, 2);
      u0.wait_frames(300 + 200);
      u0.u_adc.stop();
      u0.wait_cycles(4000);
      u0.ue_samples_allowed = -1;
      singles = 0;
      doubles = 0;
      @(negedge clk);
      for (int address = 0; address < crs_tb_arrays_pkg::array_depth[context_array]; address++) begin
        int width = crs_tb_arrays_pkg::array_width[context_array];
        int first = $urandom_range(width - 1);
        crs_tb_arrays_pkg::post(crs_tb_arrays_pkg::ARRAY_FLIP, context_array, address, first);
        if (address % 2) begin
          crs_tb_arrays_pkg::post(crs_tb_arrays_pkg::ARRAY_FLIP, context_array, address,
                                  (first + 1 + $urandom_range(width - 2)) % width);
          doubles++;
        end else begin
          singles++;
        end
        expect_logged(context_memory, address, address % 2);
      end
      u0.u_adc.start();
      wait_records(1, 300000);
      u0.wait_cycles(2000);
      check_burst("5/3 contexts", singles, doubles, singles, doubles);
    end

    // tree bank: the root node of every tree of the active bank, walked once, then the bank is BAD
    open_burst("tree bank");
    singles = 0;
    doubles = 0;
    for (int t = 0; t < 64; t++) begin
      int node = u0.bank_roots[1][t];
      watch_word(12 + node / 2048, node % 2048, t % 3 == 0 ? 2 : 1);
      flip_bank(1, node, 3 + t % 50);
      if (t % 3 == 0) begin
        flip_bank(1, node, 55 - t % 40);
        u0.note_bank_upset(1, 0, node, 2);
        doubles++;
      end else begin
        singles++;
      end
      expect_logged(12 + node / 2048, node % 2048, t % 3 == 0);
    end
    impact_in(300, 3000.0, 5, 2);
    wait_records(1, 300000);
    u0.wait_cycles(rescan_wait);
    check_burst_reads("tree bank", expected_ce, expected_ue);
    check_burst("tree bank", singles, doubles, expected_ce, expected_ue);
    check_bank_bad(1, "after a walk over double-flipped root nodes");

    u0.set_ctrl(1, 1, 1);
    u0.flush();
    finish();
    check_flagged_records();
    check_errlog(0);
  endtask

  // a front-end state word of one channel, found by its path and width in the array registry
  function automatic int front_end_array(bit filter);
    int found = -1;
    int other = -1;
    foreach (crs_tb_arrays_pkg::array_path[a])
      if (path_has(crs_tb_arrays_pkg::array_path[a], "u_front_end") && crs_tb_arrays_pkg::array_depth[a] == 16) begin
        if (found < 0 || crs_tb_arrays_pkg::array_width[a] > crs_tb_arrays_pkg::array_width[found]) begin
          other = found;
          found = a;
        end else begin
          other = a;
        end
      end
    return filter ? found : other;
  endfunction

  // bits of a channel's front-end word flipped in an ADC gap, so that no word of the channel is in flight
  task automatic flip_front_end(int array, int channel, int bits);
    int width = crs_tb_arrays_pkg::array_width[array];
    int first = $urandom_range(width - 1);
    u0.u_adc.stop();
    u0.wait_cycles(64);
    @(negedge clk);
    crs_tb_arrays_pkg::post(crs_tb_arrays_pkg::ARRAY_FLIP, array, channel, first);
    if (bits == 2)
      crs_tb_arrays_pkg::post(crs_tb_arrays_pkg::ARRAY_FLIP, array, channel, (first + 1 + $urandom_range(width - 2)) % width);
    u0.note_fe_upset(channel, bits);
    u0.u_adc.start();
  endtask

  // bits of a channel's front-end word flipped while the ADC runs. The model is told just before the channel's
  // word reaches the port, and the word is flipped 12 words later, because that word is then still in the 16-cycle
  // input line and so is the first to read the flipped state, while the channel's previous word wrote its state 25
  // cycles after the port at the latest, before its trigger decision.
  task automatic flip_front_end_running(int array, int channel, int bits);
    int width = crs_tb_arrays_pkg::array_width[array];
    int first = $urandom_range(width - 1);
    longint unsigned sent;
    do @(negedge clk); while (!(u0.s_adc_valid && int'(u0.s_adc_channel) == channel));
    sent = u0.u_adc.words_sent;
    u0.note_fe_upset(channel, bits);
    repeat (12) @(negedge clk);
    check(u0.u_adc.words_sent == sent + 12,
          $sformatf("fe_upset: %0d ADC words in the 12 cycles before the flip, a gap moved the channel's word",
                    u0.u_adc.words_sent - sent));
    crs_tb_arrays_pkg::post(crs_tb_arrays_pkg::ARRAY_FLIP, array, channel, first);
    if (bits == 2)
      crs_tb_arrays_pkg::post(crs_tb_arrays_pkg::ARRAY_FLIP, array, channel, (first + 1 + $urandom_range(width - 2)) % width);
    $display("fe_upset: %0d bits of channel %0d flipped in %s at frame %0d with the ADC running", bits, channel,
             crs_tb_arrays_pkg::array_path[array], u0.u_adc.frame);
  endtask

  // records flagged FE_UE: the model decides which, this only shows that both kinds were seen
  task automatic count_fe_ue_records(int least);
    int flagged = 0;
    int clean = 0;
    for (int position = 0; position < int'(u0.desc_prod_seen); position++) begin
      logic [63:0] word0 = memory_read(longint'(DESC_RING) + 256 * (position % 16));
      if (word0[16 + FLAG_FE_UE]) flagged++;
      else clean++;
    end
    $display("fe_upset: %0d records flagged FE_UE, %0d not", flagged, clean);
    check(flagged >= least && clean >= 1,
          $sformatf("fe_upset: %0d records flagged FE_UE and %0d not, expected at least %0d and 1", flagged, clean,
                    least));
  endtask

  // double flips in a channel's filter state and mean square restart the channel; windows over the error and its
  // 2^(HP_SHIFT+3) frames of settling are FE_UE and unclassified, later ones are not, and single flips change nothing.
  // Every flip is logged with memory 16 (filter) or 17 (mean square) at its channel.
  // +traffic flips with the ADC running and events triggering, each double flip inside an open window, and there
  // +singles=0 leaves out the single flips, and +first_impact sets the frame of the first impact after the commit
  task automatic test_fe_upset();
    int filter = front_end_array(1);
    int mean_square = front_end_array(0);
    int traffic = 0;
    int singles = 1;
    int first_impact = 300;
    int filter_channel;
    int square_channel;
    logic [31:0] value;
    void'($value$plusargs("traffic=%d", traffic));
    if (traffic) void'($value$plusargs("singles=%d", singles));
    if (traffic) void'($value$plusargs("first_impact=%d", first_impact));
    check(filter >= 0 && mean_square >= 0 && filter != mean_square,
          "fe_upset: the front end's filter and mean-square arrays are not both in the registry");
    if (filter < 0 || mean_square < 0) return;
    $display("fe_upset: filter state %s, mean square %s", crs_tb_arrays_pkg::array_path[filter],
             crs_tb_arrays_pkg::array_path[mean_square]);
    bring_up(512, 128, 64);
    u0.set_filter(4, 12);
    u0.set_holdoff(140);
    u0.commit_ok();
    pop_errlog();
    u0.clear_counters();
    u0.read_ok(REG_ERRLOG_STATUS, value);
    check(value == 0, $sformatf("fe_upset: ERRLOG_STATUS %08h before the flips, expected 0", value));
    errlog_entries.delete();
    errlog_expected.delete();
    errlog_overflow_seen = 0;

    if (!traffic) begin
      filter_channel = 5;
      square_channel = 9;

      // single flips: corrected, records unchanged
      flip_front_end(filter, 3, 1);
      flip_front_end(mean_square, 11, 1);
      u0.wait_frames(40);

      // a window over the error, one that starts inside the settling time and one after it
      impact_in(200, 3000.0, 4, 2);
      u0.wait_frames(260);
      flip_front_end(filter, filter_channel, 2);
      u0.wait_frames(190);
      impact_in(0, 2500.0, 10, 1);
      u0.wait_frames(900);
      impact_in(0, 2800.0, 7, 2);
      u0.wait_frames(700);

      // the mean square of a channel in a quiet stretch, then a window right after it
      flip_front_end(mean_square, square_channel, 2);
      u0.wait_frames(30);
      impact_in(0, 3200.0, 9, 1);
      u0.wait_frames(1200);
    end else begin
      filter_channel = $urandom_range(15);
      square_channel = (filter_channel + 1 + $urandom_range(14)) % 16;

      // single flips between events, the first impact by default well after the P frames of hold-off that follow
      // the commit
      impact_in(first_impact, 2600.0, $urandom_range(15), 2);
      u0.wait_frames(first_impact - 40);
      if (singles) begin
        flip_front_end_running(filter, 3, 1);
        flip_front_end_running(mean_square, 11, 1);
      end
      u0.wait_frames(700);

      // the filter state inside an open window, with windows starting inside and after the settling time
      impact_in(50, 3000.0, $urandom_range(15), 2);
      u0.wait_frames(50 + 20 + $urandom_range(200));
      flip_front_end_running(filter, filter_channel, 2);
      u0.wait_frames(40 + $urandom_range(60));
      impact_in(0, 2500.0, $urandom_range(15), 1);
      u0.wait_frames(900);
      impact_in(0, 2800.0, $urandom_range(15), 2);
      u0.wait_frames(700);

      // the mean square inside an open window, then one more window after the settling time
      impact_in(50, 3200.0, $urandom_range(15), 1);
      u0.wait_frames(50 + 20 + $urandom_range(200));
      flip_front_end_running(mean_square, square_channel, 2);
      u0.wait_frames(900);
      impact_in(0, 2700.0, $urandom_range(15), 2);
      u0.wait_frames(1200);
    end
    if (singles) begin
      expect_logged(16, 3, 0);
      expect_logged(17, 11, 0);
    end
    expect_logged(16, filter_channel, 1);
    expect_logged(17, square_channel, 1);
    finish();
    check_flagged_records();
    u0.read_ok(CNT_UE, value);
    check(value == 2, $sformatf("fe_upset: UE %0d after two double flips, expected 2", value));
    u0.read_ok(CNT_CE, value);
    check(value == 2 * singles, $sformatf("fe_upset: CE %0d after %0d single flips, expected %0d", value, 2 * singles,
                                          2 * singles));
    count_fe_ue_records(traffic ? 2 : 3);
    check_errlog();
    check(errlog_entries.size() == 2 + 2 * singles && !errlog_overflow_seen,
          $sformatf("fe_upset: %0d entries popped with OVERFLOW %0b, expected the %0d flipped words and no OVERFLOW",
                    errlog_entries.size(), errlog_overflow_seen, 2 + 2 * singles));
  endtask

  `include "tb_top_arrays.svh"

  `define CRS_UPSET_TESTS \
    `CRS_TEST(upset_single) \
    `CRS_TEST(upset_double) \
    `CRS_TEST(upset_bank) \
    `CRS_TEST(upset_arrays) \
    `CRS_TEST(scrub_sweep) \
    `CRS_TEST(scrub_traffic) \
    `CRS_TEST(error_burst) \
    `CRS_TEST(fe_upset)

  `define CRS_UPSET_NAMES \
    "upset_single upset_double upset_bank upset_arrays scrub_sweep scrub_traffic error_burst fe_upset"
