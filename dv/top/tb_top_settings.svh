  // FILTER and MS_MIN changes at a boundary made by a qualifying word, on the setup of the fe_* port tests. Every
  // record is compared with the model, payload and features, and the probe's feature words once more.

  typedef struct {
    int hp_shift;
    int ms_shift;
    int unsigned ms_min;
    int gain;
  } settings_t;

  // With threshold multiple 2.0 a sample hits when |z| exceeds twice the rms that its mean square stands for. The
  // sine's mean square sits below an MS_MIN of 2^25 (so hits need |z| > 2896) and above one of 2^20, where the
  // sine stays under the threshold by about 30 percent at its peak.
  localparam int SETTINGS_THRESH = 32;
  localparam settings_t SETTINGS_FLOOR = '{hp_shift: 2, ms_shift: 4, ms_min: 32'h0200_0000, gain: 1024};
  localparam settings_t SETTINGS_TRACK = '{hp_shift: 3, ms_shift: 5, ms_min: 32'h0010_0000, gain: 1024};

  settings_t settings_now;
  settings_t settings_other;

  function automatic string settings_text(settings_t set);
    return $sformatf("HP_SHIFT %0d, MS_SHIFT %0d, MS_MIN %08h, GAIN %0d", set.hp_shift, set.ms_shift, set.ms_min,
                     set.gain);
  endfunction

  // the pinned setup of the fe_* tests
  task automatic settings_bring_up_pinned();
    ports_fe_bring_up();
    settings_now = '{hp_shift: 2, ms_shift: 4, ms_min: 32'h4000_0000, gain: 1024};
    settings_other = '{hp_shift: 3, ms_shift: 5, ms_min: 32'h4000_0000, gain: 1280};
  endtask

  // the same, with thresholds and floors under which the mean square of the sine can leave its floor
  task automatic settings_bring_up_tracking();
    ports_bring_up(256, 128, 300, 2, 100);
    u0.set_thresholds(SETTINGS_THRESH);
    u0.set_ms_min(SETTINGS_FLOOR.ms_min);
    u0.commit_ok();
    u0.wait_frames(128 + 16);
    ports_sine(1500.0, 32.0);
    u0.wait_frames(64);
    ports_fe_records = 0;
    settings_now = SETTINGS_FLOOR;
    settings_other = SETTINGS_TRACK;
  endtask

  // lose every word of a frame from channel `words` on
  function automatic void settings_cut(longint unsigned frame, int words);
    for (int c = words; c < 16; c++) u0.u_adc.inject(frame, c, u0.u_adc.LOSE, 0);
  endfunction

  // One round as in ports_fe_round, with FILTER, MS_MIN and GAIN switched to the other set and committed under the
  // open retrigger candidate. Frames n - 1, n and n + 1 keep previous, words and following words.
  task automatic settings_round(string label, int open_channel, int q, int previous, int words, int following);
    longint unsigned t0 = u0.u_adc.frame + 20;
    longint unsigned n = t0 + 250;
    logic [31:0] status;
    int generation;
    settings_t next = settings_other;
    settings_other = settings_now;
    settings_now = next;

    ports_pulse(t0, 0, 6000.0);
    ports_pulse(t0, 1, 6000.0);
    ports_pulse(t0 + 200, open_channel, 6000.0);
    settings_cut(n - 1, previous);
    settings_cut(n, words);
    settings_cut(n + 1, following);
    ports_pulse(n, q, 6000.0);
    ports_pulse(n + 128, 4, 6000.0);
    ports_pulse(n + 128, 5, 6000.0);
    ports_pulse(n + 129, 4, 6000.0);
    ports_pulse(n + 129, 5, 6000.0);

    // shadow writes and COMMIT well before frame n - 1
    while (u0.u_adc.frame < t0 + 211) @(posedge clk);
    u0.read_ok(REG_STATUS, status);
    generation = int'(status[15:8]);
    u0.set_filter(next.hp_shift, next.ms_shift);
    u0.set_ms_min(next.ms_min);
    for (int c = 0; c < 16; c++) u0.set_gain(c, next.gain);
    u0.queue_write(REG_COMMIT, 1);
    u0.flush();
    u0.read_check(REG_COMMIT, "COMMIT under an open retrigger candidate");
    u0.read_ok(REG_STATUS, status);
    check(status[1] && int'(status[15:8]) == generation,
          $sformatf("%s: STATUS %08h after the COMMIT, expected COMMIT_PENDING and GENERATION %0d", label, status,
                    generation));
    check(u0.u_adc.frame + 4 < n - 1,
          $sformatf("%s: stimulus: the writes ended at frame %0d, too near frame n %0d", label, u0.u_adc.frame, n));

    // applied at the qualification, not before
    while (u0.u_adc.frame < n + 4) @(posedge clk);
    u0.read_ok(REG_STATUS, status);
    check(!status[1] && int'(status[15:8]) != generation,
          $sformatf("%s: STATUS %08h four frames after frame n, expected the commit applied", label, status));
  endtask

  task automatic settings_end_round(string label);
    int loose = u0.records_loose;
    ports_fe_end_round(label);
    check(u0.records_loose == loose,
          $sformatf("%s: %0d records compared without their class or some features", label,
                    u0.records_loose - loose));
  endtask

  task automatic test_fe_filter_sweep();
    settings_bring_up_pinned();
    for (int q = 0; q < 16; q++) begin
      string label = $sformatf("fe_filter_sweep: q %0d, to %s", q, settings_text(settings_other));
      settings_round(label, q == 0 ? 15 : 0, q, 16, 16, 16);
      settings_end_round(label);
    end
    ports_fe_finish("fe_filter_sweep");
  endtask

  // each position in both directions, from the floor to the sine's own mean square and back
  task automatic test_fe_ms_min_sweep();
    int qs[4] = '{15, 8, 1, 0};
    settings_bring_up_tracking();
    foreach (qs[i])
      for (int pass = 0; pass < 2; pass++) begin
        string label = $sformatf("fe_ms_min_sweep: q %0d, to %s", qs[i], settings_text(settings_other));
        settings_round(label, qs[i] == 0 ? 15 : 0, qs[i], 16, 16, 16);
        settings_end_round(label);
      end
    ports_fe_finish("fe_ms_min_sweep");
  endtask

  // Frame n cut to m words with the qualifying word before its last, or at its only word. The last rounds cut
  // frames n - 1 and n + 1 as well, so a channel comes back within a few cycles on both sides of the boundary.
  task automatic test_fe_filter_cut();
    settings_bring_up_tracking();
    for (int m = 1; m < 16; m++) begin
      int q = m < 2 ? 0 : m - 2;
      string label = $sformatf("fe_filter_cut: frame n of %0d words, q %0d, to %s", m, q,
                               settings_text(settings_other));
      settings_round(label, 15, q, 16, m, 16);
      settings_end_round(label);
    end
    for (int m = 1; m <= 3; m++) begin
      int q = m < 2 ? 0 : m - 2;
      string label = $sformatf("fe_filter_cut: frames n - 1 to n + 1 of %0d words, q %0d, to %s", m, q,
                               settings_text(settings_other));
      settings_round(label, 15, q, m, m, m);
      settings_end_round(label);
    end
    ports_fe_finish("fe_filter_cut");
  endtask

  `define CRS_SETTINGS_TESTS \
    `CRS_TEST(fe_filter_sweep) \
    `CRS_TEST(fe_ms_min_sweep) \
    `CRS_TEST(fe_filter_cut)

  `define CRS_SETTINGS_NAMES "fe_filter_sweep fe_ms_min_sweep fe_filter_cut"
