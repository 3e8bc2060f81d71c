  // upsets and reconfiguration over many events, with SCALE lines that a shard runner sums

  function automatic void scale_report(string key, longint value);
    $display("SCALE %s %0d", key, value);
  endfunction

  // back-to-back impacts fed ahead of the ADC while scale_stream is set
  bit scale_stream = 0;
  int scale_spacing = 540;
  int scale_impacts = 0;
  int scale_stream_epoch = 0;

  task automatic scale_stream_run();
    int epoch = scale_stream_epoch;
    longint unsigned next_impact = u0.u_adc.frame + 200;
    while (scale_stream && epoch == scale_stream_epoch) begin
      if (u0.u_adc.frame + 100 >= next_impact) begin
        stream_impact(next_impact, scale_impacts);
        next_impact += scale_spacing;
        scale_impacts++;
      end
      repeat (256) @(posedge clk);
    end
  endtask

  task automatic scale_stream_start(int spacing);
    scale_spacing = spacing;
    scale_stream = 1;
    scale_stream_epoch++;
    fork
      scale_stream_run();
    join_none
  endtask

  // no further impacts, and the last ones ring out
  task automatic scale_stream_stop();
    scale_stream = 0;
    u0.wait_frames(scale_spacing + 600);
  endtask

  // a record flagged with an uncorrectable error, or unclassified for a BAD or empty bank
  function automatic bit scale_flagged(logic [15:0] flags);
    return (32'(flags) & CRS_UE_FLAGS) != 0 || flags[FLAG_NO_BANK];
  endfunction

  int scale_held_commits = 0;

  // a COMMIT under traffic: TRIG_EN is cleared when no boundary came within the wait, which makes one
  task automatic scale_commit(output bit refused, input int patience = 60000);
    logic [31:0] value;
    longint unsigned start = u0.cycle;
    bit held = 0;
    u0.queue_write(REG_COMMIT, 1);
    u0.flush();
    do begin
      u0.wait_cycles(64);
      u0.read_ok(REG_COMMIT, value);
      if (value[0] && !held && u0.cycle > start + patience) begin
        u0.set_ctrl(0, 1, 1);
        u0.flush();
        held = 1;
      end
      if (u0.cycle > start + patience + 200000) $fatal(1, "scale: commit still pending after %0d cycles",
                                                           u0.cycle - start);
    end while (value[0]);
    if (held) begin
      u0.set_ctrl(1, 1, 1);
      u0.flush();
      scale_held_commits++;
    end
    refused = value[1];
  endtask

  // tree banks of the scale tests: the one in use, the IDs and the reload
  int scale_active_bank = 1;
  int scale_bank_loads = 0;
  int scale_generation = 0;

  task automatic scale_wait_bank_free(int bank);
    logic [31:0] value;
    longint unsigned start = u0.cycle;
    do begin
      u0.wait_cycles(256);
      u0.read_ok(reg_bank_state(bank), value);
      if (u0.cycle > start + 400000) $fatal(1, "scale: bank %0d still in use (%08h) after 400000 cycles", bank, value);
    end while (value[1:0] != 0 || value[9]);
  endtask

  // a new random ensemble in a bank that nothing uses
  task automatic scale_load_bank(int bank);
    int trees = $urandom_range(8, 48);
    int classes = $urandom_range(2, 8);
    scale_wait_bank_free(bank);
    u0.build_ensemble(bank, trees, classes, $urandom_range(25, 50));
    u0.load_bank(bank, trees, classes, 16'hC000 + 16'(scale_bank_loads));
    u0.flush();
    u0.check_bank(bank, 4);
    scale_bank_loads++;
  endtask

  function automatic void scale_applied();
    scale_generation = scale_generation == 255 ? 1 : scale_generation + 1;
  endfunction

  // the DUT's generation against the applies counted here
  task automatic scale_check_generation(string when);
    logic [31:0] value;
    u0.read_ok(REG_STATUS, value);
    check(int'(value[15:8]) == scale_generation,
          $sformatf("%s: STATUS.GENERATION %0d, expected %0d after the applied commits", when, value[15:8],
                    scale_generation));
  endtask

  // use case 5: single and double flips drawn over every memory and TMR word

  typedef struct {
    int array;
    int address;
    int bits;
    bit front_end;
    int bank;
    longint unsigned cycle;
    longint unsigned bound;
    longint unsigned next_scan;
    longint unsigned cleared;
    bit still;
    bit restored;
    bit overdue;
  } scale_flip_t;
  scale_flip_t scale_flips[$];
  int scale_open[$];
  int scale_overdue[$];
  bit scale_monitor_on = 0;
  bit scale_array_busy[int];

  // tree bank of an array, -1 for any other memory (the 9/7 queues have banks of their own)
  function automatic int scale_array_bank(int array);
    return bracket_index(crs_tb_arrays_pkg::array_path[array], "u_tree.g_bank[");
  endfunction

  function automatic bit scale_error_log(int array);
    string path = crs_tb_arrays_pkg::array_path[array];
    return path_has(path, "u_regfile") && (path_has(path, "errlog") || path_has(path, "err_log"));
  endfunction

  // Every open flip is scanned every 512 cycles and on its bound. One process makes every scan, one cycle past the
  // clock edge, because two commands posted to the registry in one time step would overwrite each other, and the
  // flips are posted at the falling edge.
  task automatic scale_monitor();
    while (scale_monitor_on) begin
      int still_open[$];
      @(posedge clk);
      #1;
      foreach (scale_open[j]) begin
        int id = scale_open[j];
        int array = scale_flips[id].array;
        longint unsigned now = u0.cycle;
        longint unsigned deadline = scale_flips[id].cycle + scale_flips[id].bound;
        if (now < scale_flips[id].next_scan) begin
          still_open.push_back(id);
          continue;
        end
        crs_tb_arrays_pkg::post(crs_tb_arrays_pkg::ARRAY_SCAN, array, 0, 0);
        if (crs_tb_arrays_pkg::unswept[array] == 0 && scale_flips[id].cleared == 0)
          scale_flips[id].cleared = now - scale_flips[id].cycle;
        if (scale_flips[id].cleared != 0 || now >= deadline) begin
          scale_flips[id].still = crs_tb_arrays_pkg::unswept[array] != 0;
          scale_flips[id].restored = crs_tb_arrays_pkg::restored[array] != 0;
          if (scale_flips[id].still) begin
            scale_flips[id].overdue = 1;
            scale_overdue.push_back(id);
          end
        end else begin
          scale_flips[id].next_scan = now + 512 < deadline ? now + 512 : deadline;
          still_open.push_back(id);
        end
      end
      scale_open = still_open;

      // a word still flipped at its bound is followed for three more bounds, to say how late it cleared
      still_open.delete();
      foreach (scale_overdue[j]) begin
        int id = scale_overdue[j];
        int array = scale_flips[id].array;
        longint unsigned elapsed = u0.cycle - scale_flips[id].cycle;
        if (elapsed % 64 != 0) begin
          still_open.push_back(id);
          continue;
        end
        crs_tb_arrays_pkg::post(crs_tb_arrays_pkg::ARRAY_SCAN, array, 0, 0);
        if (crs_tb_arrays_pkg::unswept[array] == 0 || elapsed >= 4 * scale_flips[id].bound) begin
          $display("upsets_scale: word %0d of %s, %0d bits flipped at cycle %0d, %s %0d cycles after the flip (bound %0d)%s",
                   scale_flips[id].address, crs_tb_arrays_pkg::array_path[array], scale_flips[id].bits,
                   scale_flips[id].cycle, crs_tb_arrays_pkg::unswept[array] == 0 ? "gone" : "still flipped", elapsed,
                   scale_flips[id].bound, crs_tb_arrays_pkg::unswept[array] == 0 &&
                   crs_tb_arrays_pkg::restored[array] != 0 ? ", corrected" : "");
          scale_flips[id].overdue = 0;
        end else begin
          still_open.push_back(id);
        end
      end
      scale_overdue = still_open;
    end
  endtask

  // one or two bits of one word of an array, at a random address and time
  task automatic scale_flip_array(int array, int bits, int interval, output int id);
    scale_flip_t flip;
    int width = crs_tb_arrays_pkg::array_width[array];
    int filter = front_end_array(1);
    int mean_square = front_end_array(0);
    flip.array = array;
    flip.bits = bits;
    flip.bank = scale_array_bank(array);
    flip.front_end = array == filter || array == mean_square;
    flip.cleared = 0;
    flip.still = 0;
    flip.restored = 0;
    flip.overdue = 0;
    flip.address = $urandom_range(crs_tb_arrays_pkg::array_depth[array] - 1);
    // one word of the array's bound past the flip, and the three cycles of a flop array's write-back
    flip.bound = stated_sweep(array, interval) + 3;
    @(negedge clk);
    crs_tb_arrays_pkg::post(crs_tb_arrays_pkg::ARRAY_FORGET, array, 0, 0);
    if (flip.front_end) begin
      // the model restarts the channel after a double flip, so it is told as the front-end test does
      flip_front_end_running(array, flip.address, bits);
    end else begin
      int first = $urandom_range(width - 1);
      @(negedge clk);
      crs_tb_arrays_pkg::post(crs_tb_arrays_pkg::ARRAY_FLIP, array, flip.address, first);
      if (bits == 2)
        crs_tb_arrays_pkg::post(crs_tb_arrays_pkg::ARRAY_FLIP, array, flip.address,
                                (first + 1 + $urandom_range(width - 2)) % width);
      if (bits == 2 && flip.bank >= 0) begin
        if (crs_tb_arrays_pkg::array_macro[array])
          u0.note_bank_upset(flip.bank, 0, bracket_index(crs_tb_arrays_pkg::array_path[array], "g_macro[") * 2048 +
                             flip.address, 2);
        else u0.note_bank_upset(flip.bank, 1, flip.address, 2);
      end
    end
    flip.cycle = u0.cycle;
    flip.next_scan = flip.cycle + 512;
    expect_logged(-1, logged_address(crs_tb_arrays_pkg::array_path[array], flip.address), bits == 2);
    if (macro_memory(array) >= 0 && bits == 2) expect_logged(macro_memory(array), flip.address, 1);
    id = scale_flips.size();
    scale_flips.push_back(flip);
    scale_array_busy[array] = 1;
    scale_open.push_back(id);
  endtask

  // one copy's bit, or two bits of one copy, the same bit of two copies or a bit in each of two copies
  task automatic scale_flip_tmr(int word, int bits, output bit refreshed);
    int width = tmr_words[word].width;
    int copy = $urandom_range(2);
    int first = $urandom_range(width - 1);
    int shape = $urandom_range(2);
    int second_copy = shape == 0 ? copy : (copy + 1 + $urandom_range(1)) % 3;
    int second = shape == 1 ? first : (first + 1 + $urandom_range(width - 2)) % width;
    flip_tmr_bits(word, copy, first, bits == 2 ? second_copy : -1, second, refreshed);
  endtask

  // a bank found BAD: the other bank takes over if this one is in use, then BANK_CLEAR and a new ensemble
  task automatic scale_bank_recover(int bank);
    bit refused;
    if (scale_active_bank == bank) begin
      u0.set_classify(1 - bank, 50);
      scale_commit(refused);
      check(!refused, $sformatf("upsets_scale: commit to bank %0d after bank %0d went BAD refused", 1 - bank, bank));
      if (!refused) begin
        scale_applied();
        scale_active_bank = 1 - bank;
      end
    end
    scale_wait_bank_free(bank);
    clear_bank(bank, "upsets_scale");
    scale_load_bank(bank);
    foreach (crs_tb_arrays_pkg::array_path[a])
      if (scale_array_bank(a) == bank) begin
        crs_tb_arrays_pkg::post(crs_tb_arrays_pkg::ARRAY_FORGET, a, 0, 0);
        scale_array_busy.delete(a);
      end
  endtask

  // +events=E flips in batches of up to +batch=8, at most one double in a batch, SCRUB_INTERVAL +interval=16.
  // Ahead of them top_scrub_traffic's run flips every word of every memory at the reset SCRUB_INTERVAL and
  // measures each memory's sweep, unless +sweep=0.
  task automatic test_upsets_scale();
    int events = 24;
    int interval = 16;
    int batch_size = 8;
    int sweep = 1;
    int arrays = crs_tb_arrays_pkg::array_path.size();
    int made = 0;
    int flips_single = 0;
    int flips_double = 0;
    int tmr_single = 0;
    int tmr_double = 0;
    int counted_single = 0;
    int rewritten_single = 0;
    int counted_double = 0;
    int flagged_double = 0;
    int bad_double = 0;
    int silent_wrong = 0;
    int false_flags = 0;
    int late = 0;
    int records_seen = 0;
    longint unsigned clear_max = 0;
    longint unsigned sweep_max = 0;
    bit double_before = 0;
    logic [31:0] value;
    longint fe_double_frame = -1;
    longint fe_settle_frames;

    void'($value$plusargs("events=%d", events));
    void'($value$plusargs("interval=%d", interval));
    void'($value$plusargs("batch=%d", batch_size));
    void'($value$plusargs("sweep=%d", sweep));

    // the flips start from reset, so that the counters, OVERFLOW and event numbers are their own
    if (sweep) begin
      test_scrub_traffic();
      // its counter rules hold for its own run, before the flips below change UE
      check_counter_rules();
      sweep_max = scrub_traffic_worst;
      late = scrub_traffic_late;
      u0.u_adc.stop();
    end else begin
      list_arrays();
    end
    bring_up(512, 128, 64);
    group_tmr_copies();
    $display("upsets_scale: %0d arrays, %0d TMR words, %0d events at SCRUB_INTERVAL %0d", arrays, tmr_words.size(),
             events, interval);
    check(arrays > 16 && tmr_words.size() > 0, "upsets_scale: the registry holds too few arrays or no TMR word");
    scale_active_bank = 1;
    scale_generation = 1;
    u0.build_ensemble(0, 32, 3, 35);
    u0.load_bank(0, 32, 3, 16'hB0B0);
    u0.flush();
    u0.set_holdoff(520);
    u0.set_scrub_interval(interval);
    u0.commit_ok();
    scale_applied();
    scale_check_generation("upsets_scale after its first commit");
    // a front-end double flip flags every window over the error and the 2^(HP_SHIFT+3) frames after it
    u0.read_ok(REG_FILTER + REG_ACTIVE, value);
    fe_settle_frames = longint'(1) << (int'(value[3:0]) + 3);
    crs_tb_arrays_pkg::post(crs_tb_arrays_pkg::ARRAY_FORGET, -1, 0, 0);
    errlog_entries.delete();
    errlog_expected.delete();
    errlog_overflow_seen = 0;
    u0.observed_flags = CRS_UE_FLAGS;
    u0.ue_samples_allowed = -1;
    u0.record_notes.delete();
    u0.keep_record_notes = 1;
    stream_backpressure(75);
    scale_stream_start(540);
    scale_monitor_on = 1;
    fork
      scale_monitor();
    join_none

    while (made < events) begin
      int batch = events - made < batch_size ? events - made : batch_size;
      int first_flip = scale_flips.size();
      int doubles = 0;
      int array_doubles = 0;
      int tmr_doubles = 0;
      int tmr_flips = 0;
      int tmr_singles = 0;
      int banks_hit[$];
      logic [31:0] ce_before;
      logic [31:0] ue_before;
      logic [31:0] fix_before;
      logic [31:0] ce_after;
      logic [31:0] ue_after;
      logic [31:0] fix_after;
      int restored = 0;
      int still_doubles = 0;
      int flagged = 0;
      int lingering = 0;
      int notes_before = u0.record_notes.size();
      longint batch_frame = longint'(u0.u_adc.frame);
      bit fe_settling;

      // words left uncorrectable by earlier doubles, until their memory rewrites them
      @(negedge clk);
      begin
        int held[$];
        foreach (scale_array_busy[a]) held.push_back(a);
        foreach (held[i]) begin
          bit followed = 0;
          foreach (scale_overdue[j]) if (scale_flips[scale_overdue[j]].array == held[i]) followed = 1;
          crs_tb_arrays_pkg::post(crs_tb_arrays_pkg::ARRAY_SCAN, held[i], 0, 0);
          if (crs_tb_arrays_pkg::unswept[held[i]] == 0 && !followed) scale_array_busy.delete(held[i]);
        end
      end
      lingering = scale_array_busy.size();
      u0.read_ok(CNT_CE, ce_before);
      u0.read_ok(CNT_UE, ue_before);
      u0.read_ok(CNT_TMR_FIX, fix_before);

      for (int k = 0; k < batch; k++) begin
        int bits = doubles == 0 && $urandom_range(2) == 0 ? 2 : 1;
        if ($urandom_range(3) == 0) begin
          bit refreshed;
          int word = $urandom_range(tmr_words.size() - 1);
          scale_flip_tmr(word, bits, refreshed);
          check(refreshed, $sformatf("upsets_scale: %s copies still differ 4 cycles after %0d flipped bits",
                                     tmr_words[word].path, bits));
          tmr_flips++;
          if (bits == 2) tmr_double++;
          else tmr_single++;
          if (bits == 1) tmr_singles++;
          else tmr_doubles++;
        end else begin
          int array;
          int id;
          int tries = 0;
          do begin
            array = $urandom_range(arrays - 1);
            tries++;
          end while ((scale_array_busy.exists(array) || (bits == 2 && scale_error_log(array))) && tries < 1000);
          if (tries >= 1000) begin
            check_fail("upsets_scale: no free array to flip");
            break;
          end
          scale_flip_array(array, bits, interval, id);
          if (bits == 2) flips_double++;
          else flips_single++;
          if (bits == 2) array_doubles++;
          if (bits == 2 && scale_flips[id].bank >= 0) banks_hit.push_back(scale_flips[id].bank);
          if (bits == 2 && scale_flips[id].front_end) fe_double_frame = longint'(u0.u_adc.frame);
        end
        if (bits == 2) doubles++;
        made++;
        u0.wait_cycles($urandom_range(150, 900));
        if (k % 4 == 3) pop_errlog();
      end

      // every flipped word to its bound, then the records of events that may have used it
      while (scale_open.size() > 0) begin
        u0.wait_cycles(512);
        pop_errlog();
      end
      u0.wait_frames(1200);
      pop_errlog();

      u0.read_ok(CNT_CE, ce_after);
      u0.read_ok(CNT_UE, ue_after);
      u0.read_ok(CNT_TMR_FIX, fix_after);
      for (int i = first_flip; i < scale_flips.size(); i++) begin
        scale_flip_t flip = scale_flips[i];
        string path = crs_tb_arrays_pkg::array_path[flip.array];
        if (flip.cleared > clear_max) clear_max = flip.cleared;
        if (flip.bits == 1) begin
          check(!flip.still, $sformatf("upsets_scale: word %0d of %s still flipped %0d cycles after one flipped bit, bound %0d at SCRUB_INTERVAL %0d",
                                       flip.address, path, flip.bound, flip.bound - 3, interval));
          check(flip.cleared <= 2000000, $sformatf("upsets_scale: word %0d of %s cleared after %0d cycles", flip.address,
                                                   path, flip.cleared));
          if (flip.restored) begin
            restored++;
            if (macro_memory(flip.array) >= 0) expect_logged(macro_memory(flip.array), flip.address, 0);
          end else if (!flip.still) begin
            rewritten_single++;
          end
          if (!flip.still) scale_array_busy.delete(flip.array);
        end else begin
          // the scrubber reads every word by its bound, so a word that is still uncorrectable there was counted
          if (flip.still) still_doubles++;
          if (!flip.still) scale_array_busy.delete(flip.array);
          $display("upsets_scale: double flip in word %0d of %s at cycle %0d, %s at its bound of %0d cycles", flip.address,
                   path, flip.cycle, flip.still ? "still held" : "gone", flip.bound);
        end
      end
      $display("upsets_scale: batch of %0d flips at cycle %0d, %0d doubles, CE +%0d (%0d words restored), UE +%0d (%0d double words still held), TMR_FIX +%0d for %0d TMR flips",
               batch, u0.cycle, doubles, ce_after - ce_before, restored, ue_after - ue_before, still_doubles,
               fix_after - fix_before, tmr_flips);
      check(int'(ce_after - ce_before) >= restored,
            $sformatf("upsets_scale: CE +%0d with %0d single-flipped words corrected", ce_after - ce_before, restored));
      counted_single += restored;
      check(int'(ue_after - ue_before) >= still_doubles,
            $sformatf("upsets_scale: UE +%0d with %0d double-flipped words read by the scrubber", ue_after - ue_before,
                      still_doubles));
      if (array_doubles == 0 && lingering == 0 && !double_before)
        check(ue_after == ue_before, $sformatf("upsets_scale: UE +%0d in a batch of single flips", ue_after - ue_before));
      // one or two flipped bits of a TMR word count once
      check(int'(fix_after - fix_before) == tmr_flips,
            $sformatf("upsets_scale: TMR_FIX +%0d for %0d flipped TMR words", fix_after - fix_before, tmr_flips));
      if (int'(fix_after - fix_before) == tmr_flips) begin
        counted_single += tmr_singles;
        counted_double += tmr_doubles;
      end

      // records of the batch: a flag needs a double flip in this batch or the one before, or a word still held,
      // and FE_UE alone may also come from a front-end double flip whose settling reaches the batch's windows
      fe_settling = fe_double_frame >= 0 && fe_double_frame + fe_settle_frames + 1024 >= batch_frame - 1024;
      for (int n = notes_before; n < u0.record_notes.size(); n++) begin
        record_note_t note;
        note = u0.record_notes[n];
        records_seen++;
        if (scale_flagged(note.flags)) flagged++;
        if (note.failed > 0 && !scale_flagged(note.flags)) silent_wrong++;
        check(!scale_flagged(note.flags) || (note.class_value == 15 && note.flags[FLAG_UNCLASSIFIED]),
              $sformatf("upsets_scale: event %0d flagged %04h with class %0d", note.event_number, note.flags,
                        note.class_value));
        if (scale_flagged(note.flags) && array_doubles == 0 && !double_before && lingering == 0 &&
            !(fe_settling && (32'(note.flags) & CRS_UE_FLAGS) == (32'h1 << FLAG_FE_UE) && !note.flags[FLAG_NO_BANK])) begin
          false_flags++;
          check_fail($sformatf("upsets_scale: event %0d flagged %04h in a batch of single flips", note.event_number,
                               note.flags));
        end
      end

      // a double flip in a bank must mark it BAD once the scrubber has read it, as the model says
      foreach (banks_hit[i]) begin
        int state = crs_model_bank_state(u0.model, banks_hit[i]);
        u0.read_ok(reg_bank_state(banks_hit[i]), value);
        check(value[8] && state != 0, $sformatf("upsets_scale: bank %0d after a double flip read by the scrubber: BAD %0b, model %0d",
                                               banks_hit[i], value[8], state));
      end
      if (array_doubles > 0 && (flagged > 0 || banks_hit.size() > 0)) flagged_double++;
      if (banks_hit.size() > 0) bad_double++;
      if (array_doubles > 0 && (flagged > 0 || banks_hit.size() > 0 || ue_after != ue_before)) counted_double++;
      for (int bank = 0; bank < 2; bank++) begin
        bit hit = 0;
        foreach (banks_hit[i]) if (banks_hit[i] == bank) hit = 1;
        if (hit && bank != scale_active_bank) scale_bank_recover(bank);
      end
      foreach (banks_hit[i]) if (banks_hit[i] == scale_active_bank) scale_bank_recover(scale_active_bank);
      double_before = array_doubles > 0;
    end

    scale_monitor_on = 0;
    scale_stream_stop();
    stream_backpressure(20);
    u_mem.b_latency_max = 12;
    finish();
    check_errlog(0);
    u0.keep_record_notes = 0;
    $display("upsets_scale: %0d array flips (%0d single, %0d double), %0d TMR flips (%0d single, %0d double), %0d records",
             flips_single + flips_double, flips_single, flips_double, tmr_single + tmr_double, tmr_single, tmr_double,
             records_seen);
    check(silent_wrong == 0, $sformatf("upsets_scale: %0d records differ from the model without a flag", silent_wrong));
    scale_report("events", made);
    scale_report("flips_single", flips_single + tmr_single);
    scale_report("flips_double", flips_double + tmr_double);
    scale_report("tmr_single", tmr_single);
    scale_report("tmr_double", tmr_double);
    scale_report("counted_single", counted_single);
    scale_report("rewritten_single", rewritten_single);
    scale_report("flagged_double", flagged_double);
    scale_report("bad_bank_double", bad_double);
    scale_report("counted_double", counted_double);
    scale_report("silent_wrong", silent_wrong);
    scale_report("false_flags", false_flags);
    scale_report("records", records_seen);
    scale_report("bank_loads", scale_bank_loads);
    scale_report("late_memories", late);
    scale_report("sweep_measured", sweep);
    scale_report("sweep_max_cycles", sweep_max);
    scale_report("flip_clear_max_cycles", clear_max);
  endtask

  // use case 6: banks, thresholds, window length and pretrigger changed under traffic

  typedef struct {
    bit valid;
    int window;
    int pretrigger;
    int bank;
    int bank_id;
  } scale_set_t;
  scale_set_t scale_sets[256];
  int scale_notes_checked = 0;
  int scale_mixed = 0;

  // each record under exactly the set of its generation, and equal to the model's record, checked before its
  // generation number can come round again
  function automatic void scale_check_notes();
    while (scale_notes_checked < u0.record_notes.size()) begin
      record_note_t note = u0.record_notes[scale_notes_checked];
      scale_set_t set = scale_sets[note.generation];
      bit short = note.flags[FLAG_PRETRIG_SHORT];
      scale_notes_checked++;
      if (!set.valid || note.window != set.window || note.bank != set.bank || note.bank_id != set.bank_id ||
          (!short && note.pretrigger != set.pretrigger) || note.failed > 0) begin
        scale_mixed++;
        check_fail($sformatf({"reconfig_scale: event %0d generation %0d W %0d P %0d bank %0d ID %04h, %0d failed checks, ",
                              "the generation's set W %0d P %0d bank %0d ID %04h%s"},
                             note.event_number, note.generation, note.window, note.pretrigger, note.bank, note.bank_id,
                             note.failed, set.window, set.pretrigger, set.bank, set.bank_id,
                             set.valid ? "" : ", never applied"));
      end else begin
        check_pass();
      end
    end
  endfunction

  // +events=E records and a change every 2 to +every=4 records. Every fourth change is a window length
  // committed right behind an impact after a quiet stretch, so that it applies while that event still holds its
  // slot, and the STATUS read after the apply shows it.
  task automatic test_reconfig_scale();
    int events = 16;
    int every = 4;
    int commits = 0;
    int refused_commits = 0;
    int w_changes = 0;
    int w_changes_queued = 0;
    int threshold_changes = 0;
    int p_changes = 0;
    int records = 0;
    int mixed = 0;
    int changes = 0;
    int window = 512;
    int pretrigger = 128;
    int bank_ids[2];
    int next_change;
    int last_records = 0;
    longint unsigned last_record_cycle;
    logic [31:0] value;

    void'($value$plusargs("events=%d", events));
    void'($value$plusargs("every=%d", every));
    bring_up(window, pretrigger, 64);
    scale_generation = 0;
    scale_applied();
    scale_active_bank = 1;
    bank_ids[1] = 16'hB001;
    scale_check_generation("reconfig_scale after bring-up");
    scale_load_bank(0);
    bank_ids[0] = 16'hC000 + scale_bank_loads - 1;
    foreach (scale_sets[g]) scale_sets[g].valid = 0;
    scale_sets[1] = '{1, window, pretrigger, 1, bank_ids[1]};
    scale_notes_checked = 0;
    scale_mixed = 0;
    u0.record_notes.delete();
    u0.keep_record_notes = 1;
    stream_backpressure(60);
    scale_stream_start(window + 150);
    next_change = $urandom_range(2, every);

    last_record_cycle = u0.cycle;
    while (u0.record_notes.size() < events) begin
      bit refused;
      bit new_window = 0;
      bit queued = 0;
      u0.wait_cycles(1024);
      if (u0.record_notes.size() != last_records) begin
        last_records = u0.record_notes.size();
        last_record_cycle = u0.cycle;
      end
      if (u0.cycle > last_record_cycle + 1000000)
        $fatal(1, "reconfig_scale: no record for 1000000 cycles, %0d of %0d checked", last_records, events);
      scale_check_notes();
      if (u0.record_notes.size() < next_change) continue;
      next_change = u0.record_notes.size() + $urandom_range(2, every);
      changes++;

      // thresholds, each channel its own multiple
      if ($urandom_range(1) == 0) begin
        for (int i = 0; i < 4; i++)
          u0.queue_write(REG_THRESH + 18'(4 * i), {8'($urandom_range(48, 160)), 8'($urandom_range(48, 160)),
                                                  8'($urandom_range(48, 160)), 8'($urandom_range(48, 160))});
        threshold_changes++;
      end

      // window length and pretrigger, or the pretrigger alone
      if (changes % 4 == 0 || $urandom_range(2) == 0) begin
        window = 32 * $urandom_range(8, 64);
        new_window = 1;
      end
      if (new_window || $urandom_range(2) == 0) begin
        int most = window - 32 < 1024 ? window - 32 : 1024;
        pretrigger = 16 * $urandom_range(8, most / 16);
        p_changes++;
      end
      u0.set_window(window, pretrigger);
      u0.set_holdoff(window);

      // a new ensemble in the bank not in use, selected by this commit
      if ($urandom_range(2) == 0) begin
        int bank = 1 - scale_active_bank;
        scale_load_bank(bank);
        bank_ids[bank] = 16'hC000 + scale_bank_loads - 1;
        scale_active_bank = bank;
        u0.set_classify(bank, 50);
      end

      // every fourth change: one impact after a quiet stretch and the commit right behind it
      if (changes % 4 == 0) begin
        scale_stream = 0;
        u0.wait_frames(scale_spacing);
        impact_in(20, 3500.0, 5, 2);
        u0.wait_frames(40);
        queued = 1;
      end
      scale_commit(refused);
      commits++;
      if (refused) begin
        refused_commits++;
        check_fail("reconfig_scale: a commit of a valid set was refused");
      end else begin
        scale_applied();
        scale_sets[scale_generation] = '{1, window, pretrigger, scale_active_bank, bank_ids[scale_active_bank]};
        if (new_window) w_changes++;
        u0.read_ok(REG_STATUS, value);
        if (queued && value[3:2] != 0) w_changes_queued++;
        scale_check_generation("reconfig_scale after a commit");
      end
      if (queued) begin
        u0.wait_frames(window + 200);
        scale_stream_start(window + 150);
      end else begin
        scale_spacing = window + 150;
      end
    end

    scale_stream_stop();
    finish();
    u0.keep_record_notes = 0;

    scale_check_notes();
    records = scale_notes_checked;
    mixed = scale_mixed;
    $display("reconfig_scale: %0d changes, %0d commits (%0d refused), %0d bank loads, %0d window changes (%0d with events queued), %0d threshold and %0d pretrigger changes",
             changes, commits, refused_commits, scale_bank_loads, w_changes, w_changes_queued, threshold_changes,
             p_changes);
    check(w_changes_queued > 0 || changes < 4,
          "reconfig_scale: no window change applied with an event in a slot");
    scale_report("events", records);
    scale_report("commits", commits);
    scale_report("refused_commits", refused_commits);
    scale_report("trig_en_held_commits", scale_held_commits);
    scale_report("bank_loads", scale_bank_loads);
    scale_report("w_changes", w_changes);
    scale_report("w_changes_queued", w_changes_queued);
    scale_report("threshold_changes", threshold_changes);
    scale_report("p_changes", p_changes);
    scale_report("records_checked", records);
    scale_report("mixed_records", mixed);
  endtask

  `define CRS_SCALE_TESTS \
    `CRS_TEST(upsets_scale) \
    `CRS_TEST(reconfig_scale)

  `define CRS_SCALE_NAMES "upsets_scale reconfig_scale"
