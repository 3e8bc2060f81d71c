  // Cases driven at the ports only, with the records checked against the model and each case's own rule from the
  // interface specification asserted directly. Most run the pinned front end: HP_SHIFT 2, MS_SHIFT 4, MS_MIN 2^30
  // and every threshold multiple 4, so every mean square sits at its floor and a sample hits when |z| > 2048.

  localparam int PORTS_UE_ID = 57;
  localparam int PORTS_AGE_ADDRESS = 2;
  localparam int PORTS_GUARD_ID = 60;

  // port monitors

  longint unsigned ports_b_cycle = 0;
  int unsigned ports_b_count = 0;
  longint unsigned ports_aw_cycle = 0;
  longint unsigned ports_w_cycle = 0;
  longint unsigned ports_adc_cycle = 0;
  longint unsigned ports_irq_rise = 0;
  bit ports_irq_last = 0;

  always @(posedge clk) begin
    if (m_axi_bvalid && m_axi_bready) begin
      ports_b_cycle = u0.cycle;
      ports_b_count++;
    end
    if (u0.s_axil_awvalid && u0.s_axil_awready) ports_aw_cycle = u0.cycle;
    if (u0.s_axil_wvalid && u0.s_axil_wready) ports_w_cycle = u0.cycle;
    if (u0.s_adc_valid) ports_adc_cycle = u0.cycle;
    if (u0.irq && !ports_irq_last) ports_irq_rise = u0.cycle;
    ports_irq_last = u0.irq;
  end

  function automatic longint unsigned ports_accept_cycle();
    return ports_aw_cycle > ports_w_cycle ? ports_aw_cycle : ports_w_cycle;
  endfunction

  // stimulus

  // the block brought up with a window, hold-off and coincidence, pinned unless told otherwise
  task automatic ports_bring_up(int w, int p, int holdoff, int coinc_count, int coinc_window, int pages = 16,
                                bit pinned = 1);
    bring_up(w, p, 1, 4, pages);
    u0.set_holdoff(holdoff);
    u0.set_coinc(coinc_count, coinc_window);
    if (pinned) begin
      u0.set_filter(2, 4);
      u0.set_ms_min(32'h4000_0000);
      u0.set_thresholds(4);
    end
    u0.commit_ok();
    u0.wait_frames(p + 16);
  endtask

  // one sample of one channel, value LSB above the noise, in a stimulus frame
  function automatic void ports_pulse(longint unsigned frame, int channel, real value);
    int last;
    u0.u_adc.add_impact(frame, value / $sin(0.3), channel, 0, 0.01, 1000.0);
    last = u0.u_adc.impacts.size() - 1;
    for (int c = 0; c < 16; c++) if (c != channel) u0.u_adc.impacts[last].amplitude[c] = 0.0;
  endfunction

  // the same sine on every channel from now on
  function automatic void ports_sine(real amplitude, real period);
    int last;
    u0.u_adc.add_impact(u0.u_adc.frame, amplitude, 0, 0, 1.0e12, period);
    last = u0.u_adc.impacts.size() - 1;
    for (int c = 0; c < 16; c++) u0.u_adc.impacts[last].amplitude[c] = amplitude;
  endfunction

  // published records by position since reset

  function automatic logic [63:0] ports_desc_word(int position, int word);
    return memory_read(longint'(u0.desc_base) + 256 * (longint'(position) % u0.desc_count()) + 8 * longint'(word));
  endfunction

  function automatic logic [15:0] ports_flags(int position);
    logic [63:0] word = ports_desc_word(position, 0);
    return word[31:16];
  endfunction

  function automatic int ports_class(int position);
    logic [63:0] word = ports_desc_word(position, 3);
    return int'(word[19:16]);
  endfunction

  function automatic int ports_feature(int position, int feature);
    logic [63:0] word = ports_desc_word(position, 10 + feature / 4);
    logic signed [15:0] value = word[16*(feature%4)+:16];
    return int'(value);
  endfunction

  // the model's feature of a trigger by its index
  function automatic int ports_model_feature(int index, int feature);
    longint desc[32];
    longint care[32];
    int outcome;
    logic [63:0] word;
    logic signed [15:0] value;
    if (crs_model_get_expected(u0.model, index, desc, care, outcome) != 1) return -32768;
    word = desc[10+feature/4];
    value = word[16*(feature%4)+:16];
    return int'(value);
  endfunction

  // error log, read out and popped
  logic [31:0] ports_log[$];

  task automatic ports_read_log();
    logic [31:0] status;
    logic [31:0] entry;
    ports_log.delete();
    u0.read_ok(REG_ERRLOG_STATUS, status);
    repeat (int'(status[4:0])) begin
      u0.read_ok(REG_ERRLOG_ENTRY, entry);
      $display("ports: log entry ID %0d address %0d UE %0b", entry[21:16], entry[15:0], entry[30]);
      ports_log.push_back(entry);
      u0.queue_write(REG_CMD, 32'h8);
      u0.flush();
    end
  endtask

  function automatic int ports_log_count(int memory, int address);
    int count = 0;
    foreach (ports_log[i])
      if (ports_log[i][31] && int'(ports_log[i][21:16]) == memory && (address < 0 || int'(ports_log[i][15:0]) == address))
        count++;
    return count;
  endfunction

  task automatic ports_counter(logic [17:0] address, output logic [31:0] value);
    u0.read_ok(address, value);
  endtask

  // 1: a queued window must be read before it is 4,032 frames old while the transform drain waits for a stalled
  // write-address channel (interface specification, Payload backpressure)

  task automatic test_queued_age_stall();
    longint unsigned f;
    logic [31:0] value;
    logic [15:0] flags;
    ports_bring_up(2048, 1024, 5, 2, 2, 64);
    // the held bus stretches the decision latency past the figure for a bus without wait states
    u0.latency_limit = 200000;
    ports_sine(1500.0, 32.0);
    u0.wait_frames(64);
    f = u0.u_adc.frame + 20;
    ports_pulse(f, 0, 6000.0);
    ports_pulse(f, 1, 6000.0);
    ports_pulse(f + 10, 4, 6000.0);
    ports_pulse(f + 10, 5, 6000.0);
    while (u0.u_adc.frame < f + 13) @(posedge clk);
    u_mem.aw_stall_percent = 100;
    u0.wait_cycles(70000);
    u_mem.aw_stall_percent = 0;
    u_mem.w_stall_percent = 0;
    u_mem.b_latency_min = 1;
    u_mem.b_latency_max = 1;
    wait_records(2, 400000);
    u0.wait_frames(64);

    flags = ports_flags(1);
    check(!flags[FLAG_ABORTED] && !flags[FLAG_WINDOW_UE] && !flags[FLAG_UNCLASSIFIED] && flags[FLAG_TRUNCATED],
          $sformatf("queued_age_stall: second record flags %04h, expected TRUNCATED and classified, not ABORTED or WINDOW_UE",
                    flags));
    check(ports_class(1) != 15, $sformatf("queued_age_stall: second record class %0d, expected a class", ports_class(1)));
    ports_counter(CNT_UE, value);
    check(value == 0, $sformatf("queued_age_stall: UE %0d, expected 0", value));
    ports_read_log();
    check(ports_log.size() == 0, $sformatf("queued_age_stall: %0d error log entries, expected none (age 57/2 %0d, guard 60 %0d)",
                                           ports_log.size(), ports_log_count(PORTS_UE_ID, PORTS_AGE_ADDRESS),
                                           ports_log_count(PORTS_GUARD_ID, -1)));
    finish(800000);
    expect_counter(CNT_RECORDS, "queued_age_stall: RECORDS", 2);
  endtask

  // 2: a readout ended at its start by the age test ends the event, and the next record is exact (interface
  // specification, Errors)

  // a candidate opened on channel 0 at t0 that qualifies on channel 8 when its window's first frame is age frames old
  function automatic void ports_late_window(longint unsigned t0, int age);
    ports_pulse(t0, 0, 6000.0);
    ports_pulse(t0 - 128 + age, 8, 6000.0);
  endfunction

  task automatic test_early_end_next_exact();
    longint unsigned t0;
    logic [31:0] value;
    logic [15:0] flags;
    ports_bring_up(256, 128, 0, 2, 65535);
    // the model does not end a readout on the age test, so each late record's WINDOW_UE is named by event number
    u0.observed_flags |= CRS_UE_FLAGS;

    // a window 4,100 frames old at its start, then an ordinary trigger
    t0 = u0.u_adc.frame + 20;
    ports_late_window(t0, 4100);
    ports_pulse(t0 - 128 + 4130, 0, 6000.0);
    ports_pulse(t0 - 128 + 4130, 4, 6000.0);
    u0.window_ue_expected[1] = 1;
    u0.ue_samples_by_event[1] = -1;
    u0.window_ue_expected[2] = 0;
    wait_records(2, 100000);
    u0.wait_frames(64);
    flags = ports_flags(0);
    check(flags[FLAG_WINDOW_UE] && flags[FLAG_UNCLASSIFIED] && !flags[FLAG_ABORTED] && ports_class(0) == 15,
          $sformatf("early_end_next_exact: late record flags %04h class %0d, expected WINDOW_UE and unclassified, not ABORTED",
                    flags, ports_class(0)));
    flags = ports_flags(1);
    check((flags & 16'h4007) == 0 && !flags[FLAG_UNCLASSIFIED],
          $sformatf("early_end_next_exact: next record flags %04h, expected no TRUNCATED, WINDOW_UE, ABORTED or UNCLASSIFIED",
                    flags));
    ports_counter(CNT_UE, value);
    check(value == 1, $sformatf("early_end_next_exact: UE %0d after one late window, expected 1", value));
    ports_read_log();
    check(ports_log.size() == 1 && ports_log_count(PORTS_UE_ID, PORTS_AGE_ADDRESS) == 1 && ports_log[0][30],
          $sformatf("early_end_next_exact: %0d log entries with %0d of 57/2 and %0d of 60, expected the one entry 57/2",
                    ports_log.size(), ports_log_count(PORTS_UE_ID, PORTS_AGE_ADDRESS),
                    ports_log_count(PORTS_GUARD_ID, -1)));

    // a late window alone
    t0 = u0.u_adc.frame + 20;
    ports_late_window(t0, 4100);
    u0.window_ue_expected[3] = 1;
    u0.ue_samples_by_event[3] = -1;
    wait_records(3, 100000);
    u0.wait_frames(600);
    flags = ports_flags(2);
    check(flags[FLAG_WINDOW_UE] && flags[FLAG_UNCLASSIFIED] && !flags[FLAG_ABORTED],
          $sformatf("early_end_next_exact: lone late record flags %04h, expected WINDOW_UE and unclassified, not ABORTED",
                    flags));
    ports_counter(CNT_UE, value);
    check(value == 2, $sformatf("early_end_next_exact: UE %0d after two late windows, expected 2", value));
    ports_read_log();
    check(ports_log.size() == 1 && ports_log_count(PORTS_UE_ID, PORTS_AGE_ADDRESS) == 1,
          $sformatf("early_end_next_exact: lone late window gave %0d log entries with %0d of 60, expected the one entry 57/2",
                    ports_log.size(), ports_log_count(PORTS_GUARD_ID, -1)));

    // a window 4,029 frames old when it qualifies must be read
    t0 = u0.u_adc.frame + 20;
    ports_late_window(t0, 4029);
    u0.window_ue_expected[4] = 0;
    wait_records(4, 100000);
    flags = ports_flags(3);
    check((flags & 16'h4007) == 0,
          $sformatf("early_end_next_exact: record of a window 4,029 frames old flags %04h, expected it read whole", flags));
    finish();
    ports_counter(CNT_UE, value);
    check(value == 2, $sformatf("early_end_next_exact: UE %0d at the end, expected 2", value));
    expect_counter(CNT_RECORDS, "early_end_next_exact: RECORDS", 4);
  endtask

  // 3: 3,500 one-word frames after a captured window (interface specification, ADC stream and Payload backpressure)

  task automatic test_one_word_frames();
    longint unsigned f;
    logic [31:0] value;
    logic [15:0] flags;
    bring_up(2048, 1024, 1, 4, 16);
    u0.set_coinc(2, 2);
    u0.set_filter(2, 4);
    u0.set_ms_min(32'h4000_0000);
    u0.set_thresholds(4);
    u0.set_watchdog(0);
    u0.commit_ok();
    u0.wait_frames(1100);
    u0.observed_flags |= CRS_UE_FLAGS;
    u0.ue_samples_by_event[1] = -1;
    f = u0.u_adc.frame + 20;
    ports_pulse(f, 0, 6000.0);
    ports_pulse(f, 1, 6000.0);

    // the window's last frame is f + 1,023
    while (u0.u_adc.frame < f + 1028) @(posedge clk);
    u0.u_adc.stuck_stop = 1;
    u0.u_adc.stuck_words = 3500;
    while (u0.u_adc.running) @(posedge clk);
    wait_records(1, 300000);
    u0.wait_cycles(2000);

    flags = ports_flags(0);
    ports_counter(CNT_UE, value);
    ports_read_log();
    if (flags[FLAG_WINDOW_UE]) begin
      check(flags[FLAG_UNCLASSIFIED] && ports_class(0) == 15,
            $sformatf("one_word_frames: record flags %04h class %0d, WINDOW_UE without being unclassified", flags,
                      ports_class(0)));
      check(value >= 1 && ports_log.size() >= 1,
            $sformatf("one_word_frames: WINDOW_UE record with UE %0d and %0d log entries, expected it counted and logged",
                      value, ports_log.size()));
    end else begin
      // the model compared the rebuilt window with the window as captured
      $display("ports: one_word_frames record unflagged (%04h), so its window must be exact", flags);
      check(value == 0, $sformatf("one_word_frames: unflagged record with UE %0d", value));
    end
    u0.u_adc.stuck_stop = 0;
    u0.u_adc.start();
    finish();
    expect_counter(CNT_RECORDS, "one_word_frames: RECORDS", 1);
  endtask

  // 4: FRAME_ERR of a window read after its end, with later frame errors (interface specification, Errors)

  task automatic test_frame_err_late_window();
    longint unsigned t0;
    logic [15:0] flags;
    ports_bring_up(256, 128, 0, 2, 65535);
    for (int i = 0; i < 2; i++) begin
      t0 = u0.u_adc.frame + 20;
      ports_pulse(t0, 3, 6000.0);
      u0.u_adc.inject(t0 + 50 + 7 * i, 9, u0.u_adc.LOSE, 0);
      u0.u_adc.inject(t0 + 200, 5, u0.u_adc.LOSE, 0);
      if (i == 1) u0.u_adc.inject(t0 + 230, 0, u0.u_adc.LOSE, 0);
      ports_pulse(t0 - 128 + 400, 12, 6000.0);
      wait_records(i + 1, 30000);
      u0.wait_frames(300);
      flags = ports_flags(i);
      check(flags[FLAG_FRAME_ERR],
            $sformatf("frame_err_late_window: record %0d flags %04h, expected FRAME_ERR for the lost word in its window",
                      i, flags));
    end
    finish();
    expect_counter(CNT_RECORDS, "frame_err_late_window: RECORDS", 2);
    expect_counter(CNT_FRAME_ERRORS, "frame_err_late_window: FRAME_ERRORS", 5);
  endtask

  // 5: two triggers in one frame, each with its threshold snapshot at its own qualifying word (interface
  // specification, Slots)

  task automatic test_snapshot_second_trigger();
    // channel C of the 300-LSB sample and the channel of the second qualifying word; the 3,000-LSB sample of C
    // comes 16 - qualifying channel + C cycles (2 to 6) after that word
    int channels[6] = '{0, 1, 2, 3, 4, 5};
    int qualifying[6] = '{14, 14, 14, 13, 15, 15};
    longint unsigned base;
    longint unsigned t0;
    u0.u_adc.noise = 2;
    bring_up(256, 255, 1, 4, 16);
    u0.set_holdoff(0);
    u0.set_coinc(2, 2);
    u0.set_thresholds(160);
    u0.commit_ok();
    u0.wait_frames(300);
    for (int i = 0; i < 6; i++) begin
      int c = channels[i];
      int first;
      int second;
      u0.set_ctrl(0, 1, 1);
      u0.flush();
      base = u0.u_adc.frame + 10;
      ports_pulse(base, c, 300.0);
      while (u0.u_adc.frame < base + 10) @(posedge clk);
      u0.set_ctrl(1, 1, 1);
      u0.flush();
      t0 = base + 100;
      ports_pulse(t0, 7, 3000.0);
      ports_pulse(t0, 8, 3000.0);
      ports_pulse(t0, 9, 3000.0);
      ports_pulse(t0, qualifying[i], 3000.0);
      ports_pulse(t0 + 1, c, 3000.0);
      wait_records(2 * i + 2, 30000);
      u0.wait_frames(200);
      first = ports_feature(2 * i, 16 + c);
      second = ports_feature(2 * i + 1, 16 + c);
      check(first == 155 && second == first,
            $sformatf("snapshot_second_trigger: channel %0d, second qualifying word at channel %0d: first arrival %0d and %0d, expected 155 in both (the 300-LSB sample)",
                      c, qualifying[i], first, second));
      first = ports_feature(2 * i, 40 + c);
      second = ports_feature(2 * i + 1, 40 + c);
      check(second == first, $sformatf("snapshot_second_trigger: channel %0d durations %0d and %0d, expected alike", c,
                                       first, second));
    end
    finish();
    expect_counter(CNT_RECORDS, "snapshot_second_trigger: RECORDS", 12);
  endtask

  // 6: an IRQ_STATUS clear or a COUNTERS_CLEAR accepted in the cycle of a cause (interface specification,
  // Simultaneous requests)

  int ports_write_latency = 0;
  int ports_b_latency = 0;
  logic [31:0] ports_enable = 0;

  // a write of IRQ_ENABLE with its own value gives the cycles from a call at a falling edge to its acceptance
  task automatic ports_measure_write();
    logic [1:0] response;
    longint unsigned start;
    @(negedge clk);
    start = u0.cycle;
    u0.u_axil.write_strobe(REG_IRQ_ENABLE, ports_enable, 4'hF, response);
    ports_write_latency = int'(ports_accept_cycle() - start);
  endtask

  // release held descriptor responses one at a time; returns once the released one is accepted
  task automatic ports_release_one();
    longint unsigned start;
    while (!u_mem.holding) @(negedge clk);
    @(negedge clk);
    start = u0.cycle;
    u_mem.hold = 0;
    forever begin
      @(negedge clk);
      if (m_axi_bvalid && m_axi_bready) begin
        u_mem.hold = 1;
        break;
      end
      if (u0.cycle > start + 1000) $fatal(1, "clear_same_cycle: stimulus: a released descriptor response was not accepted");
    end
    ports_b_latency = int'(u0.cycle - start);
  endtask

  // the held response released so that its acceptance and the write's fall in one cycle
  task automatic ports_release_with_write(logic [17:0] address, logic [31:0] data, output longint unsigned cause);
    logic [1:0] response;
    int hold_wait = ports_write_latency > ports_b_latency ? ports_write_latency - ports_b_latency : 0;
    int write_wait = ports_b_latency > ports_write_latency ? ports_b_latency - ports_write_latency : 0;
    while (!u_mem.holding) @(negedge clk);
    u0.wait_cycles(16);
    @(negedge clk);
    fork
      begin
        repeat (hold_wait) @(negedge clk);
        u_mem.hold = 0;
      end
      begin
        repeat (write_wait) @(negedge clk);
        u0.u_axil.write_strobe(address, data, 4'hF, response);
      end
    join
    cause = ports_b_cycle;
    check(ports_b_cycle == ports_accept_cycle(),
          $sformatf("clear_same_cycle: stimulus missed: descriptor response at cycle %0d, write of %05h accepted at %0d",
                    ports_b_cycle, address, ports_accept_cycle()));
  endtask

  // after a COUNTERS_CLEAR the testbench counts records, triggers and descriptor errors from the clear on
  function automatic void ports_counters_cleared(int errors_after);
    u0.triggers_at_clear = crs_model_expected_count(u0.model);
    u0.records_at_reset = u0.records_checked;
    u0.have_last = 0;
    u0.payload_errors_seen = 0;
    u0.desc_errors_seen = errors_after;
    u0.desc_errors_at_last = 0;
  endfunction

  // one record whose last descriptor response is held, then released together with a write; error makes the
  // descriptor's second half answer SLVERR
  task automatic ports_record_with_write(logic [17:0] address, logic [31:0] data, bit error,
                                         output longint unsigned cause);
    longint unsigned slot_address = longint'(DESC_RING) + 256 * longint'(u0.desc_prod_seen % 16);
    u0.consumer_hold = 1;
    if (error) u_mem.inject_address(slot_address + 128, slot_address + 255, RESP_SLVERR, 1);
    u_mem.hold_mask = 32'hFFFF_F000;
    u_mem.hold_match = DESC_RING;
    u_mem.hold = 1;
    impact_in(100, 3000.0, 3, 1);
    ports_release_one();
    ports_release_with_write(address, data, cause);
    u_mem.hold = 0;
  endtask

  task automatic test_clear_same_cycle();
    logic [31:0] value;
    logic [31:0] status;
    longint unsigned cause;
    longint unsigned last_valid;
    int watchdog_latency;
    bring_up(256, 128);
    u0.set_holdoff(256);
    u0.commit_ok();
    u_mem.aw_stall_percent = 0;
    u_mem.w_stall_percent = 0;
    u_mem.b_latency_min = 1;
    u_mem.b_latency_max = 1;
    u0.u_axil.delay_percent = 0;
    ports_enable = (32'h1 << IRQ_RECORD) | (32'h1 << IRQ_DESC_ERR) | (32'h1 << IRQ_WATCHDOG);
    u0.set_irq_enable(ports_enable);
    u0.clear_irq(32'h3FFF);
    u0.flush();
    u0.wait_frames(200);

    // RECORD and an IRQ_STATUS clear of it
    ports_measure_write();
    ports_record_with_write(REG_IRQ_STATUS, 32'h1 << IRQ_RECORD, 0, cause);
    u0.wait_cycles(4);
    u0.read_ok(REG_IRQ_STATUS, status);
    check(status[IRQ_RECORD] && u0.irq,
          $sformatf("clear_same_cycle: RECORD at cycle %0d and its IRQ_STATUS clear accepted then: IRQ_STATUS %08h irq %0b, expected RECORD set",
                    cause, status, u0.irq));
    u0.consumer_hold = 0;
    wait_records(1, 100000);
    u0.clear_irq(32'h3FFF);
    u0.flush();
    u0.wait_frames(300);

    // RECORD and COUNTERS_CLEAR
    ports_measure_write();
    ports_record_with_write(REG_CMD, 32'h4, 0, cause);
    ports_counters_cleared(0);
    u0.wait_cycles(4);
    u0.read_ok(CNT_RECORDS, value);
    check(value == 1, $sformatf("clear_same_cycle: RECORD at cycle %0d and COUNTERS_CLEAR accepted then: RECORDS %0d, expected 1",
                                cause, value));
    u0.consumer_hold = 0;
    wait_records(1, 100000);
    u0.clear_irq(32'h3FFF);
    u0.flush();
    u0.wait_frames(300);

    // DESC_ERR and an IRQ_STATUS clear of it
    ports_measure_write();
    ports_record_with_write(REG_IRQ_STATUS, 32'h1 << IRQ_DESC_ERR, 1, cause);
    u0.wait_cycles(4);
    u0.read_ok(REG_IRQ_STATUS, status);
    check(status[IRQ_DESC_ERR] && u0.irq,
          $sformatf("clear_same_cycle: DESC_ERR at cycle %0d and its IRQ_STATUS clear accepted then: IRQ_STATUS %08h irq %0b, expected DESC_ERR set",
                    cause, status, u0.irq));
    u0.consumer_hold = 0;
    u0.clear_irq(32'h3FFF);
    u0.flush();
    u0.wait_frames(300);

    // DROP_DESC_ERR and COUNTERS_CLEAR
    ports_measure_write();
    ports_record_with_write(REG_CMD, 32'h4, 1, cause);
    ports_counters_cleared(1);
    u0.wait_cycles(4);
    u0.read_ok(CNT_DROP_DESC_ERR, value);
    check(value == 1, $sformatf("clear_same_cycle: DESC_ERR at cycle %0d and COUNTERS_CLEAR accepted then: DROP_DESC_ERR %0d, expected 1",
                                cause, value));
    u0.read_ok(CNT_DROPS, value);
    check(value == 1, $sformatf("clear_same_cycle: DESC_ERR at cycle %0d and COUNTERS_CLEAR accepted then: DROPS %0d, expected 1",
                                cause, value));
    u0.consumer_hold = 0;
    u0.clear_irq(32'h3FFF);
    u0.flush();
    u0.wait_frames(300);

    // the watchdog: its latency from the last ADC word is taken from a first firing
    u0.set_watchdog(1000);
    u0.commit_ok();
    u0.wait_frames(300);
    u0.clear_irq(32'h3FFF);
    u0.flush();
    u0.wait_cycles(8);
    ports_irq_rise = 0;
    u0.u_adc.stop();
    u0.wait_cycles(4);
    last_valid = ports_adc_cycle;
    while (ports_irq_rise == 0) begin
      @(posedge clk);
      if (u0.cycle > last_valid + 4000) $fatal(1, "clear_same_cycle: the watchdog did not fire");
    end
    watchdog_latency = int'(ports_irq_rise - 1 - last_valid);
    $display("ports: watchdog cause %0d cycles after the last ADC word", watchdog_latency);

    for (int step = 0; step < 2; step++) begin
      logic [17:0] address = step == 0 ? REG_IRQ_STATUS : REG_CMD;
      logic [31:0] data = step == 0 ? 32'h1 << IRQ_WATCHDOG : 32'h4;
      logic [1:0] response;
      u0.u_adc.start();
      u0.wait_frames(300);
      u0.clear_irq(32'h3FFF);
      u0.flush();
      ports_measure_write();
      ports_irq_rise = 0;
      u0.u_adc.stop();
      u0.wait_cycles(4);
      cause = ports_adc_cycle + watchdog_latency;
      while (u0.cycle + ports_write_latency < cause) @(negedge clk);
      u0.u_axil.write_strobe(address, data, 4'hF, response);
      check(ports_accept_cycle() == cause && ports_irq_rise == cause + 1,
            $sformatf("clear_same_cycle: stimulus missed: write accepted at cycle %0d, watchdog cause at %0d",
                      ports_accept_cycle(), ports_irq_rise - 1));
      u0.wait_cycles(4);
      if (step == 0) begin
        u0.read_ok(REG_IRQ_STATUS, status);
        check(status[IRQ_WATCHDOG] && u0.irq,
              $sformatf("clear_same_cycle: WATCHDOG at cycle %0d and its IRQ_STATUS clear accepted then: IRQ_STATUS %08h irq %0b, expected WATCHDOG set",
                        cause, status, u0.irq));
      end else begin
        ports_counters_cleared(0);
        u0.read_ok(CNT_WATCHDOG, value);
        check(value == 1, $sformatf("clear_same_cycle: WATCHDOG at cycle %0d and COUNTERS_CLEAR accepted then: WATCHDOG %0d, expected 1",
                                    cause, value));
      end
    end
    // a clear in the cause's cycle leaves RECORDS or DROPS counting an event that TRIGGERS no longer does, so the
    // counter invariant is not checked at the end
    u0.u_adc.start();
    u0.wait_frames(300);
    u0.drain(200000);
  endtask

  // 7: new GAIN after a boundary made at the hit stage, by a retrigger that qualifies late in its frame
  // (interface specification, Events)

  task automatic test_gain_hit_boundary();
    int qualifying[3] = '{8, 11, 14};
    int gains[3] = '{1280, 1024, 1280};
    longint unsigned t0;
    longint unsigned n;
    int index;
    int seen;
    int expected;
    ports_bring_up(256, 128, 300, 2, 1000);
    for (int i = 0; i < 3; i++) begin
      t0 = u0.u_adc.frame + 20;
      ports_pulse(t0, 2, 6000.0);
      ports_pulse(t0, 3, 6000.0);
      ports_pulse(t0 + 200, 0, 6000.0);
      while (u0.u_adc.frame < t0 + 205) @(posedge clk);
      for (int c = 0; c < 16; c++) u0.set_gain(c, gains[i]);
      u0.queue_write(REG_COMMIT, 1);
      u0.flush();
      u0.read_check(REG_COMMIT, "COMMIT under an open retrigger candidate");
      n = u0.u_adc.frame + 10;
      check(n < t0 + 290, "gain_hit_boundary: stimulus: the writes took the candidate past the hold-off");
      ports_pulse(n, qualifying[i], 6000.0);
      ports_pulse(n + 1, 0, 1600.0);
      ports_pulse(n + 128, 2, 6000.0);
      ports_pulse(n + 128, 3, 6000.0);
      ports_pulse(n + 129, 2, 6000.0);
      ports_pulse(n + 129, 3, 6000.0);
      wait_records(2 * i + 2, 30000);
      u0.wait_frames(300);
      index = crs_model_expected_count(u0.model) - 1;
      seen = ports_feature(2 * i + 1, 0);
      expected = ports_model_feature(index, 0);
      check(seen == expected && expected > 1500,
            $sformatf("gain_hit_boundary: qualifying word at channel %0d, GAIN %0d: peak of channel 0 %0d, expected %0d (frame n + 1 at the new gain)",
                      qualifying[i], gains[i], seen, expected));
    end
    finish();
    expect_counter(CNT_RECORDS, "gain_hit_boundary: RECORDS", 6);
  endtask

  `define CRS_PORT_TESTS \
    `CRS_TEST(queued_age_stall) \
    `CRS_TEST(early_end_next_exact) \
    `CRS_TEST(one_word_frames) \
    `CRS_TEST(frame_err_late_window) \
    `CRS_TEST(snapshot_second_trigger) \
    `CRS_TEST(clear_same_cycle) \
    `CRS_TEST(gain_hit_boundary)

  `define CRS_PORT_NAMES {"queued_age_stall early_end_next_exact one_word_frames frame_err_late_window ", \
                          "snapshot_second_trigger clear_same_cycle gain_hit_boundary"}
