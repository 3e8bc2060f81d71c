  // flop arrays, macros and TMR copies through the bound registry in crs_tb_arrays.sv

  function automatic int bracket_index(string path, string key);
    for (int i = 0; i + key.len() <= path.len(); i++) begin
      if (path.substr(i, i + key.len() - 1) == key) begin
        int value = 0;
        for (int k = i + key.len(); k < path.len() && path[k] >= "0" && path[k] <= "9"; k++)
          value = value * 10 + (path[k] - "0");
        return value;
      end
    end
    return -1;
  endfunction

  function automatic bit path_has(string path, string key);
    for (int i = 0; i + key.len() <= path.len(); i++) if (path.substr(i, i + key.len() - 1) == key) return 1;
    return 0;
  endfunction

  // memory identifier of a ring or bank macro, -1 where the path does not say
  function automatic int macro_memory(int array);
    string path = crs_tb_arrays_pkg::array_path[array];
    int ring = bracket_index(path, "g_ring[");
    int bank = bracket_index(path, "g_bank[");
    int macro = bracket_index(path, "g_macro[");
    if (!crs_tb_arrays_pkg::array_macro[array]) return -1;
    if (ring >= 0) return ring;
    if (bank >= 0 && macro >= 0) return 8 + 4 * bank + macro;
    return -1;
  endfunction

  // arrays that the specification lets their own use sweep instead of the scrubber
  function automatic bit swept_by_use(int array);
    string path = crs_tb_arrays_pkg::array_path[array];
    return path_has(path, "u_front_end") || path_has(path, "u_dwt53") || path_has(path, "u_rice") ||
        path_has(path, "u_pay_fifo");
  endfunction

  // sweep bound of the specification, a macro's busy port adds at most 768 cycles
  function automatic longint unsigned stated_sweep(int array, int interval);
    return longint'(crs_tb_arrays_pkg::array_depth[array]) * interval + (crs_tb_arrays_pkg::array_macro[array] ? 768 : 0);
  endfunction

  function automatic void list_arrays();
    foreach (crs_tb_arrays_pkg::array_path[a])
      $display("array %0d: %0dx%0d %s %s", a, crs_tb_arrays_pkg::array_depth[a], crs_tb_arrays_pkg::array_width[a],
               crs_tb_arrays_pkg::array_macro[a] ? "macro" : "flops", crs_tb_arrays_pkg::array_path[a]);
  endfunction

  task automatic scan_arrays();
    crs_tb_arrays_pkg::post(crs_tb_arrays_pkg::ARRAY_SCAN, -1, 0, 0);
  endtask

  // TMR words: the copies grouped by the path of their word
  typedef struct {
    string path;
    int width;
    int copy[3];
  } tmr_word_t;
  tmr_word_t tmr_words[$];

  function automatic void group_tmr_copies();
    int by_path[string];
    tmr_words.delete();
    foreach (crs_tb_arrays_pkg::copy_path[i]) begin
      string path = crs_tb_arrays_pkg::copy_path[i];
      // ".g_copy[N].u_copy.u_copy_access" ends every path
      string word_path = path.substr(0, path.len() - 32);
      int copy_index = path.substr(path.len() - 23, path.len() - 23).atoi();
      if (!by_path.exists(word_path)) begin
        tmr_word_t word;
        word.path = word_path;
        word.width = crs_tb_arrays_pkg::copy_width[i];
        word.copy = '{-1, -1, -1};
        by_path[word_path] = tmr_words.size();
        tmr_words.push_back(word);
      end
      tmr_words[by_path[word_path]].copy[copy_index] = i;
    end
  endfunction

  // one bit of one copy, between clock edges; true when the three copies agree a few cycles later
  task automatic flip_tmr_copy(int word, int copy, int bit_index, output bit refreshed);
    flip_tmr_bits(word, copy, bit_index, -1, 0, refreshed);
  endtask

  // the same with a second bit in the same cycle, of the same or another copy, unless second_copy is -1
  task automatic flip_tmr_bits(int word, int copy, int bit_index, int second_copy, int second_bit,
                               output bit refreshed);
    @(negedge clk);
    crs_tb_arrays_pkg::post_copy(1, tmr_words[word].copy[copy], bit_index);
    if (second_copy >= 0) crs_tb_arrays_pkg::post_copy(1, tmr_words[word].copy[second_copy], second_bit);
    repeat (4) @(posedge clk);
    @(negedge clk);
    crs_tb_arrays_pkg::post_copy(0, 0, 0);
    refreshed = crs_tb_arrays_pkg::copy_word[tmr_words[word].copy[0]] ==
                crs_tb_arrays_pkg::copy_word[tmr_words[word].copy[1]] &&
                crs_tb_arrays_pkg::copy_word[tmr_words[word].copy[1]] ==
                crs_tb_arrays_pkg::copy_word[tmr_words[word].copy[2]];
  endtask

  // a flipped word must be gone within two sweeps of its memory at the test's SCRUB_INTERVAL of 8; a word that
  // then holds its corrected value was scrubbed, so its memory must have logged it
  int sweep_misses = 0;

  // the 9/7 queue banks share one memory ID and are logged as level * 128 + bank * 64 + word
  function automatic int logged_address(string path, int address);
    string key = "u_dwt97.u_queues.g_queue[";
    string snapshot = "u_trigger.g_snapshot[1]";
    // the trigger logs the snapshot word of slot s, channel c at address 16 * s + c
    for (int i = 0; i + snapshot.len() <= path.len(); i++)
      if (path.substr(i, i + snapshot.len() - 1) == snapshot) return 16 + address;
    for (int i = 0; i + key.len() + 11 <= path.len(); i++) begin
      if (path.substr(i, i + key.len() - 1) == key) begin
        int level = path.getc(i + key.len()) - "0";
        int bank = path.getc(i + key.len() + 10) - "0";
        return (level + 1) * 128 + bank * 64 + address;
      end
    end
    return address;
  endfunction

  task automatic sweep_deadline(int array, int address);
    repeat (2 * 8 * crs_tb_arrays_pkg::array_depth[array] + 64) @(posedge clk);
    @(negedge clk);
    crs_tb_arrays_pkg::post(crs_tb_arrays_pkg::ARRAY_SCAN, array, 0, 0);
    if (crs_tb_arrays_pkg::unswept[array] != 0 && !swept_by_use(array)) begin
      sweep_misses++;
      check_fail($sformatf("word %0d of %s still flipped %0d cycles after the flip, two sweeps at SCRUB_INTERVAL 8",
                           address, crs_tb_arrays_pkg::array_path[array],
                           2 * 8 * crs_tb_arrays_pkg::array_depth[array] + 64));
    end else begin
      check_pass();
    end
    if (crs_tb_arrays_pkg::restored[array] != 0 && macro_memory(array) >= 0)
      expect_logged(macro_memory(array), address, 0);
  endtask

  // one single flip in every flop array, macro and TMR copy while events stream
  task automatic test_upset_arrays();
    int arrays = crs_tb_arrays_pkg::array_path.size();
    int order[$];
    int flips = 0;
    int tmr_flips = 0;
    int unswept = 0;
    int restored_macro = 0;
    logic [31:0] corrected_before;
    logic [31:0] fixes_before;
    logic [31:0] corrected;
    logic [31:0] fixes;
    longint unsigned end_frame;

    list_arrays();
    group_tmr_copies();
    $display("upset_arrays: %0d arrays, %0d TMR words in %0d copies", arrays, tmr_words.size(),
             crs_tb_arrays_pkg::copy_path.size());
    check(arrays > 16, $sformatf("array registry holds %0d arrays, expected every ring and bank macro and more",
                                 arrays));
    check(tmr_words.size() > 0, "no TMR copy registered");
    foreach (tmr_words[w])
      check(tmr_words[w].copy[0] >= 0 && tmr_words[w].copy[1] >= 0 && tmr_words[w].copy[2] >= 0,
            $sformatf("%s: not all three copies found", tmr_words[w].path));

    bring_up(512, 128, 64);

    // a short scrub interval so every array is read back well inside the test
    u0.set_scrub_interval(8);
    u0.flush();
    pop_errlog();
    errlog_entries.delete();
    u0.read_ok(CNT_CE, corrected_before);
    u0.read_ok(CNT_TMR_FIX, fixes_before);

    for (int i = 0; i < 10; i++) impact_in(300 + 650 * i, 1500.0 + 400.0 * i, (3 * i) % 16, i % 4);
    end_frame = u0.u_adc.frame + 300 + 650 * 10 + 600;

    // memories in random order
    for (int a = 0; a < arrays; a++) order.push_back(a);
    order.shuffle();
    foreach (order[i]) begin
      int array = order[i];
      int address = $urandom_range(crs_tb_arrays_pkg::array_depth[array] - 1);
      int bit_index = $urandom_range(crs_tb_arrays_pkg::array_width[array] - 1);
      @(negedge clk);
      crs_tb_arrays_pkg::post(crs_tb_arrays_pkg::ARRAY_FLIP, array, address, bit_index);
      expect_logged(-1, logged_address(crs_tb_arrays_pkg::array_path[array], address), 0);
      fork
        sweep_deadline(array, address);
      join_none
      flips++;
      u0.wait_cycles($urandom_range(150, 900));
      if (i % 6 == 5) pop_errlog();
    end

    // every TMR copy once, one copy of a word at a time
    foreach (tmr_words[w]) begin
      for (int copy = 0; copy < 3; copy++) begin
        bit refreshed;
        flip_tmr_copy(w, copy, $urandom_range(tmr_words[w].width - 1), refreshed);
        tmr_flips++;
        check(refreshed, $sformatf("%s: copies still differ 4 cycles after a flip in copy %0d", tmr_words[w].path,
                                   copy));
        u0.wait_cycles($urandom_range(4, 40));
      end
      if (w % 40 == 39) pop_errlog();
    end

    while (u0.u_adc.frame < end_frame) u0.wait_cycles(1024);
    u0.wait_cycles(2 * 2048 * 8 + 256);
    finish();

    scan_arrays();
    for (int a = 0; a < arrays; a++) begin
      if (crs_tb_arrays_pkg::unswept[a] != 0)
        $display("upset_arrays: %s still holds %0d flipped words", crs_tb_arrays_pkg::array_path[a],
                 crs_tb_arrays_pkg::unswept[a]);
      unswept += crs_tb_arrays_pkg::unswept[a];
      if (crs_tb_arrays_pkg::array_macro[a]) restored_macro += crs_tb_arrays_pkg::restored[a];
    end
    check(unswept == 0, $sformatf("%0d of %0d flipped words neither scrubbed nor rewritten", unswept, flips));

    u0.read_ok(CNT_CE, corrected);
    u0.read_ok(CNT_TMR_FIX, fixes);
    corrected -= corrected_before;
    fixes -= fixes_before;
    $display("upset_arrays: %0d array flips, CE %0d (%0d macro words restored exactly), %0d TMR flips, TMR_FIX %0d",
             flips, corrected, restored_macro, tmr_flips, fixes);
    check(int'(corrected) <= flips && int'(corrected) >= restored_macro,
          $sformatf("CE after %0d single flips: expected %0d to %0d, seen %0d", flips, restored_macro, flips,
                    corrected));
    check(int'(fixes) == tmr_flips, $sformatf("TMR_FIX after %0d single copy flips: expected %0d, seen %0d",
                                              tmr_flips, tmr_flips, fixes));
    expect_counter(CNT_UE, "UE after single flips only", 0);
    check_errlog();
  endtask

  // one flip in every word of every memory with the ADC stopped, SCRUB_INTERVAL at its reset value
  task automatic test_scrub_sweep();
    int arrays = crs_tb_arrays_pkg::array_path.size();
    longint unsigned start;
    longint unsigned swept_at[int];
    longint unsigned worst = 0;
    int worst_array = -1;
    int words = 0;
    int macro_words = 0;
    int restored_macro = 0;
    logic [31:0] value;
    logic [31:0] corrected_before;
    logic [31:0] corrected;
    localparam longint unsigned SWEEP_LIMIT = 2000000;

    list_arrays();
    bring_up(512, 128);
    u0.read_check(REG_SCRUB_INTERVAL, "SCRUB_INTERVAL");
    u0.read_ok(REG_SCRUB_INTERVAL, value);
    check(value == 32'h100, $sformatf("SCRUB_INTERVAL: expected the reset value 00000100, seen %08h", value));
    u0.u_adc.stop();
    u0.wait_cycles(200);
    u0.read_ok(CNT_CE, corrected_before);

    @(negedge clk);
    crs_tb_arrays_pkg::post(crs_tb_arrays_pkg::ARRAY_FLIP_ALL, -1, 0, seed % 7);
    start = u0.cycle;
    for (int a = 0; a < arrays; a++) begin
      words += crs_tb_arrays_pkg::array_depth[a];
      if (crs_tb_arrays_pkg::array_macro[a]) macro_words += crs_tb_arrays_pkg::array_depth[a];
    end
    $display("scrub_sweep: flipped one bit in each of %0d words of %0d memories at cycle %0d", words, arrays, start);

    // scrubber alone: no ADC word, no event, no register write to a memory
    while (swept_at.size() < arrays && u0.cycle < start + SWEEP_LIMIT + 400000) begin
      u0.wait_cycles(4096);
      scan_arrays();
      for (int a = 0; a < arrays; a++)
        if (!swept_at.exists(a) && crs_tb_arrays_pkg::unswept[a] == 0) swept_at[a] = u0.cycle - start;
    end
    for (int a = 0; a < arrays; a++)
      if (crs_tb_arrays_pkg::array_macro[a]) restored_macro += crs_tb_arrays_pkg::restored[a];
    u0.read_ok(CNT_CE, corrected);
    corrected -= corrected_before;

    for (int a = 0; a < arrays; a++) begin
      if (swept_at.exists(a)) begin
        $display("scrub_sweep: %0d words swept in %0d cycles, %0d of them restored to the corrected value: %s",
                 crs_tb_arrays_pkg::array_depth[a], swept_at[a], crs_tb_arrays_pkg::restored[a],
                 crs_tb_arrays_pkg::array_path[a]);
        if (swept_at[a] > worst) begin
          worst = swept_at[a];
          worst_array = a;
        end
      end else if (!swept_by_use(a)) begin
        check_fail($sformatf("scrub_sweep: %0d of %0d words of %s still flipped %0d cycles after the flips",
                             crs_tb_arrays_pkg::unswept[a], crs_tb_arrays_pkg::array_depth[a],
                             crs_tb_arrays_pkg::array_path[a], u0.cycle - start));
      end
    end
    $display("scrub_sweep: every scrubbed memory swept within %0d cycles (limit %0d, SCRUB_INTERVAL 256)%s", worst,
             SWEEP_LIMIT, worst_array < 0 ? "" : {", slowest ", crs_tb_arrays_pkg::array_path[worst_array]});
    check(worst_array >= 0 && worst <= SWEEP_LIMIT,
          $sformatf("scrub sweep: slowest memory took %0d cycles, limit %0d", worst, SWEEP_LIMIT));
    $display("scrub_sweep: CE %0d for %0d flipped words, %0d of %0d macro words restored", corrected, words,
             restored_macro, macro_words);
    check(int'(corrected) >= restored_macro && int'(corrected) <= words,
          $sformatf("CE after the sweep: expected %0d to %0d, seen %0d", restored_macro, words, corrected));

    // the log kept the 16 oldest entries and reports the overflow
    u0.read_ok(REG_ERRLOG_STATUS, value);
    check(value[4:0] == 16 && value[8], $sformatf("ERRLOG_STATUS after %0d errors: expected 16 held and OVERFLOW, seen %08h",
                                                corrected, value));
    u0.read_ok(REG_IRQ_STATUS, value);
    check(value[IRQ_ERRLOG_OVERFLOW] && value[IRQ_CE],
          $sformatf("IRQ_STATUS after the sweep: expected CE and ERRLOG_OVERFLOW, seen %08h", value));

    // memories that only their own use sweeps: ADC words and one event
    u0.u_adc.start();
    impact_in(300);
    start = u0.cycle;
    while (swept_at.size() < arrays && u0.cycle < start + 300000) begin
      u0.wait_cycles(4096);
      scan_arrays();
      for (int a = 0; a < arrays; a++)
        if (!swept_at.exists(a) && crs_tb_arrays_pkg::unswept[a] == 0) begin
          swept_at[a] = u0.cycle - start;
          $display("scrub_sweep: swept by use %0d cycles after the ADC restarted: %s", swept_at[a],
                   crs_tb_arrays_pkg::array_path[a]);
        end
    end
    for (int a = 0; a < arrays; a++)
      check(swept_at.exists(a), $sformatf("scrub_sweep: %s still holds %0d flipped words after one event",
                                          crs_tb_arrays_pkg::array_path[a], crs_tb_arrays_pkg::unswept[a]));
    u0.wait_frames(1400);
    finish();
    pop_errlog();
    u0.command(0, 0, 1, 0);
    u0.flush();
    u0.read_ok(REG_ERRLOG_STATUS, value);
    check(!value[8], $sformatf("ERRLOG_STATUS after COUNTERS_CLEAR: expected OVERFLOW 0, seen %08h", value));
  endtask

  // one impact of the back-to-back stream, varied by its number
  function automatic void stream_impact(longint unsigned at, int number);
    u0.u_adc.add_impact(at, 1500.0 + 500.0 * (number % 8), (5 * number) % 16, number % 4, 30.0, 6.0 + number % 10);
  endfunction

  // AW and W stalls and B latency of the memory model for a stall percentage
  function automatic void stream_backpressure(int stall);
    u_mem.aw_stall_percent = 2 * stall / 3;
    u_mem.w_stall_percent = stall;
    u_mem.b_latency_max = 12 + stall / 2;
  endfunction

  // slowest first clean scan of the last scrub_traffic run, and its memories past their bound
  longint unsigned scrub_traffic_worst = 0;
  int scrub_traffic_late = 0;

  // one flip in every word of every memory while back-to-back events stream under payload backpressure, SCRUB_INTERVAL
  // at its reset value: every memory, scrubbed or swept by its own use, must lose its flips inside the sweep limit
  // and its own stated bound.
  // +stall sets the percentage of stalled W beats, +ms_shift the MS_SHIFT of the run, +flip_delay the cycles by
  // which the flips and the polling loop start later
  task automatic test_scrub_traffic();
    int arrays = crs_tb_arrays_pkg::array_path.size();
    longint unsigned start;
    longint unsigned swept_at[int];
    longint unsigned last_flipped[int];
    longint unsigned worst = 0;
    longint unsigned next_impact;
    longint unsigned first_frame;
    bit deadlines[longint unsigned];
    int worst_array = -1;
    int words = 0;
    int restored_macro = 0;
    int impacts = 0;
    int flips = 1;
    int ms_shift = 12;
    int stall = 75;
    int late = 0;
    logic [31:0] value;
    logic [31:0] corrected_before;
    logic [31:0] corrected;
    localparam longint unsigned SWEEP_LIMIT = 2000000;
    localparam int SPACING = 540;
    localparam longint unsigned SCAN_STEP = 2048;
    // SCRUB_INTERVAL keeps its reset value, which top_scrub_sweep reads back
    localparam int interval = 256;

    void'($value$plusargs("flips=%d", flips));
    void'($value$plusargs("ms_shift=%d", ms_shift));
    void'($value$plusargs("stall=%d", stall));
    list_arrays();
    bring_up(512, 128, 64);
    u0.set_holdoff(SPACING - 20);
    u0.set_filter(10, ms_shift);
    u0.commit_ok();
    stream_backpressure(stall);
    hwm_cycles = 0;

    // traffic first, so the flips land in memories that are in use
    next_impact = u0.u_adc.frame + 200;
    first_frame = next_impact + 300;
    while (u0.u_adc.frame < first_frame) begin
      if (u0.u_adc.frame + 100 >= next_impact) begin
        stream_impact(next_impact, impacts);
        next_impact += SPACING;
        impacts++;
      end
      u0.wait_cycles(256);
    end
    u0.read_ok(CNT_CE, corrected_before);
    begin
      int flip_delay = 0;
      void'($value$plusargs("flip_delay=%d", flip_delay));
      repeat (flip_delay) @(negedge clk);
    end

    // +flips=0 runs the same traffic without the flips and checks only the records
    @(negedge clk);
    if (flips) crs_tb_arrays_pkg::post(crs_tb_arrays_pkg::ARRAY_FLIP_ALL, -1, 0, seed % 7);
    start = u0.cycle;
    for (int a = 0; a < arrays; a++) begin
      words += crs_tb_arrays_pkg::array_depth[a];
      last_flipped[a] = 0;
    end
    $display("scrub_traffic: flipped one bit in each of %0d words of %0d memories at cycle %0d", words, arrays, start);

    // a scan lands on the cycle of every distinct bound, so that a word cleared even one cycle late is seen
    for (int a = 0; a < arrays; a++) deadlines[stated_sweep(a, interval)] = 1;

    while ((swept_at.size() < arrays || !flips) && u0.cycle < start + SWEEP_LIMIT + 200000) begin
      if (u0.u_adc.frame + 100 >= next_impact) begin
        stream_impact(next_impact, impacts);
        next_impact += SPACING;
        impacts++;
      end
      begin
        longint unsigned step = SCAN_STEP;
        longint unsigned now = u0.cycle - start;
        longint unsigned deadline;
        if (deadlines.first(deadline)) begin
          while (deadline <= now && deadlines.next(deadline));
          if (deadline > now && deadline - now < step) step = deadline - now;
        end
        u0.wait_cycles(int'(step));
      end
      scan_arrays();
      for (int a = 0; a < arrays; a++) begin
        if (crs_tb_arrays_pkg::unswept[a] != 0) last_flipped[a] = u0.cycle - start;
        else if (!swept_at.exists(a)) swept_at[a] = u0.cycle - start;
      end
    end
    scan_arrays();
    for (int a = 0; a < arrays; a++)
      if (crs_tb_arrays_pkg::array_macro[a]) restored_macro += crs_tb_arrays_pkg::restored[a];

    for (int a = 0; a < arrays && flips; a++) begin
      if (swept_at.exists(a)) begin
        $display("scrub_traffic: %0d words swept in %0d cycles (bound %0d): %s", crs_tb_arrays_pkg::array_depth[a],
                 swept_at[a], stated_sweep(a, interval), crs_tb_arrays_pkg::array_path[a]);
        check(swept_at[a] <= SWEEP_LIMIT, $sformatf("scrub_traffic: %s swept in %0d cycles, limit %0d",
                                                    crs_tb_arrays_pkg::array_path[a], swept_at[a], SWEEP_LIMIT));
        // a scan falls on the bound itself, so a word still flipped there is late
        if (last_flipped[a] >= stated_sweep(a, interval)) late++;
        check(last_flipped[a] < stated_sweep(a, interval),
              $sformatf("scrub_traffic: %s still held a flipped word %0d cycles after the flips, bound %0d at SCRUB_INTERVAL %0d",
                        crs_tb_arrays_pkg::array_path[a], last_flipped[a], stated_sweep(a, interval), interval));
        if (swept_at[a] > worst) begin
          worst = swept_at[a];
          worst_array = a;
        end
      end else begin
        check_fail($sformatf("scrub_traffic: %0d of %0d words of %s still flipped %0d cycles after the flips",
                             crs_tb_arrays_pkg::unswept[a], crs_tb_arrays_pkg::array_depth[a],
                             crs_tb_arrays_pkg::array_path[a], u0.cycle - start));
      end
    end
    scrub_traffic_worst = worst;
    scrub_traffic_late = late;
    if (flips)
      $display("scrub_traffic: %0d impacts at %0d percent W stalls, slowest memory %0d cycles (limit %0d)%s, %0d memories past their bound",
               impacts, stall, worst, SWEEP_LIMIT,
               worst_array < 0 ? "" : {", ", crs_tb_arrays_pkg::array_path[worst_array]}, late);
    else $display("scrub_traffic: %0d impacts at %0d percent W stalls, no flips", impacts, stall);
    $display("scrub_traffic: %0d cycles with the payload FIFO above its high-water mark", hwm_cycles);
    if (stall >= 50)
      check(hwm_cycles > 0, $sformatf("scrub_traffic: the payload FIFO never passed its high-water mark at %0d percent W stalls",
                                          stall));

    u_mem.aw_stall_percent = 20;
    u_mem.w_stall_percent = 20;
    u_mem.b_latency_max = 12;
    u0.wait_frames(SPACING + 600);
    finish();
    if (!flips) return;
    u0.read_ok(CNT_CE, corrected);
    corrected -= corrected_before;
    $display("scrub_traffic: CE %0d for %0d flipped words, %0d macro words restored exactly", corrected, words,
             restored_macro);
    check(int'(corrected) >= restored_macro && int'(corrected) <= words,
          $sformatf("CE after the flips: expected %0d to %0d, seen %0d", restored_macro, words, corrected));
    expect_counter(CNT_UE, "UE after single flips only", 0);
    u0.read_ok(REG_ERRLOG_STATUS, value);
    check(value[4:0] == 16 && value[8],
          $sformatf("ERRLOG_STATUS after %0d errors: expected 16 held and OVERFLOW, seen %08h", corrected, value));
    u0.read_ok(REG_IRQ_STATUS, value);
    check(value[IRQ_ERRLOG_OVERFLOW] && value[IRQ_CE],
          $sformatf("IRQ_STATUS after the flips: expected CE and ERRLOG_OVERFLOW, seen %08h", value));
  endtask
