  // A COMMIT of new GAIN values (and of new FILTER and MS_MIN values in the sweeps) that waits for a boundary made
  // by the stream: an expired candidate, an ended capture or the watchdog close. Frame X holds the boundary, so
  // frame X + 1 is the first frame counted after the apply and the first at the new settings. Coincidences at
  // X + 127 and X + 128 must give exactly one trigger, at X + 128 (interface specification, Events). The block is
  // reset before every round, so each round stands alone, and every record is compared with the model.

  localparam int BOUND_EXPIRE = 0;
  localparam int BOUND_CAPTURE = 1;
  localparam int BOUND_WATCHDOG = 2;

  localparam int BOUND_W = 256;
  localparam int BOUND_P = 128;
  localparam int BOUND_HOLDOFF = 40;
  localparam int BOUND_SILENCE = 300;
  localparam int BOUND_GAIN = 1280;
  localparam int BOUND_HP_SHIFT = 3;
  localparam int BOUND_MS_SHIFT = 6;
  localparam int unsigned BOUND_MS_MIN = 32'h5000_0000;

  int bound_rounds = 0;
  int bound_failed_rounds = 0;

  // words lost around frame X on top of a round's own cut, and whether the commit changes FILTER and MS_MIN too
  typedef struct {
    int offset;
    int first;
    int count;
  } bound_cut_t;
  bound_cut_t bound_cuts[$];
  bit bound_front_end = 0;

  task automatic bound_bring_up(int coinc_window, int watchdog);
    bring_up(BOUND_W, BOUND_P, 1, 4, 16);
    u0.set_holdoff(BOUND_HOLDOFF);
    u0.set_coinc(2, coinc_window);
    u0.set_filter(2, 4);
    u0.set_ms_min(32'h4000_0000);
    u0.set_thresholds(4);
    u0.set_watchdog(watchdog);
    u0.commit_ok();
    u0.wait_frames(BOUND_P + 16);
  endtask

  // every GAIN register to one value, shadow only
  task automatic bound_gains(int gain);
    for (int i = 0; i < 8; i++) begin
      u0.gain_words[i] = {4'h0, 12'(gain), 4'h0, 12'(gain)};
      u0.queue_write(REG_GAIN + 18'(4 * i), u0.gain_words[i]);
    end
    u0.flush();
  endtask

  // MS_MIN goes up so that the sine stays clear of the threshold at the new gain and the floor still holds every
  // mean square
  task automatic bound_settings();
    if (bound_front_end) begin
      u0.set_filter(BOUND_HP_SHIFT, BOUND_MS_SHIFT);
      u0.set_ms_min(BOUND_MS_MIN);
    end
    bound_gains(BOUND_GAIN);
  endtask

  task automatic bound_commit(string label, output int generation);
    logic [31:0] status;
    u0.read_ok(REG_STATUS, status);
    generation = int'(status[15:8]);
    u0.queue_write(REG_COMMIT, 1);
    u0.flush();
    u0.read_ok(REG_STATUS, status);
    check(status[1] && status[15:8] == 8'(generation),
          $sformatf("%s: STATUS %08h after the COMMIT, expected COMMIT_PENDING set and GENERATION %0d (boundary not yet made)",
                    label, status, generation));
  endtask

  // waits for count checked records since the reset; returns 0 after timeout cycles
  task automatic bound_wait_records(int count, int timeout, output bit done);
    longint unsigned start = u0.cycle;
    done = 1;
    while (u0.records_checked_since_reset() < count) begin
      @(posedge clk);
      if (u0.cycle > start + timeout) begin
        done = 0;
        return;
      end
    end
  endtask

  // Round of one kind. position is the qualifying channel of the trigger before a watchdog silence, k the cycles
  // from the WATCHDOG-th silent cycle to the next word, and cut_count words from channel cut_first of frame
  // X + cut_offset are lost.
  task automatic bound_round(string name, int kind, int position, int k, int cut_offset, int cut_first,
                             int cut_count);
    longint unsigned x;
    longint unsigned last_word;
    longint unsigned target;
    int coinc_window = kind == BOUND_EXPIRE ? 8 : 2;
    int earlier = kind == BOUND_EXPIRE ? 0 : 1;
    int generation;
    int triggers_127;
    int triggers_128;
    int expected;
    int failures = int'(errors);
    int loose;
    bit done;
    logic [31:0] status;
    logic [31:0] value;
    string label = $sformatf("%s: position %0d, k %0d, frame X%s%0d words %0d to %0d lost", name, position, k,
                             cut_offset < 0 ? " - " : " + ", cut_offset < 0 ? -cut_offset : cut_offset, cut_first,
                             cut_first + cut_count - 1);
    if (cut_count == 0) label = $sformatf("%s: position %0d, k %0d", name, position, k);
    if (cut_count == 0 && bound_cuts.size() == 0) label = {label, ", full frames"};
    foreach (bound_cuts[i])
      label = $sformatf("%s, frame X%s%0d words %0d to %0d lost", label, bound_cuts[i].offset < 0 ? " - " : " + ",
                        bound_cuts[i].offset < 0 ? -bound_cuts[i].offset : bound_cuts[i].offset, bound_cuts[i].first,
                        bound_cuts[i].first + bound_cuts[i].count - 1);
    if (bound_front_end)
      label = $sformatf("%s, GAIN %0d, HP_SHIFT %0d, MS_SHIFT %0d, MS_MIN %08h", label, BOUND_GAIN, BOUND_HP_SHIFT,
                        BOUND_MS_SHIFT, BOUND_MS_MIN);

    bound_bring_up(coinc_window, kind == BOUND_WATCHDOG ? BOUND_SILENCE : 0);
    u0.keep_record_notes = 1;
    u0.record_notes.delete();
    loose = u0.records_loose;
    bound_rounds++;

    case (kind)
      BOUND_EXPIRE: x = u0.u_adc.frame + 48;
      BOUND_CAPTURE: x = u0.u_adc.frame + 40 + BOUND_W - BOUND_P;
      default: x = u0.u_adc.frame + 80;
    endcase
    if (cut_count > 0) lose_words(x + longint'(cut_offset), cut_first, cut_count);
    foreach (bound_cuts[i]) lose_words(x + longint'(bound_cuts[i].offset), bound_cuts[i].first, bound_cuts[i].count);
    ports_pulse(x + 127, 4, 6000.0);
    ports_pulse(x + 127, 5, 6000.0);
    ports_pulse(x + 128, 6, 6000.0);
    ports_pulse(x + 128, 7, 6000.0);

    case (kind)
      BOUND_EXPIRE: begin
        // a lone hit at frame X - 8 opens a candidate that expires as frame X starts
        ports_pulse(x - coinc_window, 0, 6000.0);
        bound_settings();
        while (u0.u_adc.frame < x - coinc_window + 2) @(negedge clk);
        bound_commit(label, generation);
        check(u0.u_adc.frame < x - 1, $sformatf("%s: stimulus: COMMIT accepted at frame X - %0d", label,
                                                 x - u0.u_adc.frame));
      end
      BOUND_CAPTURE: begin
        // a trigger at frame X - 128, whose capture ends as frame X starts
        ports_pulse(x - (BOUND_W - BOUND_P), 2, 6000.0);
        ports_pulse(x - (BOUND_W - BOUND_P), 3, 6000.0);
        while (u0.u_adc.frame < x - (BOUND_W - BOUND_P) + 20) @(negedge clk);
        bound_settings();
        bound_commit(label, generation);
        check(crs_model_expected_count(u0.model) == 1 && u0.u_adc.frame < x - 1,
              $sformatf("%s: stimulus: %0d model triggers before the COMMIT, COMMIT at frame X - %0d", label,
                        crs_model_expected_count(u0.model), x - u0.u_adc.frame));
      end
      default: begin
        // a trigger that qualifies at channel `position` of frame X, then silence from the next cycle
        ports_pulse(x, position - 1, 6000.0);
        ports_pulse(x, position, 6000.0);
        lose_words(x, position + 1, 15 - position);
        while (u0.u_adc.frame < x || (u0.u_adc.frame == x && u0.u_adc.channel <= position)) @(negedge clk);
        u0.u_adc.stop();
        u0.wait_cycles(4);
        last_word = ports_adc_cycle;
        check(ports_adc_tag == position && crs_model_expected_count(u0.model) == 1,
              $sformatf("%s: stimulus: last word before the silence tagged %0d, %0d model triggers, expected %0d and 1",
                        label, ports_adc_tag, crs_model_expected_count(u0.model), position));

        // new gains and COMMIT 40 cycles after the qualifying word, while the slot captures
        while (u0.cycle < last_word + 40) @(negedge clk);
        bound_settings();
        bound_commit(label, generation);
        u0.read_ok(REG_STATUS, status);
        check(status[3:2] != 0, $sformatf("%s: STATUS %08h during the silence, expected a slot busy", label, status));
        check(u0.cycle + 40 < last_word + BOUND_SILENCE,
              $sformatf("%s: stimulus: COMMIT written up to cycle %0d, silence from %0d", label, u0.cycle,
                        last_word + 1));

        // words again k cycles after the WATCHDOG-th silent cycle
        target = last_word + BOUND_SILENCE + k;
        while (u0.cycle + 1 < target) @(negedge clk);
        u0.u_adc.start();
        u0.wait_cycles(4);
        check(ports_adc_resume == target,
              $sformatf("%s: stimulus: words resumed at cycle %0d, expected %0d (silence from cycle %0d)", label,
                        ports_adc_resume, target, last_word + 1));
      end
    endcase

    // STATUS is read eight frames after the boundary, because an apply made by a frame start lands up to 26 cycles
    // after that frame's first word
    while (u0.u_adc.frame < x + 8) @(negedge clk);
    u0.read_ok(REG_STATUS, status);
    check(!status[1] && status[15:8] == 8'(generation + 1),
          $sformatf("%s: STATUS %08h at frame X + 8, expected COMMIT_PENDING clear and GENERATION %0d", label, status,
                    generation + 1));

    // the model's answer: nothing from frame X + 127, a trigger at X + 128
    while (u0.u_adc.frame < x + 128 || (u0.u_adc.frame == x + 128 && u0.u_adc.channel < 2)) @(negedge clk);
    u0.wait_cycles(4);
    triggers_127 = crs_model_expected_count(u0.model) - earlier;
    while (u0.u_adc.frame < x + 129 || (u0.u_adc.frame == x + 129 && u0.u_adc.channel < 2)) @(negedge clk);
    u0.wait_cycles(4);
    triggers_128 = crs_model_expected_count(u0.model) - earlier - triggers_127;
    check(triggers_127 == 0 && triggers_128 == 1,
          $sformatf("%s: model triggers at frame X + 127: %0d, at X + 128: %0d, expected 0 and 1", label,
                    triggers_127, triggers_128));

    u0.wait_frames(8);
    expected = crs_model_expected_count(u0.model);
    u0.read_ok(CNT_TRIGGERS, value);
    check(value == expected, $sformatf("%s: TRIGGERS %0d after frame X + 136, model %0d (coincidence at X + 128 a trigger, X + 127 ignored)",
                                       label, value, expected));
    bound_wait_records(expected, 40000, done);
    check(done, $sformatf("%s: %0d of %0d model records after frame X + 136 + 2500 frames", label,
                          u0.records_checked_since_reset(), expected));
    for (int index = 0; index < expected; index++) begin
      int found = -1;
      foreach (u0.record_notes[i]) if (u0.record_notes[i].index == index) found = i;
      if (found < 0) begin
        check_fail($sformatf("%s: no checked record of model trigger %0d", label, index));
        continue;
      end
      check(u0.record_notes[found].failed == 0,
            $sformatf("%s: record of model trigger %0d (flags %04h, generation %0d) failed %0d checks against the model",
                      label, index, u0.record_notes[found].flags, u0.record_notes[found].generation,
                      u0.record_notes[found].failed));
      if (kind == BOUND_WATCHDOG && index == 0)
        check(u0.record_notes[found].flags[FLAG_WATCHDOG],
              $sformatf("%s: record of the trigger before the silence flags %04h, expected WATCHDOG", label,
                        u0.record_notes[found].flags));
    end
    check(u0.records_loose == loose,
          $sformatf("%s: %0d records compared without their class or some features", label, u0.records_loose - loose));
    u0.wait_frames(16);
    u0.drain(100000);
    u0.check_counters();
    u0.keep_record_notes = 0;
    if (int'(errors) != failures) bound_failed_rounds++;
    $display("bound: %s: %s", label, int'(errors) != failures ? "FAILED" : "passed");
  endtask

  task automatic bound_summary(string name);
    $display("bound: %s: %0d of %0d rounds failed", name, bound_failed_rounds, bound_rounds);
  endtask

  // the watchdog close as the boundary, words again k cycles after the silence
  task automatic bound_watchdog_sweep(string name, int ks[$]);
    ports_sine(1500.0, 32.0);
    foreach (ks[i]) bound_round(name, BOUND_WATCHDOG, 15, ks[i], 0, 0, 0);
    bound_summary(name);
  endtask

  task automatic test_wd_commit_boundary();
    int ks[$];
    for (int k = 28; k <= 51; k++) ks.push_back(k);
    bound_watchdog_sweep("wd_commit_boundary", ks);
  endtask

  task automatic test_wd_commit_boundary_late();
    int ks[$];
    for (int k = 52; k <= 75; k++) ks.push_back(k);
    ks.push_back(92);
    ks.push_back(100);
    ks.push_back(130);
    bound_watchdog_sweep("wd_commit_boundary_late", ks);
  endtask

  // the watchdog after a trigger that qualifies at other channels (the rest of frame X lost), and short frames
  // after the silence
  task automatic test_wd_commit_word();
    int positions[5] = '{1, 4, 8, 12, 14};
    int words[3] = '{3, 5, 8};
    ports_sine(1500.0, 32.0);
    foreach (positions[i]) bound_round("wd_commit_word", BOUND_WATCHDOG, positions[i], 40, 0, 0, 0);
    foreach (words[i]) bound_round("wd_commit_word", BOUND_WATCHDOG, 15, 40, 1, words[i], 16 - words[i]);
    bound_round("wd_commit_word", BOUND_WATCHDOG, 15, 40, 1, 0, 2);
    bound_summary("wd_commit_word");
  endtask

  // frame X at full length, cut to 3 to 8 words, started at the tag-1 or tag-3 word, and frames X - 1 and X + 1 cut
  task automatic bound_frame_sweep(string name, int kind);
    int words[6] = '{3, 4, 5, 6, 7, 8};
    ports_sine(1500.0, 32.0);
    bound_round(name, kind, 0, 0, 0, 0, 0);
    foreach (words[i]) bound_round(name, kind, 0, 0, 0, words[i], 16 - words[i]);
    bound_round(name, kind, 0, 0, 0, 0, 1);
    bound_round(name, kind, 0, 0, 0, 0, 3);
    bound_round(name, kind, 0, 0, -1, 5, 11);
    bound_round(name, kind, 0, 0, 1, 4, 12);
    bound_summary(name);
  endtask

  task automatic test_expire_commit_gain();
    bound_frame_sweep("expire_commit_gain", BOUND_EXPIRE);
  endtask

  task automatic test_capture_end_commit_gain();
    bound_frame_sweep("capture_end_commit_gain", BOUND_CAPTURE);
  endtask

  // frames X + first_offset to X + last_offset cut to the given words, at their end or at their start
  function automatic void bound_cut_frames(int first_offset, int last_offset, int words, bit at_start);
    bound_cut_t cut;
    bound_cuts.delete();
    if (words >= 16) return;
    for (int offset = first_offset; offset <= last_offset; offset++) begin
      cut.offset = offset;
      cut.first = at_start ? 0 : words;
      cut.count = 16 - words;
      bound_cuts.push_back(cut);
    end
  endfunction

  task automatic bound_commit_sweep(string name, int kind);
    int starts[6] = '{1, 2, 4, 7, 11, 14};
    ports_sine(1500.0, 32.0);
    bound_front_end = 1;
    for (int m = 16; m >= 1; m--) begin
      bound_cut_frames(0, 0, m, 0);
      bound_round(name, kind, 0, 0, 0, 0, 0);
    end
    for (int m = 1; m <= 15; m++) begin
      bound_cut_frames(-1, 1, m, 0);
      bound_round(name, kind, 0, 0, 0, 0, 0);
    end
    foreach (starts[i]) begin
      bound_cut_frames(-1, 1, starts[i], 1);
      bound_round(name, kind, 0, 0, 0, 0, 0);
    end
    bound_cuts.delete();
    bound_front_end = 0;
    bound_summary(name);
  endtask

  task automatic test_expire_commit_sweep();
    bound_commit_sweep("expire_commit_sweep", BOUND_EXPIRE);
  endtask

  task automatic test_capture_end_commit_sweep();
    bound_commit_sweep("capture_end_commit_sweep", BOUND_CAPTURE);
  endtask

  // words again at several delays after the watchdog close, in frames of 16 words and with the first four frames
  // after the silence cut
  task automatic test_wd_commit_sweep();
    int ks[5] = '{28, 40, 75, 91, 200};
    int words[6] = '{16, 8, 5, 3, 2, 1};
    ports_sine(1500.0, 32.0);
    bound_front_end = 1;
    foreach (words[j])
      foreach (ks[i]) begin
        bound_cut_frames(1, 4, words[j], 0);
        bound_round("wd_commit_sweep", BOUND_WATCHDOG, 15, ks[i], 0, 0, 0);
      end
    bound_cuts.delete();
    bound_front_end = 0;
    bound_summary("wd_commit_sweep");
  endtask

  `define CRS_BOUNDARY_TESTS \
    `CRS_TEST(wd_commit_boundary) \
    `CRS_TEST(wd_commit_boundary_late) \
    `CRS_TEST(wd_commit_word) \
    `CRS_TEST(expire_commit_gain) \
    `CRS_TEST(capture_end_commit_gain) \
    `CRS_TEST(expire_commit_sweep) \
    `CRS_TEST(capture_end_commit_sweep) \
    `CRS_TEST(wd_commit_sweep)

  `define CRS_BOUNDARY_NAMES {"wd_commit_boundary wd_commit_boundary_late wd_commit_word expire_commit_gain ", \
                              "capture_end_commit_gain expire_commit_sweep capture_end_commit_sweep wd_commit_sweep"}
