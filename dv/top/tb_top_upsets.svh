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
  task automatic flip_capture(int channel, longint unsigned seq, int bits);
    int address = (channel % 2) * 1024 + int'((seq / 4) % 1024);
    int first = $urandom_range(63);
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

  // a double flip in a root node of the active bank: BANK_UE and BAD, then a commit to the other bank
  task automatic test_upset_bank();
    logic [31:0] value;
    bit refused;
    bring_up(512, 128, 64);
    u0.observed_flags = CRS_UE_FLAGS;
    u0.build_ensemble(0, 32, 3, 35);
    u0.load_bank(0, 32, 3, 16'hB0B0);
    u0.flush();
    flip_bank(1, u0.bank_roots[1][0], 7);
    flip_bank(1, u0.bank_roots[1][0], 40);
    expect_logged(12 + u0.bank_roots[1][0] / 2048, u0.bank_roots[1][0] % 2048, 1);
    impact_in(300);
    u0.wait_frames(1400);
    u0.read_ok(reg_bank_state(1), value);
    check(value[8], $sformatf("bank 1 state after a double flip in a walked node: expected BAD, seen %08h", value));
    u0.set_classify(1, 0);
    u0.commit(refused);
    check(refused, "commit selecting the BAD bank 1: expected REFUSED");
    u0.set_classify(0, 0);
    u0.commit_ok();
    impact_in(300, 4000.0, 6, 2);
    u0.wait_frames(1400);
    u0.queue_write(REG_CMD, 32'h2);
    u0.flush();
    u0.wait_cycles(2300);
    u0.read_ok(reg_bank_state(1), value);
    check(value[9:8] == 0, $sformatf("bank 1 after BANK_CLEAR: expected neither BAD nor busy, seen %08h", value));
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

  `include "tb_top_arrays.svh"

  `define CRS_UPSET_TESTS \
    `CRS_TEST(upset_single) \
    `CRS_TEST(upset_double) \
    `CRS_TEST(upset_bank) \
    `CRS_TEST(upset_arrays) \
    `CRS_TEST(scrub_sweep)

  `define CRS_UPSET_NAMES "upset_single upset_double upset_bank upset_arrays scrub_sweep"
