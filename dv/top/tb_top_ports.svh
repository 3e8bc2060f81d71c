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
  int ports_adc_tag = 0;
  longint unsigned ports_adc_resume = 0;
  bit ports_adc_last = 0;
  longint unsigned ports_irq_rise = 0;
  bit ports_irq_last = 0;

  always @(posedge clk) begin
    if (m_axi_bvalid && m_axi_bready) begin
      ports_b_cycle = u0.cycle;
      ports_b_count++;
    end
    if (u0.s_axil_awvalid && u0.s_axil_awready) ports_aw_cycle = u0.cycle;
    if (u0.s_axil_wvalid && u0.s_axil_wready) ports_w_cycle = u0.cycle;
    if (u0.s_adc_valid) begin
      ports_adc_cycle = u0.cycle;
      ports_adc_tag = int'(u0.s_adc_channel);
      if (!ports_adc_last) ports_adc_resume = u0.cycle;
    end
    ports_adc_last = u0.s_adc_valid;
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

    // a window 4,100 frames old at its start, then an ordinary trigger
    t0 = u0.u_adc.frame + 20;
    ports_late_window(t0, 4100);
    ports_pulse(t0 - 128 + 4130, 0, 6000.0);
    ports_pulse(t0 - 128 + 4130, 4, 6000.0);
    u0.window_ue_expected[1] = 1;
    u0.window_ue_expected[2] = 0;
    wait_records(2, 100000);
    u0.wait_frames(64);
    flags = ports_flags(0);
    check(flags[FLAG_WINDOW_UE] && flags[FLAG_TRUNCATED] && flags[FLAG_UNCLASSIFIED] && !flags[FLAG_ABORTED] &&
          ports_class(0) == 15,
          $sformatf("early_end_next_exact: late record flags %04h class %0d, expected WINDOW_UE, TRUNCATED and unclassified, not ABORTED",
                    flags, ports_class(0)));
    check(crs_model_readout_age(u0.model, 0) == CRS_AGE_START,
          $sformatf("early_end_next_exact: stimulus: the model's age outcomes %0d, expected an end at the start only",
                    crs_model_readout_age(u0.model, 0)));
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
    wait_records(3, 100000);
    u0.wait_frames(600);
    flags = ports_flags(2);
    check(flags[FLAG_WINDOW_UE] && flags[FLAG_TRUNCATED] && flags[FLAG_UNCLASSIFIED] && !flags[FLAG_ABORTED],
          $sformatf("early_end_next_exact: lone late record flags %04h, expected WINDOW_UE, TRUNCATED and unclassified, not ABORTED",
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
    check(crs_model_readout_age(u0.model, 3) == CRS_AGE_READ,
          $sformatf("early_end_next_exact: stimulus: the model's age outcomes %0d for the window 4,029 frames old, expected it read whole",
                    crs_model_readout_age(u0.model, 3)));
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

    // the readout keeps one frame per 16 cycles while the ring takes one frame a cycle, so the model ends it
    flags = ports_flags(0);
    ports_counter(CNT_UE, value);
    ports_read_log();
    check(crs_model_readout_age(u0.model, 0) == CRS_AGE_RUNNING,
          $sformatf("one_word_frames: stimulus: the model's age outcomes %0d, expected an end while the readout runs",
                    crs_model_readout_age(u0.model, 0)));
    check(flags[FLAG_WINDOW_UE] && flags[FLAG_UNCLASSIFIED] && !flags[FLAG_TRUNCATED] && !flags[FLAG_ABORTED] &&
          ports_class(0) == 15,
          $sformatf("one_word_frames: record flags %04h class %0d, expected WINDOW_UE and unclassified, not TRUNCATED or ABORTED",
                    flags, ports_class(0)));
    check(value == 1 && ports_log.size() == 1 && ports_log_count(PORTS_UE_ID, PORTS_AGE_ADDRESS) == 1,
          $sformatf("one_word_frames: UE %0d and %0d log entries (%0d of 57/2), expected one of each", value,
                    ports_log.size(), ports_log_count(PORTS_UE_ID, PORTS_AGE_ADDRESS)));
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

  // 7, variant: a GAIN write accepted 22 or 23 cycles after a retrigger that qualifies at channel 8, so
  // 14 or 15 cycles after the first word of frame n + 1 (interface specification, Events)

  task automatic test_gain_shadow_write();
    int offsets[2] = '{22, 23};
    int gains[2] = '{1280, 1024};
    longint unsigned t0;
    longint unsigned n;
    longint unsigned target;
    logic [1:0] response;
    int index;
    int seen;
    int expected;
    ports_bring_up(256, 128, 300, 2, 1000);
    ports_measure_write();
    for (int i = 0; i < 2; i++) begin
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
      check(n < t0 + 290, "gain_shadow_write: stimulus: the writes took the candidate past the hold-off");
      ports_pulse(n, 8, 6000.0);
      ports_pulse(n + 1, 0, 1600.0);
      ports_pulse(n + 128, 2, 6000.0);
      ports_pulse(n + 128, 3, 6000.0);
      ports_pulse(n + 129, 2, 6000.0);
      ports_pulse(n + 129, 3, 6000.0);

      // the qualifying word, then the write of GAIN_0 with the value it holds
      do @(posedge clk); while (!(u0.s_adc_valid && u0.s_adc_channel == 4'd8 && $signed(u0.s_adc_data) > 14'sd4000));
      @(negedge clk);
      target = ports_adc_cycle + longint'(offsets[i]);
      while (u0.cycle + ports_write_latency < target) @(negedge clk);
      u0.u_axil.write_strobe(REG_GAIN, u0.gain_words[0], 4'hF, response);
      check(ports_accept_cycle() == target,
            $sformatf("gain_shadow_write: stimulus missed: GAIN_0 write accepted at cycle %0d, expected %0d",
                      ports_accept_cycle(), target));

      wait_records(2 * i + 2, 30000);
      u0.wait_frames(300);
      index = crs_model_expected_count(u0.model) - 1;
      seen = ports_feature(2 * i + 1, 0);
      expected = ports_model_feature(index, 0);
      // frame n + 1 is at the applied gain, which gives a peak near 2,000 at 1.25 and near 1,600 at 1.0
      $display("gain_shadow_write: GAIN write %0d cycles after the qualifying word: peak of channel 0 %0d, model %0d",
               offsets[i], seen, expected);
      check(seen == expected && (gains[i] == 1280 ? expected > 1800 : expected < 1800),
            $sformatf("gain_shadow_write: GAIN write %0d cycles after the qualifying word, GAIN %0d: peak of channel 0 %0d, expected %0d",
                      offsets[i], gains[i], seen, expected));
    end
    finish();
    expect_counter(CNT_RECORDS, "gain_shadow_write: RECORDS", 4);
  endtask

  // 1, variants: the stage that holds the next readout's start waits for a stalled write-address channel. The
  // second trigger comes before or after the first readout ends, the stall starts in the first readout, in its
  // drain or after the drain, and one-word bursts can age the queued window during the stall (interface
  // specification, Payload backpressure)

  // records flagged by an age test are counted in UE and logged as 57/2, and nothing is ended by the guard
  task automatic ports_age_accounting(string name, int records);
    logic [31:0] value;
    logic [15:0] flags;
    int flagged = 0;
    for (int i = 0; i < records; i++) begin
      flags = ports_flags(i);
      check(!flags[FLAG_ABORTED], $sformatf("%s: record %0d flags %04h, expected no ABORTED", name, i, flags));
      if (flags[FLAG_WINDOW_UE]) flagged++;
    end
    ports_counter(CNT_UE, value);
    ports_read_log();
    check(value == flagged && ports_log.size() == flagged &&
          ports_log_count(PORTS_UE_ID, PORTS_AGE_ADDRESS) == flagged && ports_log_count(PORTS_GUARD_ID, -1) == 0,
          $sformatf("%s: %0d WINDOW_UE records, UE %0d, %0d log entries with %0d of 57/2 and %0d of 60, expected one UE and one 57/2 entry per flagged record",
                    name, flagged, value, ports_log.size(), ports_log_count(PORTS_UE_ID, PORTS_AGE_ADDRESS),
                    ports_log_count(PORTS_GUARD_ID, -1)));
  endtask

  // two triggers on a sine over every channel, the second `second` frames after the first, with the write-address
  // channel held from frame `stall_from` after the first for `stall_cycles`; `bursts` one-word bursts of
  // `burst_words` words start every 500 frames from frame `burst_from`
  task automatic ports_queued_case(string name, int second, int stall_from, int stall_cycles, int bursts = 0,
                                   int burst_from = 0, int burst_words = 0);
    longint unsigned f;
    longint unsigned stall_end;
    ports_bring_up(2048, 1024, 5, 2, 2, 64);
    u0.set_watchdog(0);
    u0.commit_ok();
    u0.wait_frames(1100);
    u0.latency_limit = 200000;
    ports_sine(1500.0, 32.0);
    u0.wait_frames(64);
    f = u0.u_adc.frame + 20;
    ports_pulse(f, 0, 6000.0);
    ports_pulse(f, 1, 6000.0);
    ports_pulse(f + second, 4, 6000.0);
    ports_pulse(f + second, 5, 6000.0);
    while (u0.u_adc.frame < f + stall_from) @(posedge clk);
    u_mem.aw_stall_percent = 100;
    stall_end = u0.cycle + stall_cycles;
    for (int b = 0; b < bursts; b++) begin
      while (u0.u_adc.frame < f + burst_from + 500 * b) @(posedge clk);
      u0.u_adc.stuck_words = burst_words;
      while (u0.u_adc.stuck_words != 0) @(posedge clk);
    end
    while (u0.cycle < stall_end) @(posedge clk);
    u0.note_progress();
    u_mem.aw_stall_percent = 0;
    u_mem.w_stall_percent = 0;
    u_mem.b_latency_min = 1;
    u_mem.b_latency_max = 1;
    wait_records(2, 400000);
    u0.wait_frames(64);
  endtask

  // the second trigger comes after the first readout has ended, while its drain waits for the bus
  task automatic test_queued_age_drain();
    logic [15:0] flags;
    ports_queued_case("queued_age_drain", 1040, 1026, 70000);
    flags = ports_flags(1);
    check(!flags[FLAG_WINDOW_UE] && !flags[FLAG_UNCLASSIFIED] && ports_class(1) != 15,
          $sformatf("queued_age_drain: second record flags %04h class %0d, expected it read and classified",
                    flags, ports_class(1)));
    ports_age_accounting("queued_age_drain", 2);
    finish(800000);
    expect_counter(CNT_RECORDS, "queued_age_drain: RECORDS", 2);
  endtask

  // the stall starts 66 frames after the first window has closed, near the end of its drain, and the second
  // trigger comes 30 frames later
  task automatic test_queued_age_coder();
    logic [15:0] flags;
    ports_queued_case("queued_age_coder", 1120, 1090, 70000);
    flags = ports_flags(1);
    check(!flags[FLAG_WINDOW_UE] && !flags[FLAG_UNCLASSIFIED] && ports_class(1) != 15,
          $sformatf("queued_age_coder: second record flags %04h class %0d, expected it read and classified",
                    flags, ports_class(1)));
    ports_age_accounting("queued_age_coder", 2);
    finish(800000);
    expect_counter(CNT_RECORDS, "queued_age_coder: RECORDS", 2);
  endtask

  // the first case's timing with three bursts of 1,000 one-word frames in the stall; each record is then
  // read whole and exact or flagged, as the model allows
  task automatic test_queued_age_bursts();
    ports_queued_case("queued_age_bursts", 10, 13, 70000, 3, 1200, 1000);
    for (int i = 0; i < 2; i++)
      $display("ports: queued_age_bursts record %0d flags %04h, model age outcomes %0d", i, ports_flags(i),
               crs_model_readout_age(u0.model, i));
    ports_age_accounting("queued_age_bursts", 2);
    u0.u_adc.start();
    finish(800000);
    expect_counter(CNT_RECORDS, "queued_age_bursts: RECORDS", 2);
  endtask

  // 2, variants: a lone late window ended by the age test at its start, as the first event after the apply,
  // for windows that closed up to 4,145 frames before their trigger, each followed by a window 4,029 frames
  // old that must be read exactly (interface specification, Errors)

  // a candidate opened on channel 0 at t0 that qualifies on channel 8 when its window's first frame is age
  // frames old
  function automatic void ports_late_window_p(longint unsigned t0, int p, int age);
    ports_pulse(t0, 0, 6000.0);
    ports_pulse(t0 - p + age, 8, 6000.0);
  endfunction

  task automatic test_late_window_alone();
    int windows[4] = '{256, 256, 256, 2048};
    int pretriggers[4] = '{128, 128, 128, 1024};
    int ages[4] = '{4033, 4200, 4400, 4100};
    longint unsigned t0;
    logic [31:0] value;
    logic [15:0] flags;
    int index;
    for (int i = 0; i < 4; i++) begin
      int p = pretriggers[i];
      ports_bring_up(windows[i], p, 0, 2, 65535);
      u0.wait_frames(p);
      t0 = u0.u_adc.frame + 20;
      ports_late_window_p(t0, p, ages[i]);
      u0.window_ue_expected[1] = 1;
      wait_records(1, 200000);
      u0.wait_frames(64);
      flags = ports_flags(0);
      index = crs_model_expected_count(u0.model) - 1;
      check(crs_model_readout_age(u0.model, index) == CRS_AGE_START,
            $sformatf("late_window_alone: stimulus: W %0d age %0d: the model's age outcomes %0d, expected an end at the start",
                      windows[i], ages[i], crs_model_readout_age(u0.model, index)));
      check(flags[FLAG_WINDOW_UE] && flags[FLAG_TRUNCATED] && flags[FLAG_UNCLASSIFIED] && !flags[FLAG_ABORTED] &&
            ports_class(0) == 15,
            $sformatf("late_window_alone: W %0d, first frame %0d frames old: flags %04h class %0d, expected WINDOW_UE, TRUNCATED and class 15, not ABORTED",
                      windows[i], ages[i], flags, ports_class(0)));
      ports_counter(CNT_UE, value);
      ports_read_log();
      check(value == 1 && ports_log.size() == 1 && ports_log_count(PORTS_UE_ID, PORTS_AGE_ADDRESS) == 1,
            $sformatf("late_window_alone: W %0d age %0d: UE %0d, %0d log entries with %0d of 57/2 and %0d of 60, expected the one entry 57/2",
                      windows[i], ages[i], value, ports_log.size(), ports_log_count(PORTS_UE_ID, PORTS_AGE_ADDRESS),
                      ports_log_count(PORTS_GUARD_ID, -1)));

      t0 = u0.u_adc.frame + 20;
      ports_late_window_p(t0, p, 4029);
      u0.window_ue_expected[2] = 0;
      wait_records(2, 200000);
      u0.wait_frames(64);
      flags = ports_flags(1);
      check((flags & 16'h4007) == 0 && !flags[FLAG_UNCLASSIFIED],
            $sformatf("late_window_alone: W %0d: record of a window 4,029 frames old after the late one: flags %04h, expected it read whole and classified",
                      windows[i], flags));
      ports_counter(CNT_UE, value);
      check(value == 1, $sformatf("late_window_alone: W %0d: UE %0d after the window 4,029 frames old, expected 1",
                                  windows[i], value));
      index = crs_model_expected_count(u0.model) - 1;
      check(crs_model_readout_age(u0.model, index) == CRS_AGE_READ,
            $sformatf("late_window_alone: stimulus: W %0d: the model's age outcomes %0d for the window 4,029 frames old, expected it read whole",
                      windows[i], crs_model_readout_age(u0.model, index)));
      finish();
      check_counter_rules();
    end
    expect_counter(CNT_RECORDS, "late_window_alone: RECORDS", 2);
  endtask

  // 3, variants: one-word frames that start inside the window, after the trigger, while the window is still
  // being read (interface specification, ADC stream and Payload backpressure)

  task automatic test_one_word_inside();
    int starts[3] = '{600, 2, 600};
    int words[3] = '{3500, 3500, 2000};
    int outcomes[3] = '{CRS_AGE_RUNNING, CRS_AGE_RUNNING, CRS_AGE_READ};
    longint unsigned f;
    logic [31:0] value;
    logic [15:0] flags;
    int index;
    for (int i = 0; i < 3; i++) begin
      bring_up(2048, 1024, 1, 4, 16);
      u0.set_coinc(2, 2);
      u0.set_filter(2, 4);
      u0.set_ms_min(32'h4000_0000);
      u0.set_thresholds(4);
      u0.set_watchdog(0);
      u0.commit_ok();
      u0.wait_frames(1100);
      f = u0.u_adc.frame + 20;
      ports_pulse(f, 0, 6000.0);
      ports_pulse(f, 1, 6000.0);
      while (u0.u_adc.frame < f + starts[i]) @(posedge clk);
      u0.u_adc.stuck_stop = 1;
      u0.u_adc.stuck_words = words[i];
      while (u0.u_adc.running) @(posedge clk);
      wait_records(1, 300000);
      u0.wait_cycles(2000);

      flags = ports_flags(0);
      ports_counter(CNT_UE, value);
      ports_read_log();
      index = crs_model_expected_count(u0.model) - 1;
      check(crs_model_readout_age(u0.model, index) == outcomes[i],
            $sformatf("one_word_inside: stimulus: %0d one-word frames from window frame %0d: the model's age outcomes %0d, expected %0d",
                      words[i], 1024 + starts[i], crs_model_readout_age(u0.model, index), outcomes[i]));
      check(flags[FLAG_FRAME_ERR] && !flags[FLAG_ABORTED] && !flags[FLAG_TRUNCATED],
            $sformatf("one_word_inside: %0d one-word frames from window frame %0d: flags %04h, expected FRAME_ERR, not ABORTED or TRUNCATED",
                      words[i], 1024 + starts[i], flags));
      if (outcomes[i] == CRS_AGE_RUNNING)
        check(flags[FLAG_WINDOW_UE] && ports_class(0) == 15 && value == 1 && ports_log.size() == 1 &&
              ports_log_count(PORTS_UE_ID, PORTS_AGE_ADDRESS) == 1,
              $sformatf("one_word_inside: %0d one-word frames from window frame %0d: flags %04h class %0d, UE %0d, %0d log entries (%0d of 57/2), expected WINDOW_UE, class 15 and one UE and 57/2 entry",
                        words[i], 1024 + starts[i], flags, ports_class(0), value, ports_log.size(),
                        ports_log_count(PORTS_UE_ID, PORTS_AGE_ADDRESS)));
      else
        check(!flags[FLAG_WINDOW_UE] && value == 0 && ports_log.size() == 0,
              $sformatf("one_word_inside: %0d one-word frames from window frame %0d: flags %04h, UE %0d, %0d log entries, expected the window read whole",
                        words[i], 1024 + starts[i], flags, value, ports_log.size()));
      u0.u_adc.stuck_stop = 0;
      u0.u_adc.start();
      finish();
      check_counter_rules();
    end
    expect_counter(CNT_RECORDS, "one_word_inside: RECORDS", 1);
  endtask

  // 4, variants: the missing word at the first and last frames of a window read after its end, and just outside
  // them, with a later frame error before the readout (interface specification, Errors)

  task automatic test_frame_err_window_edges();
    // frame offset from the window start, the channel whose word is lost, and whether the frame is in the window
    int offsets[6] = '{0, 0, 255, 255, -1, 256};
    int channels[6] = '{0, 15, 0, 15, 15, 0};
    bit in_window[6] = '{1, 1, 1, 1, 0, 0};
    longint unsigned t0;
    logic [15:0] flags;
    ports_bring_up(256, 128, 0, 2, 65535);
    for (int i = 0; i < 6; i++) begin
      t0 = u0.u_adc.frame + 150;
      ports_pulse(t0, 3, 6000.0);
      u0.u_adc.inject(longint'(t0) - 128 + offsets[i], channels[i], u0.u_adc.LOSE, 0);
      u0.u_adc.inject(t0 + 200, 5, u0.u_adc.LOSE, 0);
      ports_pulse(t0 - 128 + 400, 12, 6000.0);
      wait_records(i + 1, 30000);
      u0.wait_frames(300);
      flags = ports_flags(i);
      check(flags[FLAG_FRAME_ERR] == in_window[i],
            $sformatf("frame_err_window_edges: channel %0d lost at window frame %0d: flags %04h, expected FRAME_ERR %0b",
                      channels[i], offsets[i], flags, in_window[i]));
    end
    finish();
    expect_counter(CNT_RECORDS, "frame_err_window_edges: RECORDS", 6);
    expect_counter(CNT_FRAME_ERRORS, "frame_err_window_edges: FRAME_ERRORS", 12);
  endtask

  // 6, variants: the IRQ_STATUS clear or COUNTERS_CLEAR accepted one cycle before the cause, which sets the bit
  // or counts again after the clear, and COUNTERS_CLEAR in the cycle of a trigger and the one before
  // (interface specification, Simultaneous requests)

  // the held response released one cycle after the write is accepted
  task automatic ports_release_after_write(logic [17:0] address, logic [31:0] data, output longint unsigned cause);
    logic [1:0] response;
    int lead = ports_write_latency + 1;
    int hold_wait = lead > ports_b_latency ? lead - ports_b_latency : 0;
    int write_wait = ports_b_latency > lead ? ports_b_latency - lead : 0;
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
    while (ports_b_cycle <= ports_accept_cycle() && u0.cycle < ports_accept_cycle() + 100) @(posedge clk);
    cause = ports_b_cycle;
    check(ports_b_cycle == ports_accept_cycle() + 1,
          $sformatf("clear_before_cause: stimulus missed: descriptor response at cycle %0d, write of %05h accepted at %0d",
                    ports_b_cycle, address, ports_accept_cycle()));
  endtask

  task automatic ports_record_before_write(logic [17:0] address, logic [31:0] data, bit error,
                                           output longint unsigned cause);
    longint unsigned slot_address = longint'(DESC_RING) + 256 * longint'(u0.desc_prod_seen % 16);
    u0.consumer_hold = 1;
    if (error) u_mem.inject_address(slot_address + 128, slot_address + 255, RESP_SLVERR, 1);
    u_mem.hold_mask = 32'hFFFF_F000;
    u_mem.hold_match = DESC_RING;
    u_mem.hold = 1;
    impact_in(100, 3000.0, 3, 1);
    ports_release_one();
    ports_release_after_write(address, data, cause);
    u_mem.hold = 0;
  endtask

  task automatic test_clear_before_cause();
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

    ports_measure_write();
    ports_record_before_write(REG_IRQ_STATUS, 32'h1 << IRQ_RECORD, 0, cause);
    u0.wait_cycles(4);
    u0.read_ok(REG_IRQ_STATUS, status);
    check(status[IRQ_RECORD] && u0.irq,
          $sformatf("clear_before_cause: RECORD at cycle %0d, its IRQ_STATUS clear accepted the cycle before: IRQ_STATUS %08h irq %0b, expected RECORD set",
                    cause, status, u0.irq));
    u0.consumer_hold = 0;
    wait_records(1, 100000);
    u0.clear_irq(32'h3FFF);
    u0.flush();
    u0.wait_frames(300);

    ports_measure_write();
    ports_record_before_write(REG_CMD, 32'h4, 0, cause);
    ports_counters_cleared(0);
    u0.wait_cycles(4);
    u0.read_ok(CNT_RECORDS, value);
    check(value == 1, $sformatf("clear_before_cause: RECORD at cycle %0d, COUNTERS_CLEAR accepted the cycle before: RECORDS %0d, expected 1",
                                cause, value));
    u0.consumer_hold = 0;
    wait_records(1, 100000);
    u0.clear_irq(32'h3FFF);
    u0.flush();
    u0.wait_frames(300);

    ports_measure_write();
    ports_record_before_write(REG_IRQ_STATUS, 32'h1 << IRQ_DESC_ERR, 1, cause);
    u0.wait_cycles(4);
    u0.read_ok(REG_IRQ_STATUS, status);
    check(status[IRQ_DESC_ERR] && u0.irq,
          $sformatf("clear_before_cause: DESC_ERR at cycle %0d, its IRQ_STATUS clear accepted the cycle before: IRQ_STATUS %08h irq %0b, expected DESC_ERR set",
                    cause, status, u0.irq));
    u0.consumer_hold = 0;
    u0.clear_irq(32'h3FFF);
    u0.flush();
    u0.wait_frames(300);

    ports_measure_write();
    ports_record_before_write(REG_CMD, 32'h4, 1, cause);
    ports_counters_cleared(1);
    u0.wait_cycles(4);
    u0.read_ok(CNT_DROP_DESC_ERR, value);
    check(value == 1, $sformatf("clear_before_cause: DESC_ERR at cycle %0d, COUNTERS_CLEAR accepted the cycle before: DROP_DESC_ERR %0d, expected 1",
                                cause, value));
    u0.read_ok(CNT_DROPS, value);
    check(value == 1, $sformatf("clear_before_cause: DESC_ERR at cycle %0d, COUNTERS_CLEAR accepted the cycle before: DROPS %0d, expected 1",
                                cause, value));
    u0.consumer_hold = 0;
    u0.clear_irq(32'h3FFF);
    u0.flush();
    u0.wait_frames(300);

    // the watchdog's latency from the last ADC word, taken from a first firing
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
      if (u0.cycle > last_valid + 4000) $fatal(1, "clear_before_cause: the watchdog did not fire");
    end
    watchdog_latency = int'(ports_irq_rise - 1 - last_valid);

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
      while (u0.cycle + ports_write_latency < cause - 1) @(negedge clk);
      u0.u_axil.write_strobe(address, data, 4'hF, response);
      u0.wait_cycles(4);
      check(ports_accept_cycle() == cause - 1 && ports_irq_rise == cause + 1,
            $sformatf("clear_before_cause: stimulus missed: write accepted at cycle %0d, watchdog cause at %0d",
                      ports_accept_cycle(), ports_irq_rise - 1));
      if (step == 0) begin
        u0.read_ok(REG_IRQ_STATUS, status);
        check(status[IRQ_WATCHDOG] && u0.irq,
              $sformatf("clear_before_cause: WATCHDOG at cycle %0d, its IRQ_STATUS clear accepted the cycle before: IRQ_STATUS %08h irq %0b, expected WATCHDOG set",
                        cause, status, u0.irq));
      end else begin
        ports_counters_cleared(0);
        u0.read_ok(CNT_WATCHDOG, value);
        check(value == 1, $sformatf("clear_before_cause: WATCHDOG at cycle %0d, COUNTERS_CLEAR accepted the cycle before: WATCHDOG %0d, expected 1",
                                    cause, value));
      end
    end
    u0.u_adc.start();
    u0.wait_frames(300);
    u0.drain(200000);
  endtask

  // port cycle of the last word of a channel with a magnitude above 4,000
  longint unsigned ports_strong_cycle[16];

  always @(posedge clk)
    if (u0.s_adc_valid && (signed'(u0.s_adc_data) > 14'sd4000 || signed'(u0.s_adc_data) < -14'sd4000))
      ports_strong_cycle[u0.s_adc_channel] = u0.cycle;

  // TRIGGERS counts at the decision, 25 cycles after the qualifying word was at the port. A clear one cycle
  // after it leaves TRIGGERS at 0 with the record counted, so the counter invariant is not checked at the end
  task automatic test_counters_clear_trigger();
    int offsets[3] = '{0, -1, 1};
    logic [31:0] value;
    logic [1:0] response;
    longint unsigned f;
    longint unsigned decision;
    longint unsigned target;
    logic [63:0] word;
    ports_bring_up(256, 128, 0, 2, 2);
    u_mem.aw_stall_percent = 0;
    u_mem.w_stall_percent = 0;
    u0.u_axil.delay_percent = 0;
    for (int i = 0; i < 3; i++) begin
      ports_measure_write();
      f = u0.u_adc.frame + 20;
      ports_pulse(f, 2, 6000.0);
      ports_pulse(f, 9, 6000.0);
      ports_strong_cycle[9] = 0;
      while (ports_strong_cycle[9] == 0) @(negedge clk);
      decision = ports_strong_cycle[9] + 25;
      target = longint'(decision) + longint'(offsets[i]);
      while (u0.cycle + ports_write_latency < target) @(negedge clk);
      u0.u_axil.write_strobe(REG_CMD, 32'h4, 4'hF, response);
      check(ports_accept_cycle() == target,
            $sformatf("counters_clear_trigger: stimulus missed: COUNTERS_CLEAR accepted at cycle %0d, decision at %0d",
                      ports_accept_cycle(), decision));
      ports_counters_cleared(0);
      if (offsets[i] <= 0) u0.triggers_at_clear--;
      u0.wait_cycles(4);
      u0.read_ok(CNT_TRIGGERS, value);
      check(value == (offsets[i] <= 0 ? 1 : 0),
            $sformatf("counters_clear_trigger: trigger decided at cycle %0d, COUNTERS_CLEAR accepted at %0d: TRIGGERS %0d, expected %0d",
                      decision, ports_accept_cycle(), value, offsets[i] <= 0 ? 1 : 0));
      wait_records(1, 100000);
      word = ports_desc_word(int'(u0.desc_prod_seen) - 1, 0);
      if (offsets[i] <= 0)
        check(word[63:32] == 1,
              $sformatf("counters_clear_trigger: trigger decided at cycle %0d, COUNTERS_CLEAR accepted at %0d: event number %0d, expected 1",
                        decision, ports_accept_cycle(), word[63:32]));
      u0.wait_frames(200);
      u0.read_ok(CNT_RECORDS, value);
      check(value == 1, $sformatf("counters_clear_trigger: RECORDS %0d after the clear, expected 1", value));
    end
    u0.drain(200000);
  endtask

  // 2 and 3, variant: a readout ended by one-word frames, with an event queued behind it and an ordinary event
  // after the ADC resumes, which must be read exactly (interface specification, Errors)

  task automatic test_one_word_next_exact();
    longint unsigned f;
    logic [15:0] flags;
    int first;
    bring_up(2048, 1024, 1, 4, 16);
    u0.set_holdoff(1);
    u0.set_coinc(2, 2);
    u0.set_filter(2, 4);
    u0.set_ms_min(32'h4000_0000);
    u0.set_thresholds(4);
    u0.set_watchdog(0);
    u0.commit_ok();
    u0.wait_frames(1100);
    first = crs_model_expected_count(u0.model);
    f = u0.u_adc.frame + 20;
    ports_pulse(f, 0, 6000.0);
    ports_pulse(f, 1, 6000.0);
    ports_pulse(f + 100, 4, 6000.0);
    ports_pulse(f + 100, 5, 6000.0);
    while (u0.u_adc.frame < f + 1028) @(posedge clk);
    u0.u_adc.stuck_stop = 1;
    u0.u_adc.stuck_words = 3500;
    while (u0.u_adc.running) @(posedge clk);
    u0.u_adc.stuck_stop = 0;
    u0.wait_cycles(2000);
    u0.u_adc.start();
    wait_records(2, 400000);
    u0.wait_frames(200);

    f = u0.u_adc.frame + 1100;
    ports_pulse(f, 8, 6000.0);
    ports_pulse(f, 9, 6000.0);
    u0.window_ue_expected[3] = 0;
    wait_records(3, 400000);
    u0.wait_frames(64);
    for (int i = 0; i < 3; i++)
      $display("ports: one_word_next_exact record %0d flags %04h, model age outcomes %0d", i, ports_flags(i),
               crs_model_readout_age(u0.model, first + i));
    check(crs_model_readout_age(u0.model, first) == CRS_AGE_RUNNING,
          $sformatf("one_word_next_exact: stimulus: the model's age outcomes %0d for the first readout, expected an end while it runs",
                    crs_model_readout_age(u0.model, first)));
    flags = ports_flags(0);
    check(flags[FLAG_WINDOW_UE] && ports_class(0) == 15,
          $sformatf("one_word_next_exact: first record flags %04h class %0d, expected WINDOW_UE and class 15", flags,
                    ports_class(0)));
    flags = ports_flags(2);
    check((flags & 16'h4007) == 0 && !flags[FLAG_UNCLASSIFIED],
          $sformatf("one_word_next_exact: record after the ADC resumed flags %04h, expected it read whole and classified",
                    flags));
    ports_age_accounting("one_word_next_exact", 3);
    finish();
    expect_counter(CNT_RECORDS, "one_word_next_exact: RECORDS", 3);
  endtask

  // 4, variant: an event queued behind a readout of 2,048 frames is read after its window has closed, with its
  // missing word in the frames that only its window holds, or only the first event's, and later frame errors
  // (interface specification, Errors)

  task automatic test_frame_err_queued();
    // lost word frame offset from the first trigger, and which record must carry FRAME_ERR
    int offsets[3] = '{1030, -1010, 1043};
    bit first_flag[3] = '{0, 1, 0};
    bit second_flag[3] = '{1, 0, 1};
    int channels[3] = '{9, 3, 15};
    longint unsigned f;
    logic [15:0] flags;
    ports_bring_up(2048, 1024, 5, 2, 2);
    for (int i = 0; i < 3; i++) begin
      f = u0.u_adc.frame + 1100;
      ports_pulse(f, 0, 6000.0);
      ports_pulse(f, 1, 6000.0);
      ports_pulse(f + 20, 4, 6000.0);
      ports_pulse(f + 20, 5, 6000.0);
      u0.u_adc.inject(longint'(f) + offsets[i], channels[i], u0.u_adc.LOSE, 0);
      for (int k = 0; k < 4; k++) u0.u_adc.inject(f + 1100 + 500 * k, 6, u0.u_adc.LOSE, 0);
      wait_records(2 * i + 2, 400000);
      u0.wait_frames(100);
      flags = ports_flags(2 * i);
      check(flags[FLAG_FRAME_ERR] == first_flag[i],
            $sformatf("frame_err_queued: channel %0d lost at frame %0d from the first trigger: first record flags %04h, expected FRAME_ERR %0b",
                      channels[i], offsets[i], flags, first_flag[i]));
      flags = ports_flags(2 * i + 1);
      check(flags[FLAG_FRAME_ERR] == second_flag[i],
            $sformatf("frame_err_queued: channel %0d lost at frame %0d from the first trigger: queued record flags %04h, expected FRAME_ERR %0b",
                      channels[i], offsets[i], flags, second_flag[i]));
    end
    finish();
    expect_counter(CNT_RECORDS, "frame_err_queued: RECORDS", 6);
    expect_counter(CNT_FRAME_ERRORS, "frame_err_queued: FRAME_ERRORS", 15);
  endtask

  // 4, variant: the ADC stops inside an open window, in mid-frame or at a frame's end, and the watchdog closes
  // the frame and pads the window; later frames lose words before the record is read (interface specification,
  // ADC stream and Errors)

  task automatic test_frame_err_watchdog();
    // channel the ADC stops at, 0 being a frame's end
    int stops[3] = '{7, 0, 15};
    longint unsigned t0;
    logic [15:0] flags;
    ports_bring_up(256, 128, 0, 2, 2);
    u0.set_watchdog(1000);
    u0.commit_ok();
    u0.wait_frames(200);
    for (int i = 0; i < 3; i++) begin
      t0 = u0.u_adc.frame + 20;
      ports_pulse(t0, 2, 6000.0);
      ports_pulse(t0, 3, 6000.0);
      while (u0.u_adc.frame < t0 + 50 || u0.u_adc.channel != stops[i]) @(negedge clk);
      u0.u_adc.stop();
      u0.wait_cycles(3000);
      u0.u_adc.inject(u0.u_adc.frame + 20, 4, u0.u_adc.LOSE, 0);
      u0.u_adc.inject(u0.u_adc.frame + 40, 0, u0.u_adc.LOSE, 0);
      u0.u_adc.start();
      wait_records(i + 1, 100000);
      u0.wait_frames(300);
      flags = ports_flags(i);
      check(flags[FLAG_WATCHDOG] && flags[FLAG_FRAME_ERR] == (stops[i] != 0),
            $sformatf("frame_err_watchdog: ADC stopped before channel %0d in window frame 178: flags %04h, expected WATCHDOG and FRAME_ERR %0b",
                      stops[i], flags, stops[i] != 0));
    end
    finish();
    expect_counter(CNT_RECORDS, "frame_err_watchdog: RECORDS", 3);
    expect_counter(CNT_WATCHDOG, "frame_err_watchdog: WATCHDOG", 3);
  endtask

  // 8: a trigger whose qualifying word is the last word before a watchdog silence, so that no word completes its
  // threshold snapshot. Words resume k cycles after the WATCHDOG-th silent cycle, starting the next frame with
  // tag 0. The window must be padded from frame t0 + 1 on with frame t0's samples and flagged WATCHDOG, and the
  // next trigger after the hold-off must be exact (interface specification, ADC stream and Events)

  localparam int PORTS_WD_CYCLES = 300;
  localparam int PORTS_WD_W = 256;
  localparam int PORTS_WD_P = 128;
  localparam int PORTS_WD_HOLDOFF = 40;

  int ports_wd_firings = 0;
  int ports_wd_records = 0;

  task automatic ports_wd_bring_up();
    ports_bring_up(PORTS_WD_W, PORTS_WD_P, PORTS_WD_HOLDOFF, 2, 2);
    u0.set_watchdog(PORTS_WD_CYCLES);
    u0.commit_ok();
    u0.wait_frames(PORTS_WD_P + 16);
    u0.keep_record_notes = 1;
    u0.record_notes.delete();
    ports_wd_firings = 0;
    ports_wd_records = 0;
  endtask

  // samples of the model's window after window frame `closed` that differ from that frame's own
  function automatic int ports_wd_unpadded(int index, int closed);
    int count = 0;
    for (int f = closed + 1; f < PORTS_WD_W; f++)
      for (int c = 0; c < 16; c++)
        if (crs_model_window_sample(u0.model, index, f, c) != crs_model_window_sample(u0.model, index, closed, c))
          count++;
    return count;
  endfunction

  // the checked record of a model trigger: its flags, and whether it was compared whole and without a failure
  task automatic ports_wd_record(string name, int index, logic [15:0] want_set, logic [15:0] want_clear);
    int found = -1;
    foreach (u0.record_notes[i]) if (u0.record_notes[i].index == index) found = i;
    if (found < 0) begin
      check_fail($sformatf("%s: no checked record of model trigger %0d", name, index));
      return;
    end
    check((u0.record_notes[found].flags & want_set) == want_set && (u0.record_notes[found].flags & want_clear) == 0,
          $sformatf("%s: record of model trigger %0d flags %04h, expected %04h set and %04h clear", name, index,
                    u0.record_notes[found].flags, want_set, want_clear));
    check(u0.record_notes[found].failed == 0,
          $sformatf("%s: record of model trigger %0d failed %0d checks against the model (descriptor, payload, rebuilt window or features)",
                    name, index, u0.record_notes[found].failed));
  endtask

  // one silence: a candidate opened at `open_channel` and qualified at `qualify_channel` of frame t0, the words
  // after the qualifying one lost, and with `both` a trigger 50 frames earlier that still holds the other slot
  task automatic ports_wd_event(string name, int open_channel, int qualify_channel, int k, bit both);
    longint unsigned t0;
    longint unsigned last_word;
    longint unsigned target;
    int existing = crs_model_expected_count(u0.model);
    int loose = u0.records_loose;
    int triggers = both ? 2 : 1;
    int first;
    int index;
    int next;
    int unpadded;
    logic [31:0] value;
    logic [15:0] window_flags = 16'h4007 | (16'h1 << FLAG_RETRIGGER);
    logic [15:0] error_flag = 16'h1 << FLAG_FRAME_ERR;
    string label = $sformatf("%s: k %0d", name, k);

    t0 = u0.u_adc.frame + 80;
    if (both) begin
      ports_pulse(t0 - 50, 2, 6000.0);
      ports_pulse(t0 - 50, 3, 6000.0);
    end
    ports_pulse(t0, open_channel, 6000.0);
    ports_pulse(t0, qualify_channel, 6000.0);
    for (int c = qualify_channel + 1; c < 16; c++) u0.u_adc.inject(t0, c, u0.u_adc.LOSE, 0);
    ports_pulse(t0 + PORTS_WD_HOLDOFF, 4, 6000.0);
    ports_pulse(t0 + PORTS_WD_HOLDOFF, 5, 6000.0);

    // silence from the cycle after the qualifying word
    while (u0.u_adc.frame < t0 || (u0.u_adc.frame == t0 && u0.u_adc.channel <= qualify_channel)) @(negedge clk);
    u0.u_adc.stop();
    u0.wait_cycles(4);
    last_word = ports_adc_cycle;
    check(ports_adc_tag == qualify_channel && crs_model_expected_count(u0.model) == existing + triggers,
          $sformatf("%s: stimulus: last word before the silence tagged %0d, %0d model triggers, expected %0d and %0d",
                    label, ports_adc_tag, crs_model_expected_count(u0.model) - existing, qualify_channel, triggers));
    first = existing;
    index = existing + triggers - 1;

    // words again k cycles after the WATCHDOG-th silent cycle
    target = last_word + PORTS_WD_CYCLES + k;
    while (u0.cycle + 1 < target) @(negedge clk);
    u0.u_adc.start();
    u0.wait_cycles(4);
    check(ports_adc_resume == target,
          $sformatf("%s: stimulus: words resumed at cycle %0d, expected %0d (silence from cycle %0d)", label,
                    ports_adc_resume, target, last_word + 1));
    ports_wd_firings++;

    // the model pads from frame t0 on; the first trigger of `both` closes 50 frames later in its window
    unpadded = ports_wd_unpadded(index, PORTS_WD_P);
    check(unpadded == 0 && crs_model_window_sample(u0.model, index, PORTS_WD_P, open_channel) > 4000 &&
          crs_model_window_sample(u0.model, index, PORTS_WD_P, qualify_channel) > 4000,
          $sformatf("%s: the model's window does not repeat frame t0 (channels %0d and %0d: %0d and %0d) in frames t0 + 1 to t0 + %0d, %0d samples differ",
                    label, open_channel, qualify_channel,
                    crs_model_window_sample(u0.model, index, PORTS_WD_P, open_channel),
                    crs_model_window_sample(u0.model, index, PORTS_WD_P, qualify_channel), PORTS_WD_W - PORTS_WD_P - 1,
                    unpadded));
    if (both) begin
      unpadded = ports_wd_unpadded(first, PORTS_WD_P + 50);
      check(unpadded == 0, $sformatf("%s: the model's window of the earlier trigger does not repeat frame t0 after it, %0d samples differ",
                                     label, unpadded));
    end

    ports_wd_records += triggers;
    wait_records(ports_wd_records, 200000);
    u0.wait_frames(16);
    for (int i = first; i <= index; i++)
      ports_wd_record(label, i, 16'h1 << FLAG_WATCHDOG | (qualify_channel != 15 ? error_flag : 16'h0),
                      window_flags | (qualify_channel != 15 ? 16'h0 : error_flag));
    u0.read_ok(CNT_WATCHDOG, value);
    check(value == ports_wd_firings, $sformatf("%s: WATCHDOG %0d, expected %0d", label, value, ports_wd_firings));
    u0.read_check(CNT_WATCHDOG, "WATCHDOG");

    // with both slots held the trigger at the end of the hold-off is dropped, so the next one waits for the records
    if (both) begin
      check(crs_model_expected_count(u0.model) == index + 2,
            $sformatf("%s: stimulus: %0d model triggers after the silence, expected the one at the hold-off's end",
                      label, crs_model_expected_count(u0.model) - index - 1));
      u0.wait_frames(64);
      ports_pulse(u0.u_adc.frame + 20, 4, 6000.0);
      ports_pulse(u0.u_adc.frame + 20, 5, 6000.0);
    end
    next = index + 1 + int'(both);
    ports_wd_records++;
    wait_records(ports_wd_records, 200000);
    u0.wait_frames(16);
    check(crs_model_expected_count(u0.model) == next + 1,
          $sformatf("%s: stimulus: %0d model triggers after the silence, expected %0d", label,
                    crs_model_expected_count(u0.model) - index - 1, next - index));
    ports_wd_record({label, ", next trigger"}, next, 16'h0, window_flags | (16'h1 << FLAG_WATCHDOG));
    check(u0.records_loose == loose,
          $sformatf("%s: %0d records compared without their class or some features", label, u0.records_loose - loose));
    u0.wait_frames(PORTS_WD_W);
  endtask

  task automatic ports_wd_case(string name, int open_channel, int qualify_channel, bit both);
    int ks[5] = '{2, 3, 10, 24, 47};
    ports_wd_bring_up();
    foreach (ks[i]) ports_wd_event(name, open_channel, qualify_channel, ks[i], both);
    finish();
    expect_counter(CNT_RECORDS, {name, ": RECORDS"}, ports_wd_records);
    expect_counter(CNT_WATCHDOG, {name, ": WATCHDOG"}, ports_wd_firings);
    u0.keep_record_notes = 0;
  endtask

  task automatic test_wd_snapshot_pad();
    ports_wd_case("wd_snapshot_pad", 14, 15, 0);
  endtask

  // qualified at channel 9, with channels 10 to 15 of frame t0 filled at the watchdog close
  task automatic test_wd_snapshot_pad_mid();
    ports_wd_case("wd_snapshot_pad_mid", 8, 9, 0);
  endtask

  // both slots capturing at the silence, the first trigger 50 frames before it
  task automatic test_wd_snapshot_pad_both();
    ports_wd_case("wd_snapshot_pad_both", 14, 15, 1);
  endtask

  // 8: front-end settings after a boundary made by a qualifying word (interface specification, Events)

  int ports_fe_records = 0;
  int ports_fe_gain = 1024;

  // the probe record's feature words against the model's where it cares; its payload and rebuilt window are
  // compared with every record
  function automatic void ports_fe_probe(string label);
    int index = crs_model_expected_count(u0.model) - 1;
    longint desc[32];
    longint care[32];
    int outcome;
    int differ = 0;
    int first = -1;
    logic [63:0] seen;
    check(crs_model_get_expected(u0.model, index, desc, care, outcome) == 1,
          $sformatf("%s: no model record for the probe", label));
    for (int k = 10; k < 26; k++) begin
      seen = ports_desc_word(ports_fe_records - 1, k);
      if (((seen ^ desc[k]) & care[k]) != 0) begin
        differ++;
        if (first < 0) first = k;
      end
    end
    check(differ == 0,
          $sformatf("%s: %0d probe feature words differ from the model, first word %0d: seen %016h, expected %016h",
                    label, differ, first, first < 0 ? 64'h0 : ports_desc_word(ports_fe_records - 1, first),
                    first < 0 ? 64'h0 : desc[first]));
  endfunction

  task automatic ports_fe_bring_up();
    ports_bring_up(256, 128, 300, 2, 100);
    ports_sine(1500.0, 32.0);
    u0.wait_frames(64);
    ports_fe_records = 0;
  endtask

  // A trigger at t0, a retrigger candidate opened on open_channel at t0 + 200 while no slot captures, every GAIN
  // written to the other of 1.0 and 1.25 and committed, and the candidate qualifying at channel q of frame
  // n = t0 + 250, cut to `words` words by lost words. The probe trigger at n + 128 has its window from frame n.
  // Returns n; the caller waits for the records.
  task automatic ports_fe_round(string label, int open_channel, int q, int words, output longint unsigned n);
    longint unsigned t0 = u0.u_adc.frame + 20;
    ports_fe_gain = ports_fe_gain == 1024 ? 1280 : 1024;
    ports_pulse(t0, 0, 6000.0);
    ports_pulse(t0, 1, 6000.0);
    ports_pulse(t0 + 200, open_channel, 6000.0);
    n = t0 + 250;
    for (int c = words; c < 16; c++) u0.u_adc.inject(n, c, u0.u_adc.LOSE, 0);
    ports_pulse(n, q, 6000.0);
    ports_pulse(n + 128, 4, 6000.0);
    ports_pulse(n + 128, 5, 6000.0);
    ports_pulse(n + 129, 4, 6000.0);
    ports_pulse(n + 129, 5, 6000.0);
    while (u0.u_adc.frame < t0 + 211) @(posedge clk);
    for (int c = 0; c < 16; c++) u0.set_gain(c, ports_fe_gain);
    u0.queue_write(REG_COMMIT, 1);
    u0.flush();
    u0.read_check(REG_COMMIT, "COMMIT under an open retrigger candidate");
    check(u0.u_adc.frame + 4 < n, $sformatf("%s: stimulus: the writes ended at frame %0d, too near frame n %0d",
                                            label, u0.u_adc.frame, n));
  endtask

  task automatic ports_fe_end_round(string label);
    ports_fe_records += 2;
    wait_records(ports_fe_records, 40000);
    u0.wait_frames(300);
    ports_fe_probe(label);
  endtask

  // the cycle of the qualifying word, channel q at trigger level in frame n
  task automatic ports_fe_qualifying(int q, output longint unsigned cycle);
    do @(posedge clk);
    while (!(u0.s_adc_valid && int'(u0.s_adc_channel) == q && $signed(u0.s_adc_data) > 14'sd4000));
    @(negedge clk);
    cycle = ports_adc_cycle;
  endtask

  task automatic ports_fe_finish(string name);
    finish();
    expect_counter(CNT_RECORDS, {name, ": RECORDS"}, ports_fe_records);
  endtask

  // a) qualification at the frame's last word, so frame n + 1 starts one cycle after the boundary word
  task automatic test_fe_qualify_last();
    longint unsigned n;
    ports_fe_bring_up();
    for (int i = 0; i < 4; i++) begin
      string label = $sformatf("fe_qualify_last: round %0d, GAIN %0d", i, ports_fe_gain == 1024 ? 1280 : 1024);
      ports_fe_round(label, 0, 15, 16, n);
      ports_fe_end_round(label);
    end
    ports_fe_finish("fe_qualify_last");
  endtask

  // a) every qualifying channel; the candidate is opened on channel 15 for q 0
  task automatic test_fe_qualify_sweep();
    longint unsigned n;
    ports_fe_bring_up();
    for (int q = 0; q < 16; q++) begin
      string label = $sformatf("fe_qualify_sweep: q %0d, GAIN %0d", q, ports_fe_gain == 1024 ? 1280 : 1024);
      ports_fe_round(label, q == 0 ? 15 : 0, q, 16, n);
      ports_fe_end_round(label);
    end
    ports_fe_finish("fe_qualify_sweep");
  endtask

  // b) after the COMMIT, a write of GAIN0_1 with the value just committed, aimed at 13 to 26 cycles after the
  // qualifying word; the write is taken wherever its handshake lands
  task automatic ports_fe_same_write(string name, int q, int offset);
    longint unsigned n;
    longint unsigned cycle;
    longint unsigned target;
    logic [1:0] response;
    string label = $sformatf("%s: q %0d, write aimed %0d cycles after, GAIN %0d", name, q, offset,
                             ports_fe_gain == 1024 ? 1280 : 1024);
    ports_fe_round(label, 0, q, 16, n);
    while (u0.u_adc.frame < n) @(posedge clk);
    ports_fe_qualifying(q, cycle);
    target = cycle + longint'(offset);
    while (u0.cycle + ports_write_latency < target) @(negedge clk);
    u0.u_axil.write_strobe(REG_GAIN, u0.gain_words[0], 4'hF, response);
    check(response == RESP_OKAY, $sformatf("%s: GAIN0_1 write response %0d", label, response));
    $display("%s: GAIN0_1 write accepted %0d cycles after the qualifying word", label,
             longint'(ports_accept_cycle()) - longint'(cycle));
    ports_fe_end_round(label);
  endtask

  task automatic test_fe_same_write();
    ports_fe_bring_up();
    ports_measure_write();
    for (int offset = 13; offset <= 26; offset++) ports_fe_same_write("fe_same_write", 14, offset);
    for (int offset = 13; offset <= 26; offset++) ports_fe_same_write("fe_same_write", 13, offset);
    for (int q = 8; q <= 12; q++) ports_fe_same_write("fe_same_write", q, 22);
    ports_fe_finish("fe_same_write");
  endtask

  // c) frame n cut to m words, the candidate (opened on channel 15) qualifying at its word m - 2, or at its only
  // word for m 1, so frame n + 1 starts one or two cycles after the boundary word
  task automatic test_fe_cut_frame();
    longint unsigned n;
    ports_fe_bring_up();
    for (int m = 1; m < 16; m++) begin
      int q = m < 2 ? 0 : m - 2;
      string label = $sformatf("fe_cut_frame: frame n of %0d words, q %0d, GAIN %0d", m, q,
                               ports_fe_gain == 1024 ? 1280 : 1024);
      ports_fe_round(label, 15, q, m, n);
      ports_fe_end_round(label);
    end
    ports_fe_finish("fe_cut_frame");
  endtask

  // a GAIN0_1 write of 1.5 on channel 0 between the COMMIT and the boundary changes only the shadow set, so
  // frame n + 1 takes the committed gain
  task automatic test_fe_changed_write();
    int qs[4] = '{15, 8, 14, 1};
    longint unsigned n;
    logic [1:0] response;
    ports_fe_bring_up();
    foreach (qs[i]) begin
      string label = $sformatf("fe_changed_write: q %0d, GAIN %0d", qs[i], ports_fe_gain == 1024 ? 1280 : 1024);
      ports_fe_round(label, 0, qs[i], 16, n);
      while (u0.u_adc.frame < n - 2) @(posedge clk);
      u0.u_axil.write_strobe(REG_GAIN, {u0.gain_words[0][31:12], 12'd1536}, 4'hF, response);
      check(response == RESP_OKAY && u0.u_adc.frame < n,
            $sformatf("%s: stimulus: GAIN0_1 write response %0d at frame %0d, expected before frame %0d", label,
                      response, u0.u_adc.frame, n));
      ports_fe_end_round(label);
    end
    ports_fe_finish("fe_changed_write");
  endtask

  // FILTER, MS_MIN or GAIN written while a commit is pending

  localparam int PORTS_PENDING_GAIN = 0;
  localparam int PORTS_PENDING_FILTER = 1;
  localparam int PORTS_PENDING_MS_MIN = 2;

  function automatic logic [17:0] ports_pending_address(int kind);
    case (kind)
      PORTS_PENDING_GAIN: return REG_GAIN;
      PORTS_PENDING_FILTER: return REG_FILTER;
      default: return REG_MS_MIN;
    endcase
  endfunction

  // the pinned value, or for GAIN0_1 the word that ports_fe_round committed
  function automatic logic [31:0] ports_pending_committed(int kind);
    case (kind)
      PORTS_PENDING_GAIN: return u0.gain_words[0];
      PORTS_PENDING_FILTER: return 32'h0000_0402;
      default: return 32'h4000_0000;
    endcase
  endfunction

  // GAIN 1.5 on channel 0, HP_SHIFT 3, or MS_MIN 2^31; none lets the sine hit
  function automatic logic [31:0] ports_pending_written(int kind);
    case (kind)
      PORTS_PENDING_GAIN: return {u0.gain_words[0][31:12], 12'd1536};
      PORTS_PENDING_FILTER: return 32'h0000_0403;
      default: return 32'h8000_0000;
    endcase
  endfunction

  // A round of ports_fe_round with one write of register `kind` aimed at `offset` cycles after the qualifying
  // word (before it when negative). The apply takes the committed value, the register reads back the written
  // one, and the next COMMIT applies it.
  task automatic ports_fe_pending(string name, int kind, int q, int offset);
    string register_name = kind == PORTS_PENDING_GAIN ? "GAIN0_1" : (kind == PORTS_PENDING_FILTER ? "FILTER" :
                                                                     "MS_MIN");
    string label = $sformatf("%s: %s written at %0d cycles from the qualifying word at channel %0d, GAIN %0d", name,
                             register_name, offset, q, ports_fe_gain == 1024 ? 1280 : 1024);
    logic [17:0] address = ports_pending_address(kind);
    logic [31:0] committed;
    logic [31:0] written;
    logic [31:0] value;
    logic [1:0] response;
    longint unsigned n;
    longint unsigned predicted;
    longint unsigned qualifying;
    longint accepted;

    ports_fe_round(label, 0, q, 16, n);
    committed = ports_pending_committed(kind);
    written = ports_pending_written(kind);

    // Frames n - 3 to n carry one word a cycle, so the first word of frame n - 3 places the qualifying word. The
    // handshake lands up to three cycles off its aim, so only the side of the qualifying word is required.
    while (!(ports_adc_tag == 0 && u0.u_adc.frame == n - 3)) @(negedge clk);
    predicted = ports_adc_cycle + 48 + longint'(q);
    fork
      ports_fe_qualifying(q, qualifying);
      begin
        while (longint'(u0.cycle) + ports_write_latency < longint'(predicted) + offset) @(negedge clk);
        u0.u_axil.write_strobe(address, written, 4'hF, response);
      end
    join
    accepted = longint'(ports_accept_cycle()) - longint'(qualifying);
    check(response == RESP_OKAY, $sformatf("%s: write response %0d", label, response));
    $display("%s: write accepted %0d cycles after the qualifying word", label, accepted);
    check(qualifying == predicted && (offset > 0 ? accepted > 0 : accepted < 0),
          $sformatf("%s: stimulus: qualifying word at cycle %0d (aimed at %0d), write accepted %0d cycles after it",
                    label, qualifying, predicted, accepted));
    if (kind == PORTS_PENDING_GAIN) u0.gain_words[0] = written;
    u0.read_ok(address, value);
    check(value == written, $sformatf("%s: %s reads %08h right after the write, expected %08h", label,
                                      register_name, value, written));

    ports_fe_end_round(label);
    u0.read_check(address + REG_ACTIVE, {register_name, " active after the apply"});
    u0.read_ok(address + REG_ACTIVE, value);
    check(value == committed, $sformatf("%s: active %s %08h after the apply, expected the committed %08h", label,
                                        register_name, value, committed));

    // the next commit takes the write, then the pinned value goes back
    u0.commit_ok();
    u0.read_check(address + REG_ACTIVE, {register_name, " active after the next commit"});
    u0.read_ok(address + REG_ACTIVE, value);
    check(value == written, $sformatf("%s: active %s %08h after the next commit, expected the written %08h", label,
                                      register_name, value, written));
    if (kind == PORTS_PENDING_GAIN) u0.gain_words[0] = committed;
    u0.queue_write(address, committed);
    u0.commit_ok();
    u0.wait_frames(144);
  endtask

  task automatic ports_fe_pending_case(string name, int kind, int offsets[$]);
    int qs[5] = '{15, 8, 14, 11, 3};
    ports_fe_bring_up();
    ports_measure_write();
    foreach (offsets[i]) ports_fe_pending(name, kind, qs[i % 5], offsets[i]);
    ports_fe_finish(name);
  endtask

  task automatic test_fe_pending_write();
    int offsets[$];
    for (int k = 1; k <= 30; k++) offsets.push_back(k);
    ports_fe_pending_case("fe_pending_write", PORTS_PENDING_GAIN, offsets);
  endtask

  task automatic test_fe_pending_filter();
    int offsets[$];
    for (int k = 1; k <= 30; k += 2) offsets.push_back(k);
    ports_fe_pending_case("fe_pending_filter", PORTS_PENDING_FILTER, offsets);
  endtask

  task automatic test_fe_pending_ms_min();
    int offsets[$];
    for (int k = 2; k <= 30; k += 2) offsets.push_back(k);
    ports_fe_pending_case("fe_pending_ms_min", PORTS_PENDING_MS_MIN, offsets);
  endtask

  // GAIN0_1 changed between the COMMIT and the boundary
  task automatic test_fe_pending_early();
    int offsets[$] = '{-1, -2, -3, -5, -8, -13, -21, -34};
    ports_fe_pending_case("fe_pending_early", PORTS_PENDING_GAIN, offsets);
  endtask

  `define CRS_PORT_TESTS \
    `CRS_TEST(queued_age_stall) \
    `CRS_TEST(early_end_next_exact) \
    `CRS_TEST(one_word_frames) \
    `CRS_TEST(frame_err_late_window) \
    `CRS_TEST(snapshot_second_trigger) \
    `CRS_TEST(clear_same_cycle) \
    `CRS_TEST(gain_hit_boundary) \
    `CRS_TEST(gain_shadow_write) \
    `CRS_TEST(queued_age_drain) \
    `CRS_TEST(queued_age_coder) \
    `CRS_TEST(queued_age_bursts) \
    `CRS_TEST(late_window_alone) \
    `CRS_TEST(one_word_inside) \
    `CRS_TEST(frame_err_window_edges) \
    `CRS_TEST(clear_before_cause) \
    `CRS_TEST(counters_clear_trigger) \
    `CRS_TEST(one_word_next_exact) \
    `CRS_TEST(frame_err_queued) \
    `CRS_TEST(frame_err_watchdog) \
    `CRS_TEST(wd_snapshot_pad) \
    `CRS_TEST(wd_snapshot_pad_mid) \
    `CRS_TEST(wd_snapshot_pad_both) \
    `CRS_TEST(fe_qualify_last) \
    `CRS_TEST(fe_qualify_sweep) \
    `CRS_TEST(fe_same_write) \
    `CRS_TEST(fe_cut_frame) \
    `CRS_TEST(fe_changed_write) \
    `CRS_TEST(fe_pending_write) \
    `CRS_TEST(fe_pending_filter) \
    `CRS_TEST(fe_pending_ms_min) \
    `CRS_TEST(fe_pending_early)

  `define CRS_PORT_NAMES {"queued_age_stall early_end_next_exact one_word_frames frame_err_late_window ", \
                          "snapshot_second_trigger clear_same_cycle gain_hit_boundary queued_age_drain ", \
                          "queued_age_coder queued_age_bursts late_window_alone one_word_inside ", \
                          "frame_err_window_edges clear_before_cause counters_clear_trigger one_word_next_exact ", \
                          "frame_err_queued frame_err_watchdog wd_snapshot_pad wd_snapshot_pad_mid ", \
                          "wd_snapshot_pad_both gain_shadow_write fe_qualify_last fe_qualify_sweep fe_same_write fe_cut_frame ", \
                          "fe_changed_write fe_pending_write fe_pending_filter fe_pending_ms_min fe_pending_early"}
