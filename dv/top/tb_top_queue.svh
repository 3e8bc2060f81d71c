  // one and two flipped bits in a live word of an event-data queue, found through the wrappers' ports

  `define CRS_QUEUE_CAP u0.u_dut.u_capture
  `define CRS_QUEUE_REC u0.u_dut.u_record

  localparam int QUEUE_SPACING = 1400;
  localparam int QUEUE_EVENTS = 10;
  localparam int QUEUE_INTERVAL = 256;
  localparam longint unsigned QUEUE_TIMEOUT = 400000;

  // readouts since the test's reset, and the event each slot holds, numbered as the readouts
  int queue_readouts = 0;
  int queue_slot_event[2] = '{0, 0};
  int queue_slot_readouts[2] = '{0, 0};
  longint unsigned queue_hwm_cycles = 0;
  always @(posedge clk) begin
    if (rst_n && `CRS_QUEUE_REC.ev_start) begin
      queue_readouts++;
      queue_slot_event[`CRS_QUEUE_REC.ev_slot] = queue_readouts;
      queue_slot_readouts[`CRS_QUEUE_REC.ev_slot]++;
    end
    if (rst_n && `CRS_QUEUE_CAP.pay_hwm) queue_hwm_cycles++;
  end

  // one flip of a test: where it went, when, and what its word saw afterwards
  typedef struct {
    int bits;
    int event_index;
    int wrapper;
    int address;
    int logged;
    int depth;
    longint unsigned cycle;
    int reads;
    bit rewritten;
    longint unsigned span;
  } queue_flip_t;

  // the memory's next write that the flip may take: a word of the event being read out, past frame 160, or for
  // the descriptor buffers a feature word (10 to 25) written after the event's readout
  task automatic queue_wait_write(int memory, int event_index, output int wrapper, output int address);
    int seen;
    longint unsigned start = u0.cycle;
    bit descriptor = memory == 33 || memory == 34;
    wrapper = -1;
    address = 0;

    // the descriptor buffers take a feature word every fourth cycle, and the two-cycle test below sees every other
    // cycle only, so it could miss all of an event's words. Their writes are watched on every cycle instead.
    if (descriptor) begin
      crs_tb_mem_ids_pkg::trace_memory = memory;
      seen = crs_tb_mem_ids_pkg::trace_writes;
      while (u0.cycle < start + QUEUE_TIMEOUT) begin
        @(negedge clk);
        if (crs_tb_mem_ids_pkg::trace_writes == seen) continue;
        seen = crs_tb_mem_ids_pkg::trace_writes;
        if (queue_readouts < event_index) continue;
        if (queue_readouts == event_index && `CRS_QUEUE_CAP.rd_active) continue;
        if (crs_tb_mem_ids_pkg::trace_last.address < 10 || crs_tb_mem_ids_pkg::trace_last.address > 25) continue;
        if ($urandom_range(3) != 0) continue;
        wrapper = crs_tb_mem_ids_pkg::trace_last.wrapper;
        address = crs_tb_mem_ids_pkg::trace_last.address;
        break;
      end
      crs_tb_mem_ids_pkg::trace_memory = -1;
      return;
    end

    while (u0.cycle < start + QUEUE_TIMEOUT) begin
      @(negedge clk);
      if (queue_readouts < event_index) continue;
      if (!(`CRS_QUEUE_CAP.rd_active && int'(`CRS_QUEUE_CAP.rd_frame) >= 160)) continue;
      crs_tb_mem_ids_pkg::trace_memory = memory;
      seen = crs_tb_mem_ids_pkg::trace_writes;
      @(negedge clk);
      if (crs_tb_mem_ids_pkg::trace_writes == seen) continue;
      // skip a few writes, so the word is not always the first
      if ($urandom_range(3) != 0) continue;
      wrapper = crs_tb_mem_ids_pkg::trace_last.wrapper;
      address = crs_tb_mem_ids_pkg::trace_last.address;
      break;
    end
    crs_tb_mem_ids_pkg::trace_memory = -1;
  endtask

  // flip one or two bits of the word right after its write, at the negedge before any read can meet it
  task automatic queue_flip(int memory, int bits, int event_index, output queue_flip_t flip);
    int wrapper;
    int address;
    int array;
    int first;
    bit done;
    flip.bits = bits;
    flip.wrapper = -1;
    queue_wait_write(memory, event_index, wrapper, address);
    if (wrapper < 0) begin
      check_fail($sformatf("queue: memory %0d took no write of event %0d within %0d cycles", memory, event_index,
                           QUEUE_TIMEOUT));
      return;
    end
    array = crs_tb_mem_ids_pkg::flop_of_wrapper(wrapper);
    if (array < 0) begin
      check_fail($sformatf("queue: %s holds no single flop array", crs_tb_mem_ids_pkg::wrapper_path[wrapper]));
      return;
    end
    event_index = memory == 33 || memory == 34 ? queue_slot_event[memory - 33] : queue_readouts;
    crs_tb_mem_ids_pkg::target_wrapper = wrapper;
    crs_tb_mem_ids_pkg::target_address = address;
    crs_tb_mem_ids_pkg::target_reads = 0;
    crs_tb_mem_ids_pkg::target_writes = 0;
    first = $urandom_range(crs_tb_mem_ids_pkg::flop_width[array] - 1);
    crs_tb_mem_ids_pkg::flip_wrapper(wrapper, address, first, done);
    if (bits == 2)
      crs_tb_mem_ids_pkg::flip_wrapper(wrapper, address, (first + 1 + $urandom_range(crs_tb_mem_ids_pkg::flop_width[array] - 2)) %
                                       crs_tb_mem_ids_pkg::flop_width[array], done);
    flip.event_index = event_index;
    flip.wrapper = wrapper;
    flip.address = address;
    flip.logged = logged_address(crs_tb_mem_ids_pkg::wrapper_path[wrapper], address);
    flip.depth = crs_tb_mem_ids_pkg::flop_depth[array];
    flip.cycle = u0.cycle;
    $display("queue: %0d bits of word %0d (logged %0d) of %s at cycle %0d, event %0d", bits, address, flip.logged,
             crs_tb_mem_ids_pkg::wrapper_path[wrapper], flip.cycle, event_index);
    check(done, $sformatf("queue: flip of word %0d of %s not taken", address, crs_tb_mem_ids_pkg::wrapper_path[wrapper]));
  endtask

  // the word's user reads until it is rewritten, until its first read when told, or until the test stops following
  bit queue_follow_stop = 0;

  task automatic queue_follow(ref queue_flip_t flip, input bit until_read);
    flip.rewritten = 0;
    while (!flip.rewritten && !queue_follow_stop && !(until_read && crs_tb_mem_ids_pkg::target_reads != 0)) begin
      @(negedge clk);
      if (crs_tb_mem_ids_pkg::target_writes != 0) flip.rewritten = 1;
    end
    flip.reads = crs_tb_mem_ids_pkg::target_reads;
    flip.span = u0.cycle - flip.cycle;
    if (flip.rewritten || !until_read) crs_tb_mem_ids_pkg::target_wrapper = -1;
    $display("queue: word %0d read %0d times by its user in the %0d cycles until it was %s", flip.address, flip.reads,
             flip.span, flip.rewritten ? "rewritten" : until_read && flip.reads != 0 ? "read" : "last seen");
    check(flip.reads >= 1, $sformatf("queue: word %0d of %s %s %0d cycles after the flip without a user read",
                                     flip.address, crs_tb_mem_ids_pkg::wrapper_path[flip.wrapper],
                                     flip.rewritten ? "rewritten" : "still unread", flip.span));
  endtask

  queue_flip_t queue_second;
  queue_flip_t queue_allowed[$];
  int queue_missed_single = 0;
  int queue_missed_double = 0;
  longint unsigned queue_missed_span = 0;

  // scrub reads of one word in a span: every sweep reads it once, DEPTH x SCRUB_INTERVAL cycles apart, and up to
  // three saved credits can bring two reads closer by three intervals
  function automatic int queue_scrub_low(queue_flip_t flip, longint unsigned span);
    return int'(span / (longint'(flip.depth) * QUEUE_INTERVAL + 3 * QUEUE_INTERVAL));
  endfunction

  function automatic int queue_scrub_high(queue_flip_t flip, longint unsigned span);
    return int'(span / (longint'(flip.depth) * QUEUE_INTERVAL - 3 * QUEUE_INTERVAL)) + 1;
  endfunction

  // +memory names the queue by its memory identifier: 22, 29, 31, 32, 33 or 34
  task automatic test_queue_upset();
    int memory = 31;
    int pair = 420;
    longint unsigned next_impact;
    queue_flip_t one_bit;
    logic [31:0] corrected;
    logic [31:0] uncorrectable;
    logic [31:0] status;
    int ce_low;
    int ce_high;
    int ue_low;
    int ue_high;
    int logged_ce = 0;
    int logged_ue = 0;
    int flagged = 0;
    longint unsigned ue_span = 0;
    bit single_made;
    bit double_made;

    void'($value$plusargs("memory=%d", memory));
    void'($value$plusargs("pair=%d", pair));
    $display("queue: memory %0d, %0d events in pairs %0d frames apart, pairs %0d frames apart", memory, QUEUE_EVENTS,
             pair, QUEUE_SPACING);
    crs_tb_mem_ids_pkg::list_memories();

    bring_up(512, 128, 64);
    u0.set_holdoff(pair - 20);
    u0.commit_ok();
    u0.observed_flags = 1 << FLAG_WINDOW_UE;
    u_mem.aw_stall_percent = 55;
    u_mem.w_stall_percent = 80;
    u_mem.b_latency_max = 50;
    pop_errlog();
    errlog_entries.delete();
    errlog_overflow_seen = 0;
    u0.read_ok(CNT_CE, corrected);
    u0.read_ok(CNT_UE, uncorrectable);
    check(corrected == 0 && uncorrectable == 0,
          $sformatf("queue: CE %0d and UE %0d before any flip", corrected, uncorrectable));
    queue_readouts = 0;
    queue_slot_readouts = '{0, 0};
    queue_hwm_cycles = 0;
    for (int e = 1; e <= QUEUE_EVENTS; e++) begin
      u0.window_ue_expected[e] = 0;
      u0.ue_samples_by_event[e] = 0;
    end
    next_impact = u0.u_adc.frame + 200;
    // the second event of a pair triggers while the first holds slot 0, so both descriptor buffers are used
    for (int e = 0; e < QUEUE_EVENTS; e++)
      u0.u_adc.add_impact(next_impact + QUEUE_SPACING * (e / 2) + pair * (e % 2), 1500.0 + 500.0 * (e % 8), (5 * e) % 16, e % 4, 30.0,
                          6.0 + e % 10);

    // one bit flipped from event 3 on, two from event 6 on (a descriptor buffer word belongs to its slot's event);
    // a flip whose word is rewritten before any user read has failed a check and is made again on another word
    for (int attempt = 0; attempt < 4; attempt++) begin
      queue_flip(memory, 1, 3, one_bit);
      if (one_bit.wrapper < 0) break;
      queue_allowed.push_back(one_bit);
      queue_follow(one_bit, 1);
      if (one_bit.reads != 0) break;
      queue_missed_single++;
    end
    for (int attempt = 0; attempt < 4; attempt++) begin
      queue_flip(memory, 2, one_bit.event_index + 2, queue_second);
      if (queue_second.wrapper < 0) break;
      queue_allowed.push_back(queue_second);
      queue_follow(queue_second, 1);
      if (queue_second.reads != 0) break;
      queue_missed_double++;
      queue_missed_span += queue_second.span;
    end
    queue_follow_stop = 0;
    single_made = one_bit.wrapper >= 0 && one_bit.reads != 0;
    double_made = queue_second.wrapper >= 0 && queue_second.reads != 0;
    check(single_made && double_made,
          $sformatf("queue: flips made and read by their user: single %0b, double %0b, expected both", single_made,
                    double_made));
    if (double_made) begin
      u0.window_ue_expected[queue_second.event_index] = 1;
      // a transform or coder word may change any sample of the rebuilt window, a feature word none
      u0.ue_samples_by_event[queue_second.event_index] = memory == 22 || memory == 31 || memory == 32 ? -1 : 0;
      check(queue_second.event_index != one_bit.event_index,
            $sformatf("queue: both flips went to event %0d", queue_second.event_index));
      fork
        queue_follow(queue_second, 0);
      join_none
    end

    while (u0.u_adc.frame < next_impact + QUEUE_SPACING * QUEUE_EVENTS / 2 + 600) u0.wait_cycles(1024);
    u_mem.aw_stall_percent = 20;
    u_mem.w_stall_percent = 20;
    u_mem.b_latency_max = 12;
    finish();
    check_flagged_records();

    for (int position = 0; position < int'(u0.desc_prod_seen); position++) begin
      logic [63:0] word0 = memory_read(longint'(DESC_RING) + longint'(256 * (position % 16)));
      if (word0[16 + FLAG_WINDOW_UE]) flagged++;
    end
    $display("queue: %0d records, %0d flagged WINDOW_UE, %0d cycles above the high-water mark, readouts %0d and %0d",
             u0.desc_prod_seen, flagged, queue_hwm_cycles, queue_slot_readouts[0], queue_slot_readouts[1]);
    // a double flip rewritten unread may still have been found by the scrubber, and the specification does not
    // say whether that flags the event, so each such flip may add one flagged record
    check(flagged >= int'(double_made) && flagged <= int'(double_made) + queue_missed_double,
          $sformatf("queue: %0d records flagged WINDOW_UE, expected %0d to %0d", flagged, int'(double_made),
                    int'(double_made) + queue_missed_double));
    if (memory == 33 || memory == 34)
      check(queue_slot_readouts[memory - 33] >= 3,
            $sformatf("queue: %0d readouts in slot %0d, expected at least 3 for its descriptor buffer's flips",
                      queue_slot_readouts[memory - 33], memory - 33));
    check(int'(u0.desc_prod_seen) >= QUEUE_EVENTS - 2,
          $sformatf("queue: %0d records, expected at least %0d", u0.desc_prod_seen, QUEUE_EVENTS - 2));
    check(queue_hwm_cycles > 0, "queue: the payload FIFO never passed its high-water mark, so no backpressure");
    expect_counter(CNT_DROPS, "DROPS", 0);

    // CE: the first read corrects and writes back, and a second read before the write-back counts again
    // UE: every user read and every scrub read of the word until it is rewritten
    queue_follow_stop = 1;
    @(negedge clk);
    @(negedge clk);
    pop_errlog();
    u0.read_ok(CNT_CE, corrected);
    u0.read_ok(CNT_UE, uncorrectable);
    // bounds from the flips made: a missed attempt adds at most one count and its scrub reads
    if (double_made) ue_span = queue_second.rewritten ? queue_second.span : u0.cycle - queue_second.cycle;
    ce_low = int'(single_made);
    ce_high = 2 * int'(single_made) + queue_missed_single;
    ue_low = double_made ? queue_second.reads + queue_scrub_low(queue_second, ue_span) : 0;
    ue_high = (double_made ? queue_second.reads + queue_scrub_high(queue_second, ue_span) : 0) + queue_missed_double +
        (queue_missed_double != 0 ? queue_scrub_high(queue_second, queue_missed_span) : 0);
    $display("queue: CE %0d (%0d to %0d), UE %0d (%0d to %0d over %0d cycles), %0d log entries, overflow %0b",
             corrected, ce_low, ce_high, uncorrectable, ue_low, ue_high, ue_span, errlog_entries.size(),
             errlog_overflow_seen);
    check(int'(corrected) >= ce_low && int'(corrected) <= ce_high,
          $sformatf("queue: CE %0d after one single flip, expected %0d to %0d", corrected, ce_low, ce_high));
    check(int'(uncorrectable) >= ue_low && int'(uncorrectable) <= ue_high,
          $sformatf("queue: UE %0d after one double flip read %0d times by its user in %0d cycles, expected %0d to %0d",
                    uncorrectable, queue_second.reads, ue_span, ue_low, ue_high));

    // every entry names the memory and a flipped word, with the UE bit of its flip
    foreach (errlog_entries[i]) begin
      bit matched = 0;
      foreach (queue_allowed[k])
        if (errlog_entries[i].memory == memory && errlog_entries[i].address == queue_allowed[k].logged &&
            errlog_entries[i].uncorrectable == (queue_allowed[k].bits == 2))
          matched = 1;
      check(matched, $sformatf("queue: log entry memory %0d word %0d UE %0b matches no flip of memory %0d (last %0d and %0d)",
                               errlog_entries[i].memory, errlog_entries[i].address, errlog_entries[i].uncorrectable,
                               memory, one_bit.logged, queue_second.logged));
      if (errlog_entries[i].uncorrectable) logged_ue++;
      else logged_ce++;
    end
    check(errlog_overflow_seen || (logged_ce == int'(corrected) && logged_ue == int'(uncorrectable)),
          $sformatf("queue: %0d and %0d log entries for CE %0d and UE %0d", logged_ce, logged_ue, corrected,
                    uncorrectable));
    check(logged_ce >= int'(single_made) && logged_ue >= int'(double_made),
          $sformatf("queue: %0d and %0d log entries for the single and double flips made (%0b, %0b)", logged_ce,
                    logged_ue, single_made, double_made));
    u0.read_ok(REG_IRQ_STATUS, status);
    check((status[IRQ_CE] || !single_made) && (status[IRQ_UE] || !double_made),
          $sformatf("queue: IRQ_STATUS %08h, expected CE %0b and UE %0b", status, single_made, double_made));
  endtask

  `define CRS_QUEUE_TESTS `CRS_TEST(queue_upset)

  `define CRS_QUEUE_NAMES "queue_upset"
