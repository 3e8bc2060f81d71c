  // cases of the progress guard and event clear review, driven as in tb_top_guard.svh

`ifdef CRS_MEM_GUARD

  localparam int RV_DESC_COUNT = 16;

  logic [31:0] rv_ue_before;
  logic [31:0] rv_fix_before;
  int rv_fire_slots[$];
  longint unsigned rv_res_cycles[$];
  longint unsigned rv_rd_last_cycles[$];
  int rv_guard_drops = 0;
  int rv_vectors = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (u0.u_dut.u_tree.res_valid) rv_res_cycles.push_back(u0.cycle);
      if (u0.u_dut.u_capture.rd_valid && u0.u_dut.u_capture.rd_last) rv_rd_last_cycles.push_back(u0.cycle);
      if (u0.u_dut.u_record.guard_drop) rv_guard_drops++;
      if (u0.u_dut.u_feature.fv_valid && u0.u_dut.u_feature.fv_last) rv_vectors++;
    end
  end

  task automatic rv_bring_up();
    grd_bring_up();
    rv_fire_slots.delete();
    rv_res_cycles.delete();
    rv_rd_last_cycles.delete();
    rv_guard_drops = 0;

    // a first record, so that the cases below follow the hold-off of the commit and a published record
    grd_impact(60);
    wait_records(1, 200000);
    u0.read_ok(CNT_UE, rv_ue_before);
    u0.read_ok(CNT_TMR_FIX, rv_fix_before);
  endtask

  function automatic bit rv_contains(string text, string key);
    for (int i = 0; i + key.len() <= text.len(); i++)
      if (text.substr(i, i + key.len() - 1) == key) return 1;
    return 0;
  endfunction

  // lose the tree result of the event `skip` vectors on: the guard fires GUARD_CYCLES free bus cycles after its
  // last sample
  task automatic rv_lose_result(int source, int frames = 20, int skip = 0);
    longint unsigned start = u0.cycle;
    int vectors = rv_vectors;
    grd_impact(frames, source);
    while (rv_vectors <= vectors + skip && u0.cycle < start + 200000) @(posedge clk);
    check(rv_vectors > vectors + skip, "review: no vector of the held event within 200000 cycles");
    force u0.u_dut.u_tree.res_valid = 1'b0;
    u0.wait_cycles(2000);
    release u0.u_dut.u_tree.res_valid;
  endtask

  // lose the coder's payload of the next event from its word `cut` on
  task automatic rv_cut_payload(int source, int cut);
    longint unsigned mark = u0.cycle;
    longint unsigned words = grd_pay_words;
    grd_impact(20, source);
    while (grd_pay_words < words + cut) @(posedge clk);
    force u0.u_dut.u_rice.pay_valid = 1'b0;
    grd_wait(grd_last_rd_last, mark, 100000, "end of the held readout");
    u0.wait_cycles(2000);
    release u0.u_dut.u_rice.pay_valid;
  endtask

  // wait for the next guard fire and check its time against the last readout's end
  task automatic rv_wait_fire(int slot, bit timed = 1);
    int count = grd_clears.size();
    grd_wait_clear(count + 1, GRD_CYCLES + 30000);
    if (grd_clears.size() <= count) return;
    if (timed) grd_check_fire_time(count);
    rv_fire_slots.push_back(slot);
  endtask

  // the published records still in the ring: flags, start and length read back from the descriptors
  task automatic rv_check_spans(int gaps_allowed, output int aborted, output int position_aborted[$]);
    int count = int'(u0.desc_prod_seen);
    int first = count > RV_DESC_COUNT ? count - RV_DESC_COUNT : 0;
    logic [63:0] first_word4 = memory_read(longint'(DESC_RING) + 256 * (first % RV_DESC_COUNT) + 32);
    logic [31:0] next_start = first == 0 ? 32'h0 : first_word4[31:0];
    int gaps = 0;
    aborted = 0;
    position_aborted.delete();
    for (int position = first; position < count; position++) begin
      logic [63:0] word0 = memory_read(longint'(DESC_RING) + 256 * (position % RV_DESC_COUNT));
      logic [63:0] word4 = memory_read(longint'(DESC_RING) + 256 * (position % RV_DESC_COUNT) + 32);
      if (word4[31:0] != next_start) begin
        gaps++;
        check(gaps <= gaps_allowed && 32'(word4[31:0] - next_start) < 32'h8000_0000,
              $sformatf("review: record %0d (event %0d) starts at %0d, the previous record ends at %0d", position,
                        word0[63:32], word4[31:0], next_start));
      end
      next_start = word4[31:0] + word4[63:32];
      if (word0[16+FLAG_ABORTED]) begin
        aborted++;
        position_aborted.push_back(position % RV_DESC_COUNT);
        $display("review: record %0d event %0d ABORTED, flags %04h, start %0d, length %0d", position, word0[63:32],
                 word0[31:16], word4[31:0], word4[63:32]);
      end
    end
    check(next_start == u0.pay_ptr_seen,
          $sformatf("review: records end at byte %0d, %0d payload bytes written on the bus", next_start,
                    u0.pay_ptr_seen));
  endtask

  // the error log holds exactly one UE entry with ID 60 per fire, with its slot, and nothing else
  task automatic rv_check_log(int extra_guard_entries = 0);
    logic [31:0] status;
    logic [31:0] entry;
    int expected[$] = rv_fire_slots;
    int guard_entries = 0;
    u0.read_ok(REG_ERRLOG_STATUS, status);
    check(!status[8], $sformatf("review: ERRLOG_STATUS %08h with OVERFLOW", status));
    repeat (int'(status[4:0])) begin
      u0.read_ok(REG_ERRLOG_ENTRY, entry);
      $display("review: log entry ID %0d address %0d UE %0b", entry[21:16], entry[15:0], entry[30]);
      if (entry[31] && entry[21:16] == GRD_MEM_ID && entry[30]) begin
        int found[$] = expected.find_first_index(slot) with (slot == int'(entry[15:0]));
        guard_entries++;
        if (found.size() > 0) expected.delete(found[0]);
        else check(extra_guard_entries > 0, $sformatf("review: guard entry for slot %0d, no fire of that slot left",
                                                      entry[15:0]));
      end else begin
        check_fail($sformatf("review: log entry %08h, only the guard's entries (ID %0d) are expected", entry,
                             GRD_MEM_ID));
      end
      u0.queue_write(REG_CMD, 32'h8);
      u0.flush();
    end
    check(guard_entries == rv_fire_slots.size() + extra_guard_entries,
          $sformatf("review: %0d guard entries, expected %0d", guard_entries,
                    rv_fire_slots.size() + extra_guard_entries));
  endtask

  task automatic rv_check_ue(int low, int high);
    logic [31:0] ue;
    u0.read_ok(CNT_UE, ue);
    check(int'(ue - rv_ue_before) >= low && int'(ue - rv_ue_before) <= high,
          $sformatf("review: UE went up by %0d, expected %0d to %0d", ue - rv_ue_before, low, high));
  endtask

  // normal events after the cases, each compared with the model by the consumer
  task automatic rv_tail(int count = 3);
    for (int i = 0; i < count; i++) grd_impact(400 + 300 * i, (5 * i + 2) % 16);
    u0.wait_frames(400 + 300 * count + 400);
    finish();
  endtask

  task automatic rv_report(string name, int aborted, int expected_aborted);
    check(aborted == expected_aborted && int'(u0.records_aborted) == expected_aborted,
          $sformatf("%s: %0d ABORTED records in the ring, %0d checked, expected %0d", name, aborted,
                    u0.records_aborted, expected_aborted));
    $display("%s: %0d records, %0d ABORTED, %0d clears, %0d guard drops", name, u0.records_checked_since_reset(),
             u0.records_aborted, grd_clears.size(), rv_guard_drops);
  endtask

  // G4: a payload cut after 1, 37 and 200 words; each ended record carries its own exact start and length
  task automatic test_clear_span();
    int cuts[3] = '{1, 37, 200};
    int aborted;
    int positions[$];
    rv_bring_up();
    foreach (cuts[i]) begin
      rv_cut_payload(3 + 4 * i, cuts[i]);
      rv_wait_fire(grd_readout_slot);
      grd_impact(300, 9 + i);
      u0.wait_frames(700);
    end
    rv_tail();
    rv_check_spans(0, aborted, positions);
    foreach (positions[i]) begin
      logic [63:0] word0 = memory_read(longint'(DESC_RING) + 256 * positions[i]);
      check(word0[16+FLAG_TRUNCATED], $sformatf("clear_span: ABORTED record %0d with a cut payload not TRUNCATED",
                                                positions[i]));
    end
    check(grd_clears.size() == 3, $sformatf("clear_span: %0d clears for three fires", grd_clears.size()));
    rv_check_ue(3, 3);
    rv_check_log();
    rv_report("clear_span", aborted, 3);
  endtask

  // G5: clears while payload bursts are outstanding on the bus: each abort follows a payload burst's address
  // handshake, whose response comes 20 or more cycles later, so the clear meets it still in flight
  task automatic test_clear_planned();
    int cuts[4] = '{12, 40, 90, 170};
    int aborted;
    int positions[$];
    int waiting = 0;
    rv_bring_up();
    u0.aborted_payload_exact = 1;
    for (int i = 0; i < 4; i++) begin
      longint unsigned words = grd_pay_words;
      int clears = grd_clears.size();
      bit taken = 0;
      u_mem.aw_stall_percent = 85;
      u_mem.w_stall_percent = 50;
      u_mem.b_latency_min = 20;
      u_mem.b_latency_max = 80;
      grd_impact(30, 1 + 4 * i);
      while (grd_pay_words < words + cuts[i]) @(posedge clk);
      repeat (20000) begin
        @(posedge clk);
        if (m_axi_awvalid && m_axi_awready && m_axi_awaddr >= PAY_RING) begin
          taken = 1;
          break;
        end
      end
      check(taken, $sformatf("clear_planned: no payload burst after %0d payload words", cuts[i]));
      grd_abort_pulse(i % 2);
      while (grd_clears.size() == clears) @(posedge clk);
      if (grd_payload_at_clear[clears] > 0) waiting++;
      $display("clear_planned: abort after %0d payload words, %0d payload bursts outstanding at the clear", cuts[i],
               grd_payload_at_clear[clears]);
      u0.wait_frames(200);
      u_mem.aw_stall_percent = 0;
      u_mem.w_stall_percent = 0;
      u_mem.b_latency_min = 1;
      u_mem.b_latency_max = 4;
      u0.wait_frames(400);
    end
    rv_tail();
    rv_check_spans(0, aborted, positions);
    check(waiting == 4, $sformatf("clear_planned: %0d of four clears met an outstanding payload burst", waiting));
    check(grd_clears.size() == 4, $sformatf("clear_planned: %0d clears for four aborts", grd_clears.size()));
    // the aborts are forced on the units' ports, which make no report of their own
    rv_check_ue(0, 0);
    rv_check_log();
    rv_report("clear_planned", aborted, 4);
  endtask

  // G6: a clear with payload responses outstanding, one of them SLVERR, then a clear whose descriptor gets SLVERR
  task automatic test_clear_axi_pending();
    int aborted;
    int positions[$];
    longint unsigned error_address = 0;
    logic [31:0] value;
    rv_bring_up();
    u0.aborted_payload_exact = 1;

    // a late SLVERR on a payload burst of the ended event flags its record PAYLOAD_ERR
    begin
      longint unsigned words = grd_pay_words;
      u_mem.b_latency_min = 300;
      u_mem.b_latency_max = 400;
      grd_impact(30, 6);
      while (grd_pay_words < words + 50) @(posedge clk);
      // the next payload burst starts at the byte count the bus has reached
      error_address = longint'(PAY_RING) + longint'(u0.pay_ptr_seen) % (16 * 4096);
      u_mem.inject_address(error_address, error_address, RESP_SLVERR, 1);
      begin
        logic [31:0] reached = u0.pay_ptr_seen;
        while (u0.pay_ptr_seen == reached) @(posedge clk);
      end
      u0.wait_cycles(4);
      grd_abort_pulse(1);
      $display("clear_axi_pending: abort with %0d bursts outstanding, SLVERR due for the burst at %h",
               grd_outstanding, error_address);
      check(grd_outstanding > 0, "clear_axi_pending: no burst outstanding at the clear");
      u0.wait_frames(600);
      u_mem.b_latency_min = 1;
      u_mem.b_latency_max = 4;
    end

    // a descriptor SLVERR on the next ended event makes it a DROP_DESC_ERR
    begin
      longint unsigned words = grd_pay_words;
      longint unsigned slot_address;
      grd_impact(30, 10);
      while (grd_pay_words < words + 60) @(posedge clk);
      slot_address = longint'(DESC_RING) + 256 * longint'(u0.desc_prod_seen % RV_DESC_COUNT);
      u_mem.inject_address(slot_address, slot_address + 255, RESP_SLVERR, 1);
      grd_abort_pulse(0);
      u0.wait_frames(600);
    end

    rv_tail();
    rv_check_spans(1, aborted, positions);
    foreach (positions[i]) begin
      logic [63:0] word0 = memory_read(longint'(DESC_RING) + 256 * positions[i]);
      check(word0[16+FLAG_PAYLOAD_ERR], $sformatf("clear_axi_pending: ABORTED record %0d (event %0d) flags %04h, %s",
                                                  positions[i], word0[63:32], word0[31:16],
                                                  "expected PAYLOAD_ERR from its late SLVERR"));
    end
    expect_counter(CNT_PAYLOAD_ERR, "PAYLOAD_ERR after one injected payload SLVERR", 1);
    expect_counter(CNT_DROP_DESC_ERR, "DROP_DESC_ERR after one injected descriptor SLVERR", 1);
    check(grd_clears.size() == 2, $sformatf("clear_axi_pending: %0d clears for two aborts", grd_clears.size()));
    u0.read_ok(REG_AXI_ERR_INFO, value);
    check(value[2] == 1 && value[1:0] == RESP_SLVERR,
          $sformatf("clear_axi_pending: AXI_ERR_INFO %08h, expected the descriptor SLVERR last", value));
    rv_check_ue(0, 0);
    rv_check_log();
    rv_report("clear_axi_pending", aborted, 1);
  endtask

  // G8: every bit of the clear word and the guard word flipped in one copy while events run, and the guard
  // word flipped while it counts towards a fire. No clear or drop may come of a flip, and the fire comes once.
  task automatic test_clear_flip();
    int words[$];
    int flips = 0;
    int stale = 0;
    int aborted;
    int positions[$];
    logic [31:0] fixes;
    group_tmr_copies();
    foreach (tmr_words[w]) begin
      string path = tmr_words[w].path;
      if (rv_contains(path, "u_record.u_clear_word") || rv_contains(path, "u_record.u_guard_word"))
        words.push_back(w);
    end
    check(words.size() == 2, $sformatf("clear_flip: %0d of the two record writer words found", words.size()));
    foreach (words[i]) $display("clear_flip: %s, %0d bits with parity", tmr_words[words[i]].path,
                                tmr_words[words[i]].width);
    rv_bring_up();
    if (words.size() == 0) return;

    // one bit of one copy at a random cycle of each event, every bit of both words in turn
    foreach (words[i]) begin
      int word = words[i];
      for (int position = 0; position < tmr_words[word].width; position += 3) begin
        longint unsigned mark = grd_trig_cycles.size();
        grd_impact(30, (position + 5 * i) % 16);
        while (grd_trig_cycles.size() == mark) @(posedge clk);
        for (int step = 0; step < 3 && position + step < tmr_words[word].width; step++) begin
          bit refreshed;
          u0.wait_cycles($urandom_range(3000, 200));
          flip_tmr_copy(word, $urandom_range(2), position + step, refreshed);
          flips++;
          if (!refreshed) stale++;
        end
        u0.wait_frames(500);
      end
    end

    // the guard word flipped every 700 cycles while it counts towards the fire of a lost result
    rv_lose_result(12);
    begin
      int guard_word = words[0];
      foreach (words[i]) if (rv_contains(tmr_words[words[i]].path, "u_guard_word")) guard_word = words[i];
      while (grd_clears.size() == 0 && u0.cycle < grd_last_rd_last + GRD_CYCLES + 20000) begin
        bit refreshed;
        u0.wait_cycles(700);
        if (grd_clears.size() != 0) break;
        flip_tmr_copy(guard_word, $urandom_range(2), $urandom_range(tmr_words[guard_word].width - 1), refreshed);
        flips++;
        if (!refreshed) stale++;
      end
    end
    check(grd_clears.size() == 1, $sformatf("clear_flip: %0d clears before the lost result's fire", grd_clears.size()));
    if (grd_clears.size() == 1) begin
      grd_check_fire_time(0);
      rv_fire_slots.push_back(grd_readout_slot);
    end
    u0.wait_frames(600);

    rv_tail();
    rv_check_spans(0, aborted, positions);
    u0.read_ok(CNT_TMR_FIX, fixes);
    check(int'(fixes - rv_fix_before) == flips,
          $sformatf("clear_flip: TMR_FIX went up by %0d for %0d flips", fixes - rv_fix_before, flips));
    check(stale == 0, $sformatf("clear_flip: %0d flips left the copies unequal four cycles later", stale));
    check(grd_clears.size() == 1, $sformatf("clear_flip: %0d clears, expected the one fire", grd_clears.size()));
    check(rv_guard_drops == 0, $sformatf("clear_flip: %0d guard drops", rv_guard_drops));
    rv_check_ue(1, 1);
    rv_check_log();
    rv_report("clear_flip", aborted, 1);
    $display("clear_flip: %0d flips, TMR_FIX %0d", flips, fixes - rv_fix_before);
  endtask

  // G10: a fire with a second event queued behind a held schedule, with the ended slot 0 and then slot 1. The
  // readout queue is formed again at the clear, so every trigger is started exactly once and read after the settle.
  task automatic test_clear_queue();
    int aborted;
    int positions[$];
    rv_bring_up();
    for (int round = 0; round < 2; round++) begin
      int count = grd_clears.size();
      int starts;
      // in the second round an event still held in slot 0 makes the lost result's event take slot 1
      if (round == 1) grd_impact(20, 14);
      rv_lose_result(4 + round, round == 1 ? 300 : 20, round);
      while (u0.cycle < grd_last_rd_last + GRD_CYCLES - 1200) @(posedge clk);
      force u0.u_dut.u_capture.sched_idle = 1'b0;
      grd_impact(10, 11 - round);
      starts = grd_ev_starts.size();
      rv_wait_fire(grd_readout_slot);
      u0.wait_cycles(8);
      release u0.u_dut.u_capture.sched_idle;
      if (grd_clears.size() <= count) return;
      check(grd_queued_at_clear[count] == 1 && !grd_reading_at_clear[count],
            $sformatf("clear_queue: round %0d had %0d events queued and the readout %s at the clear", round,
                      grd_queued_at_clear[count], grd_reading_at_clear[count] ? "running" : "idle"));
      grd_wait(grd_last_ev_start, grd_clears[count], 20000, "readout of the queued event");
      check(grd_last_ev_start >= grd_clears[count] + GRD_SETTLE,
            $sformatf("clear_queue: queued event started %0d cycles after the clear, expected at least %0d",
                      grd_last_ev_start - grd_clears[count], GRD_SETTLE));
      u0.wait_frames(700);
      check(grd_ev_starts.size() == starts + 1,
            $sformatf("clear_queue: round %0d, %0d readouts started after the clear, expected 1", round,
                      grd_ev_starts.size() - starts));
    end
    rv_tail();
    rv_check_spans(0, aborted, positions);
    check(grd_ev_starts.size() == grd_trig_cycles.size(),
          $sformatf("clear_queue: %0d readouts started for %0d triggers", grd_ev_starts.size(), grd_trig_cycles.size()));
    check(rv_fire_slots.size() == 2 && rv_fire_slots[0] != rv_fire_slots[1],
          $sformatf("clear_queue: the fires ended slots %p, expected slot 0 and slot 1", rv_fire_slots));
    rv_check_ue(2, 2);
    rv_check_log();
    rv_report("clear_queue", aborted, 2);
  endtask

  // G12: slot 0 first holds a complete event, then an event whose whole vector is lost and one whose result is
  // lost. The ended records carry what arrived and 0 for the rest, never the older event's fields. The vector is
  // held away from before its first entry, because a vector cut in its middle trips the feature checker.
  task automatic test_clear_desc_fields();
    int aborted;
    int positions[$];
    int stops[2] = '{0, 64};
    rv_bring_up();
    for (int round = 0; round < 2; round++) begin
      longint unsigned mark = u0.cycle;
      grd_impact(20, 3 + 6 * round);
      if (stops[round] < 64) begin
        grd_wait(grd_last_ev_start, mark, 100000, "readout of the held event");
        force u0.u_dut.u_feature.fv_valid = 1'b0;
        grd_wait(grd_last_rd_last, mark, 100000, "end of the held readout");
        u0.wait_cycles(3000);
        release u0.u_dut.u_feature.fv_valid;
      end else begin
        grd_wait(grd_fv_last, mark, 100000, "vector of the held event");
        force u0.u_dut.u_tree.res_valid = 1'b0;
        u0.wait_cycles(2000);
        release u0.u_dut.u_tree.res_valid;
      end
      rv_wait_fire(grd_readout_slot);
      u0.wait_frames(700);
      // a complete event in the same slot between the cases
      grd_impact(20, 7 + round);
      u0.wait_frames(900);
    end
    rv_tail();
    rv_check_spans(0, aborted, positions);
    foreach (positions[i]) begin
      logic [63:0] desc[32];
      int stop = i < 2 ? stops[i] : 64;
      for (int k = 0; k < 32; k++) desc[k] = memory_read(longint'(DESC_RING) + 256 * positions[i] + 8 * k);
      check(desc[3][47:24] == 0 && desc[6] == 0 && desc[7] == 0 && desc[8] == 0 && desc[9] == 0,
            $sformatf("clear_desc_fields: ABORTED record %0d with no result carries margin %0h, scores %h %h %h %h",
                      positions[i], desc[3][47:24], desc[6], desc[7], desc[8], desc[9]));
      // feature words past the ones that arrived are 0
      for (int k = 10 + (stop + 3) / 4; k < 26; k++)
        check(desc[k] == 0, $sformatf("clear_desc_fields: ABORTED record %0d word %0d = %h after %0d features",
                                      positions[i], k, desc[k], stop));
    end
    check(grd_clears.size() == 2, $sformatf("clear_desc_fields: %0d clears for two fires", grd_clears.size()));
    rv_check_ue(2, 2);
    rv_check_log();
    rv_report("clear_desc_fields", aborted, 2);
  endtask

  // G7: the oldest event's descriptor held on the bus for longer than GUARD_CYCLES, by a W stall and then by a
  // late response, while the next event is read out. Neither event may be ended.
  task automatic test_guard_streaming();
    int aborted;
    int positions[$];
    rv_bring_up();
    for (int round = 0; round < 2; round++) begin
      longint unsigned records = u0.desc_prod_seen;
      grd_impact(20, 2 + round);
      grd_impact(300, 8 + round);
      while (!(m_axi_awvalid && m_axi_awaddr >= DESC_RING && m_axi_awaddr < PAY_RING)) @(posedge clk);
      if (round == 0) begin
        u_mem.w_stall_percent = 100;
        u0.wait_cycles(GRD_CYCLES + 4000);
        u_mem.w_stall_percent = 0;
      end else begin
        u_mem.b_latency_min = GRD_CYCLES + 2000;
        u_mem.b_latency_max = GRD_CYCLES + 2000;
        u0.wait_cycles(200);
        u_mem.b_latency_min = 1;
        u_mem.b_latency_max = 4;
        u0.wait_cycles(GRD_CYCLES + 4000);
      end
      $display("guard_streaming: round %0d, descriptor held from cycle %0d", round, u0.cycle);
      u0.wait_frames(900);
      check(u0.desc_prod_seen >= records + 2,
            $sformatf("guard_streaming: round %0d published %0d records, expected 2", round,
                      u0.desc_prod_seen - records));
    end
    rv_tail();
    rv_check_spans(0, aborted, positions);
    check(grd_clears.size() == 0, $sformatf("guard_streaming: %0d clears with no upset", grd_clears.size()));
    rv_check_ue(0, 0);
    rv_check_log();
    rv_report("guard_streaming", aborted, 0);
  endtask

  // G9: a fire in slot 0, a normal event in slot 0, then a second fire in slot 0. The count and the fired bit
  // start again with the slot's next event, so the normal one is exact and the second loss fires once more.
  task automatic test_guard_slot_reuse();
    int aborted;
    int positions[$];
    rv_bring_up();
    for (int round = 0; round < 2; round++) begin
      rv_lose_result(3 + 5 * round);
      rv_wait_fire(grd_readout_slot);
      u0.wait_frames(300);
      grd_impact(30, 6 + round);
      u0.wait_frames(GRD_W + 256 + 200);
      u0.wait_cycles(GRD_CYCLES + 2000);
      check(grd_clears.size() == round + 1,
            $sformatf("guard_slot_reuse: %0d clears after the normal event of round %0d", grd_clears.size(), round));
    end
    rv_tail();
    rv_check_spans(0, aborted, positions);
    check(rv_fire_slots.size() == 2 && rv_fire_slots[0] == 0 && rv_fire_slots[1] == 0,
          $sformatf("guard_slot_reuse: the fires ended slots %p, expected slot 0 twice", rv_fire_slots));
    check(grd_clears.size() == 2, $sformatf("guard_slot_reuse: %0d clears for two lost results", grd_clears.size()));
    rv_check_ue(2, 2);
    rv_check_log();
    rv_report("guard_slot_reuse", aborted, 2);
  endtask

  // G11: no slot holds a reservation when the guard fires, because the schedule is held busy from before the
  // trigger. The clear comes after GUARD_FRAMES frames, then GUARD_REARM cycles, then the drop with a second entry.
  task automatic test_guard_noreserve();
    int aborted;
    int positions[$];
    logic [31:0] drops_before;
    logic [31:0] drops_after;
    int slot;
    rv_bring_up();
    u0.read_ok(CNT_DROP_DESC, drops_before);
    u0.set_irq_enable(32'h1 << IRQ_DROP);
    u0.clear_irq(32'h3FFF);
    u0.flush();
    u0.track_drop_desc = 1;

    force u0.u_dut.u_capture.sched_idle = 1'b0;
    begin
      longint unsigned mark = grd_trig_cycles.size();
      grd_impact(20, 9);
      while (grd_trig_cycles.size() == mark) @(posedge clk);
      // both slots are free, so the trigger takes slot 0
      slot = 0;
    end
    grd_wait_clear(1, 100000);
    if (grd_clears.size() > 0) begin
      longint unsigned start = u0.cycle;
      check(!grd_reading_at_clear[0], "guard_noreserve: a readout ran at the clear");
      while (rv_guard_drops == 0 && u0.cycle < start + 2000) @(posedge clk);
      check(rv_guard_drops == 1, $sformatf("guard_noreserve: %0d guard drops within 2000 cycles of the clear",
                                           rv_guard_drops));
      $display("guard_noreserve: clear at cycle %0d, drop %0d cycles later", grd_clears[0], u0.cycle - grd_clears[0]);
      check(u0.cycle - grd_clears[0] >= 96, $sformatf("guard_noreserve: drop %0d cycles after the clear, expected %0d or more",
                                                      u0.cycle - grd_clears[0], 96));
    end
    u0.wait_cycles(8);
    release u0.u_dut.u_capture.sched_idle;
    rv_fire_slots.push_back(slot);
    u0.wait_frames(200);
    u0.track_drop_desc = 0;
    u0.set_irq_enable(32'h3FFF);
    u0.flush();

    rv_tail();
    rv_check_spans(0, aborted, positions);
    u0.read_ok(CNT_DROP_DESC, drops_after);
    check(drops_after - drops_before == 1, $sformatf("guard_noreserve: DROP_DESC went up by %0d, expected 1",
                                                     drops_after - drops_before));
    check(grd_ev_starts.size() + 1 == grd_trig_cycles.size(),
          $sformatf("guard_noreserve: %0d readouts started for %0d triggers, one dropped", grd_ev_starts.size(),
                    grd_trig_cycles.size()));
    // the fire counts UE, the second entry after the short count may count again
    rv_check_ue(1, 2);
    rv_check_log(1);
    rv_report("guard_noreserve", aborted, 0);
  endtask

  // G14: the oldest event loses its result, and the next event is complete (payload, vector and result in)
  // when the guard fires. Only the oldest is ended, and the complete one is written exact after it.
  task automatic test_guard_complete();
    int aborted;
    int positions[$];
    int results;
    int slot;
    longint unsigned rd_last_oldest;
    rv_bring_up();
    begin
      longint unsigned mark = u0.cycle;
      int vectors = rv_vectors;
      grd_impact(20, 5);
      grd_impact(300, 12);
      while (rv_vectors == vectors && u0.cycle < mark + 200000) @(posedge clk);
      // held until the second event's vector has ended, so only the oldest event's result is lost
      force u0.u_dut.u_tree.res_valid = 1'b0;
      while (rv_vectors < vectors + 2 && u0.cycle < mark + 200000) @(posedge clk);
      release u0.u_dut.u_tree.res_valid;
      results = rv_res_cycles.size();
      // the ring was idle, so the oldest event took slot 0
      slot = 0;
    end
    // the second event's readout ended after the oldest one's, so the fire is timed from the oldest one's end
    rd_last_oldest = rv_rd_last_cycles.size() >= 2 ? rv_rd_last_cycles[rv_rd_last_cycles.size() - 2] : 0;
    rv_wait_fire(slot, 0);
    if (grd_clears.size() > 0)
      check(grd_clears[0] >= rd_last_oldest + GRD_CYCLES - 8 && grd_clears[0] <= rd_last_oldest + GRD_CYCLES + 20000,
            $sformatf("guard_complete: clear %0d cycles after the oldest event's last sample, expected %0d free cycles",
                      grd_clears[0] - rd_last_oldest, GRD_CYCLES));
    check(grd_clears.size() == 1 && rv_res_cycles.size() == results + 1 && rv_res_cycles[$] < grd_clears[0] &&
          grd_last_rd_last < grd_clears[0] && grd_pay_words > 0 && grd_last_pay_valid < grd_clears[0],
          $sformatf("guard_complete: the second event was not complete at the clear (results %0d, last at %0d)",
                    rv_res_cycles.size() - results, rv_res_cycles.size() > 0 ? rv_res_cycles[$] : 0));
    u0.wait_frames(600);
    rv_tail();
    rv_check_spans(0, aborted, positions);
    check(grd_clears.size() == 1, $sformatf("guard_complete: %0d clears for one lost result", grd_clears.size()));
    rv_check_ue(1, 1);
    rv_check_log();
    rv_report("guard_complete", aborted, 1);
  endtask

`else

  task automatic rv_missing();
    check_fail("review: the RTL has no progress guard (CRS_MEM_GUARD is not defined), so there is nothing to drive");
  endtask
  task automatic test_clear_span(); rv_missing(); endtask
  task automatic test_clear_planned(); rv_missing(); endtask
  task automatic test_clear_axi_pending(); rv_missing(); endtask
  task automatic test_clear_flip(); rv_missing(); endtask
  task automatic test_clear_queue(); rv_missing(); endtask
  task automatic test_clear_desc_fields(); rv_missing(); endtask
  task automatic test_guard_streaming(); rv_missing(); endtask
  task automatic test_guard_slot_reuse(); rv_missing(); endtask
  task automatic test_guard_noreserve(); rv_missing(); endtask
  task automatic test_guard_complete(); rv_missing(); endtask

`endif

  `define CRS_REVIEW_TESTS \
    `CRS_TEST(clear_span) \
    `CRS_TEST(clear_planned) \
    `CRS_TEST(clear_axi_pending) \
    `CRS_TEST(clear_flip) \
    `CRS_TEST(clear_queue) \
    `CRS_TEST(clear_desc_fields) \
    `CRS_TEST(guard_streaming) \
    `CRS_TEST(guard_slot_reuse) \
    `CRS_TEST(guard_noreserve) \
    `CRS_TEST(guard_complete)

  `define CRS_REVIEW_NAMES {"clear_span clear_planned clear_axi_pending clear_flip clear_queue clear_desc_fields ", \
                            "guard_streaming guard_slot_reuse guard_noreserve guard_complete"}
