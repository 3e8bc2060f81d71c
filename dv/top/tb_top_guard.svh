  // progress guard and event clear, driven by holding a unit's output away with a force

  localparam int GRD_CYCLES = 8192;
  localparam int GRD_SETTLE = 32;
  localparam int GRD_MEM_ID = 60;
  // the block as these tests run it: W 256, P 128, hold-off 264 frames
  localparam int GRD_W = 256;
  localparam int GRD_P = 128;

`ifdef CRS_MEM_GUARD

  // what the monitors saw of the readout, the vector, the result, the payload and the clear
  longint unsigned grd_clears[$];
  int grd_clear_slots[$];
  longint unsigned grd_last_rd_last = 0;
  int grd_readout_slot = -1;
  bit grd_reading = 0;
  longint unsigned grd_ev_starts[$];
  longint unsigned grd_last_ev_start = 0;
  longint unsigned grd_trig_cycles[$];
  longint unsigned grd_fv_last = 0;
  longint unsigned grd_res_valid = 0;
  longint unsigned grd_pay_words = 0;
  longint unsigned grd_last_pay_valid = 0;
  // AXI cycles that the guard does not count, from the last rd_last on
  longint unsigned grd_held = 0;
  int grd_outstanding = 0;
  // at each clear: the readout's state and the triggers taken but not started
  bit grd_reading_at_clear[$];
  int grd_queued_at_clear[$];
  // payload bursts whose address has left and whose response has not come, in bus order, and at each clear the
  // payload bursts outstanding or held at the address channel
  bit grd_aw_payload[$];
  int grd_payload_at_clear[$];
  int grd_late_valids = 0;
  bit grd_clear_seen_last = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      grd_outstanding = 0;
      grd_aw_payload.delete();
      grd_reading = 0;
    end else begin
      // evaluated every cycle, so not an initialised declaration
      if ((m_axi_awvalid && !m_axi_awready) || (m_axi_wvalid && !m_axi_wready) || grd_outstanding != 0) grd_held++;
      if (m_axi_awvalid && m_axi_awready) grd_outstanding++;
      if (m_axi_bvalid && m_axi_bready) grd_outstanding--;
      if (m_axi_awvalid && m_axi_awready) grd_aw_payload.push_back(m_axi_awaddr >= PAY_RING);
      if (m_axi_bvalid && m_axi_bready && grd_aw_payload.size() > 0) void'(grd_aw_payload.pop_front());

      // no valid from a cleared unit in the cycle after the clear
      if (grd_clear_seen_last &&
          (u0.u_dut.u_capture.rd_valid || u0.u_dut.u_rice.pay_valid || u0.u_dut.u_feature.fv_valid ||
           u0.u_dut.u_tree.res_valid)) begin
        grd_late_valids++;
        check_fail($sformatf("guard: valid in the cycle after event_clear at cycle %0d (rd %0b pay %0b fv %0b res %0b)",
                             u0.cycle, u0.u_dut.u_capture.rd_valid, u0.u_dut.u_rice.pay_valid,
                             u0.u_dut.u_feature.fv_valid, u0.u_dut.u_tree.res_valid));
      end
      grd_clear_seen_last = u0.u_dut.u_record.event_clear;

      if (u0.u_dut.u_record.event_clear) begin
        grd_clears.push_back(u0.cycle);
        grd_reading_at_clear.push_back(grd_reading);
        grd_queued_at_clear.push_back(grd_trig_cycles.size() - grd_ev_starts.size());
        begin
          int payload = int'(m_axi_awvalid && !m_axi_awready && m_axi_awaddr >= PAY_RING);
          foreach (grd_aw_payload[i]) payload += int'(grd_aw_payload[i]);
          grd_payload_at_clear.push_back(payload);
        end
        $display("guard: event_clear at cycle %0d, %0d cycles after the last rd_last (%0d of them held on AXI), readout %s, %0d taken not started",
                 u0.cycle, u0.cycle - grd_last_rd_last, grd_held, grd_reading ? "running" : "idle",
                 grd_trig_cycles.size() - grd_ev_starts.size());
      end
      if (u0.u_dut.u_capture.trig_valid) grd_trig_cycles.push_back(u0.cycle);
      if (u0.u_dut.u_capture.ev_start) begin
        grd_ev_starts.push_back(u0.cycle);
        grd_last_ev_start = u0.cycle;
        grd_readout_slot = int'(u0.u_dut.u_capture.ev_slot);
        grd_reading = 1;
      end
      if (u0.u_dut.u_capture.rd_valid && u0.u_dut.u_capture.rd_last) begin
        grd_last_rd_last = u0.cycle;
        grd_reading = 0;
        grd_held = 0;
      end
      if (u0.u_dut.u_feature.fv_valid && u0.u_dut.u_feature.fv_last) grd_fv_last = u0.cycle;
      if (u0.u_dut.u_tree.res_valid) grd_res_valid = u0.cycle;
      if (u0.u_dut.u_rice.pay_valid) begin
        grd_pay_words++;
        grd_last_pay_valid = u0.cycle;
      end
    end
  end

  task automatic grd_bring_up();
    bring_up(GRD_W, GRD_P, 16);
    u0.set_holdoff(GRD_W + 8);
    u0.commit_ok();
    u0.observed_flags = CRS_ABORTED_FLAG;
    u_mem.aw_stall_percent = 0;
    u_mem.w_stall_percent = 0;
    u_mem.b_latency_min = 1;
    u_mem.b_latency_max = 4;
    grd_clears.delete();
    grd_reading_at_clear.delete();
    grd_queued_at_clear.delete();
    grd_payload_at_clear.delete();
    grd_ev_starts.delete();
    grd_trig_cycles.delete();
  endtask

  function automatic void grd_impact(int frames, int source = 3);
    u0.u_adc.add_impact(u0.u_adc.frame + frames, 2500.0, source, 2, 30.0, 10.0);
  endfunction

  task automatic grd_wait(ref longint unsigned seen, input longint unsigned after, input int timeout, string what);
    longint unsigned start = u0.cycle;
    while (seen <= after) begin
      @(posedge clk);
      if (u0.cycle > start + timeout) begin
        check_fail($sformatf("guard: no %s within %0d cycles", what, timeout));
        return;
      end
    end
  endtask

  task automatic grd_wait_clear(int count, int timeout);
    longint unsigned start = u0.cycle;
    while (grd_clears.size() < count && u0.cycle < start + timeout) @(posedge clk);
    check(grd_clears.size() >= count, $sformatf("guard: %0d event clears within %0d cycles, expected %0d",
                                                 grd_clears.size(), timeout, count));
  endtask

  // the error log holds one UE entry with ID 60 at the slot's address, and every other entry is accounted for
  task automatic grd_check_log(int slot, int expected_fires);
    logic [31:0] status;
    logic [31:0] entry;
    int found = 0;
    u0.read_ok(REG_ERRLOG_STATUS, status);
    repeat (int'(status[4:0])) begin
      u0.read_ok(REG_ERRLOG_ENTRY, entry);
      $display("guard: log entry ID %0d address %0d UE %0b", entry[21:16], entry[15:0], entry[30]);
      if (entry[31] && entry[21:16] == GRD_MEM_ID) begin
        found++;
        check(entry[30] && int'(entry[15:0]) == slot,
              $sformatf("guard: log entry %08h, expected UE with the held slot %0d as address", entry, slot));
      end
      u0.queue_write(REG_CMD, 32'h8);
      u0.flush();
    end
    check(found == expected_fires, $sformatf("guard: %0d log entries with ID %0d, expected %0d", found, GRD_MEM_ID,
                                             expected_fires));
  endtask

  // the count of the stage after rd_last: the fire comes GRD_CYCLES cycles not held on AXI after it
  function automatic void grd_check_fire_time(int clear_index);
    longint unsigned total = grd_clears[clear_index] - grd_last_rd_last;
    check(total >= GRD_CYCLES - 8 && total <= GRD_CYCLES + grd_held + 64,
          $sformatf("guard: clear %0d cycles after rd_last with %0d held on AXI, expected %0d not held",
                    total, grd_held, GRD_CYCLES));
  endfunction

  // One held event, then what the variant puts beside it, then normal events that must match the model.
  // hold: 0 the tree result, 1 the coder's payload from its tenth word, 2 all of it. second: 0 none, 1 queued,
  // 2 being read.
  task automatic grd_run(int hold, int second);
    logic [31:0] ue_before;
    logic [31:0] ue_after;
    longint unsigned mark;
    int slot;
    int expected_aborted = second == 2 ? 2 : 1;
    grd_bring_up();

    // a normal event first, so the held event's start follows a published record
    grd_impact(60);
    wait_records(1, 200000);
    u0.read_ok(CNT_UE, ue_before);

    mark = u0.cycle;
    grd_impact(20, 7);
    if (hold == 0) begin
      grd_wait(grd_fv_last, mark, 100000, "vector of the held event");
      force u0.u_dut.u_tree.res_valid = 1'b0;
      u0.wait_cycles(2000);
      release u0.u_dut.u_tree.res_valid;
    end else begin
      longint unsigned words = grd_pay_words;
      if (hold == 1) while (grd_pay_words < words + 10) @(posedge clk);
      else while (grd_last_ev_start <= mark) @(posedge clk);
      force u0.u_dut.u_rice.pay_valid = 1'b0;
      grd_wait(grd_last_rd_last, mark, 100000, "end of the held readout");
      u0.wait_cycles(2000);
      release u0.u_dut.u_rice.pay_valid;
    end
    slot = grd_readout_slot;

    // the second event: queued behind a schedule held busy, or started so that its readout runs at the fire
    if (second != 0) while (u0.cycle < grd_last_rd_last + GRD_CYCLES - 1200) @(posedge clk);
    if (second == 1) begin
      force u0.u_dut.u_capture.sched_idle = 1'b0;
      grd_impact(10, 11);
      grd_wait_clear(1, 20000);
      u0.wait_cycles(8);
      release u0.u_dut.u_capture.sched_idle;
    end else if (second == 2) begin
      grd_impact(10, 11);
    end
    grd_wait_clear(1, GRD_CYCLES + 20000);
    if (grd_clears.size() == 0) return;
    grd_check_fire_time(0);
    if (second == 1) begin
      check(!grd_reading_at_clear[0] && grd_queued_at_clear[0] == 1,
            $sformatf("guard: at the clear the readout was %s with %0d events queued, expected idle with one",
                      grd_reading_at_clear[0] ? "running" : "idle", grd_queued_at_clear[0]));
      grd_wait(grd_last_ev_start, grd_clears[0], 20000, "readout of the queued event");
      check(grd_last_ev_start >= grd_clears[0] + GRD_SETTLE,
            $sformatf("guard: queued event started %0d cycles after the clear, expected at least %0d",
                      grd_last_ev_start - grd_clears[0], GRD_SETTLE));
    end else if (second == 2) begin
      check(grd_reading_at_clear[0], "guard: the second event's readout was not running at the clear");
    end

    // normal events after it
    for (int i = 0; i < 3; i++) grd_impact(400 + 300 * i, 2 + 4 * i);
    u0.wait_frames(400 + 300 * 3 + 400);
    finish();
    u0.read_ok(CNT_UE, ue_after);
    check(ue_after - ue_before == 1, $sformatf("guard: UE went up by %0d for one fire", ue_after - ue_before));
    check(grd_clears.size() == 1, $sformatf("guard: %0d event clears, expected 1", grd_clears.size()));
    check(u0.records_aborted == expected_aborted,
          $sformatf("guard: %0d ABORTED records, expected %0d", u0.records_aborted, expected_aborted));
    grd_check_log(slot, 1);
    $display("guard: %0d records, %0d ABORTED, clear at cycle %0d", u0.records_checked_since_reset(),
             u0.records_aborted, grd_clears[0]);
  endtask

  task automatic test_guard_result();
    grd_run(0, 0);
  endtask

  task automatic test_guard_payload();
    grd_run(1, 0);
  endtask

  task automatic test_guard_no_payload();
    grd_run(2, 0);
  endtask

  task automatic test_guard_queued();
    grd_run(0, 1);
  endtask

  task automatic test_guard_reading();
    grd_run(0, 2);
  endtask

  // A slow and silent ADC is a legal wait: WATCHDOG 0, the ADC stopped for 100,000 cycles right after the
  // held event's window closes, then a slow frame rate (one idle cycle in five). No clear, no ID 60, UE unchanged.
  task automatic test_guard_legal_wait();
    logic [31:0] ue_before;
    logic [31:0] ue_after;
    longint unsigned mark;
    longint unsigned close_frame;
    grd_bring_up();
    u0.set_watchdog(0);
    u0.commit_ok();
    grd_impact(60);
    wait_records(1, 200000);
    u0.read_ok(CNT_UE, ue_before);
    for (int run = 0; run < 2; run++) begin
      mark = grd_trig_cycles.size();
      grd_impact(20, 5 + run);
      while (grd_trig_cycles.size() == mark) @(posedge clk);
      close_frame = u0.u_adc.frame + GRD_W - GRD_P;
      while (u0.u_adc.frame < close_frame + run) @(posedge clk);
      u0.u_adc.stop();
      u0.wait_cycles(100000);
      u0.u_adc.start();
      u0.u_adc.gap_percent = 20;
      u0.wait_frames(600);
      u0.u_adc.gap_percent = 0;
    end
    finish();
    u0.read_ok(CNT_UE, ue_after);
    check(ue_after == ue_before, $sformatf("guard: UE went from %0d to %0d with no upset", ue_before, ue_after));
    check(grd_clears.size() == 0, $sformatf("guard: %0d event clears on a legal wait", grd_clears.size()));
    check(u0.records_aborted == 0, $sformatf("guard: %0d ABORTED records on a legal wait", u0.records_aborted));
    grd_check_log(-1, 0);
  endtask

  // Two clear sources one cycle apart, and clears placed around a vector end, a result and a payload word.
  // Every event ends once (one record, ABORTED or exact) and the events after it match the model.
  task automatic grd_abort_pulse(int unit_index);
    @(negedge clk);
    if (unit_index == 0) force u0.u_dut.u_tree.ctl_abort = 1'b1;
    else force u0.u_dut.u_rice.ctl_abort = 1'b1;
    @(negedge clk);
    if (unit_index == 0) release u0.u_dut.u_tree.ctl_abort;
    else release u0.u_dut.u_rice.ctl_abort;
  endtask

  task automatic test_clear_double();
    grd_bring_up();
    // a first record, so that the impacts below come after the hold-off of the commit
    grd_impact(200);
    wait_records(1, 200000);
    u0.observed_flags = CRS_ABORTED_FLAG;
    u0.aborted_payload_exact = 1;
    for (int round = 0; round < 4; round++) begin
      longint unsigned words = grd_pay_words;
      grd_impact(30, 1 + 3 * round);
      while (grd_pay_words < words + 5 + 10 * round) @(posedge clk);
      fork
        grd_abort_pulse(0);
        begin
          if (round % 2 == 1) @(negedge clk);
          grd_abort_pulse(1);
        end
      join
      u0.wait_frames(300);
    end
    for (int i = 0; i < 3; i++) grd_impact(100 + 300 * i, 6 + i);
    u0.wait_frames(100 + 300 * 3 + 400);
    finish();
    check(u0.records_aborted == 4, $sformatf("guard: %0d ABORTED records for 4 doubled clears", u0.records_aborted));
    check(grd_clears.size() >= 4 && grd_clears.size() <= 8,
          $sformatf("guard: %0d event clears for four pairs of aborts", grd_clears.size()));
  endtask

  task automatic test_clear_skew();
    int cases = 0;
    grd_bring_up();
    grd_impact(200);
    wait_records(1, 200000);
    for (int target = 0; target < 3; target++)
      for (int offset = -2; offset <= 2; offset++) begin
        longint unsigned mark = u0.cycle;
        longint unsigned words = grd_pay_words;
        if (target == 2 && offset < 0) continue;
        grd_impact(30, (target * 5 + offset + 2) % 16);
        if (target == 0) begin
          while (!(u0.u_dut.u_feature.fv_valid && int'(u0.u_dut.u_feature.fv_index) == 63 + offset - 1 ||
                   offset > 0 && grd_fv_last > mark))
            @(posedge clk);
          if (offset > 0) repeat (offset - 1) @(posedge clk);
        end else if (target == 1) begin
          while (grd_pay_words < words + 40) @(posedge clk);
          repeat (offset + 2) @(posedge clk);
        end else begin
          grd_wait(grd_res_valid, mark, 100000, "tree result");
          if (offset > 0) repeat (offset - 1) @(posedge clk);
        end
        grd_abort_pulse(target == 1 ? 1 : 0);
        $display("guard: skew case target %0d offset %0d, abort at cycle %0d", target, offset, u0.cycle);
        cases++;
        for (int i = 0; i < 3; i++) grd_impact(150 + 300 * i, (7 * i + target) % 16);
        u0.wait_frames(150 + 300 * 3 + 300);
      end
    finish();
    check(grd_clears.size() == cases, $sformatf("guard: %0d event clears for %0d aborts", grd_clears.size(), cases));
    $display("guard: %0d skew cases, %0d records, %0d ABORTED", cases, u0.records_checked_since_reset(),
             u0.records_aborted);
  endtask

`else

  task automatic grd_missing();
    check_fail("guard: the RTL has no progress guard (CRS_MEM_GUARD is not defined), so there is nothing to drive");
  endtask
  task automatic test_guard_result(); grd_missing(); endtask
  task automatic test_guard_payload(); grd_missing(); endtask
  task automatic test_guard_no_payload(); grd_missing(); endtask
  task automatic test_guard_queued(); grd_missing(); endtask
  task automatic test_guard_reading(); grd_missing(); endtask
  task automatic test_guard_legal_wait(); grd_missing(); endtask
  task automatic test_clear_double(); grd_missing(); endtask
  task automatic test_clear_skew(); grd_missing(); endtask

`endif

  `define CRS_GUARD_TESTS \
    `CRS_TEST(guard_result) \
    `CRS_TEST(guard_payload) \
    `CRS_TEST(guard_no_payload) \
    `CRS_TEST(guard_queued) \
    `CRS_TEST(guard_reading) \
    `CRS_TEST(guard_legal_wait) \
    `CRS_TEST(clear_double) \
    `CRS_TEST(clear_skew) \
    `CRS_REVIEW_TESTS

  `define CRS_GUARD_NAMES {"guard_result guard_payload guard_no_payload guard_queued guard_reading guard_legal_wait clear_double clear_skew ", \
                           `CRS_REVIEW_NAMES}
