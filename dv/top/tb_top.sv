`timescale 1ns / 1ps

module tb_top;
  import crs_tb_pkg::*;
  import crs_model_pkg::*;

  logic clk = 0;
  always #7.8125 clk = ~clk;

  logic rst_n;
  logic m_axi_awvalid;
  logic m_axi_awready;
  logic [31:0] m_axi_awaddr;
  logic [7:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic [3:0] m_axi_awcache;
  logic [2:0] m_axi_awprot;
  logic m_axi_wvalid;
  logic m_axi_wready;
  logic [63:0] m_axi_wdata;
  logic [7:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_bvalid;
  logic m_axi_bready;
  logic [1:0] m_axi_bresp;

  crs_tb_unit #(.INSTANCE(0)) u0 (
      .clk(clk),
      .rst_n(rst_n),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot(m_axi_awprot),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .m_axi_bresp(m_axi_bresp)
  );

  crs_tb_axi_mem u_mem (
      .clk(clk),
      .rst_n(rst_n),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot(m_axi_awprot),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .m_axi_bresp(m_axi_bresp)
  );

  localparam logic [31:0] DESC_RING = 32'h1000_0000;
  localparam logic [31:0] PAY_RING = 32'h2000_0000;

  int seed = 1;
  string test_name = "smoke";

  // shared steps

  // reset, rings, an ensemble in bank 1 selected, triggering on
  task automatic bring_up(int w = 512, int p = 128, int trees = 1, int desc_log2 = 4, int pages = 16);
    u0.reset_block(8);
    u0.start_consumer();
    u0.set_rings(DESC_RING, desc_log2, PAY_RING, pages);
    u0.flush();
    u0.u_adc.start();
    u0.wait_init_done();
    if (trees == 1) u0.build_stump(1, 1000);
    else u0.build_ensemble(1, trees, 4, 30);
    u0.load_bank(1, trees, trees == 1 ? 2 : 4, 16'hB001);
    u0.flush();
    u0.check_bank(1, 4);
    u0.set_window(w, p);
    u0.set_holdoff(w);
    u0.set_coinc(2, 64);
    u0.set_classify(1, 50);
    u0.set_irq_enable(32'h3FFF);
    u0.set_ctrl(1, 1, 1);
    u0.commit_ok();
    u0.read_check(REG_ID, "ID");
    u0.read_check(REG_INSTANCE, "INSTANCE");
  endtask

  // a configuration change under traffic: triggering off, commit, triggering on
  task automatic recommit();
    u0.set_ctrl(0, 1, 1);
    u0.flush();
    u0.commit_ok();
    u0.set_ctrl(1, 1, 1);
    u0.flush();
  endtask

  // drain the pipeline, then compare counters with the model
  task automatic finish(int timeout = 400000);
    u0.wait_frames(64);
    u0.drain(timeout);
    u0.check_counters();
  endtask

  function automatic void impact_in(int frames, real amplitude = 3000.0, int source = 3, int spread = 2);
    u0.u_adc.add_impact(u0.u_adc.frame + frames, amplitude, source, spread, 40.0, 12.0);
  endfunction

  task automatic wait_records(int count, int timeout);
    longint unsigned start = u0.cycle;
    while (u0.records_checked_since_reset() < count) begin
      @(posedge clk);
      if (u0.cycle > start + timeout)
        $fatal(1, "%0d of %0d records after %0d cycles", u0.records_checked_since_reset(), count, timeout);
    end
  endtask

  // counters read back against a bound
  typedef struct {
    logic [17:0] address;
    string name;
    int low;
    int high;
  } counter_rule_t;
  counter_rule_t counter_rules[$];

  function automatic void expect_counter(logic [17:0] address, string name, int low, int high = -1);
    counter_rule_t rule;
    rule.address = address;
    rule.name = name;
    rule.low = low;
    rule.high = high < 0 ? low : high;
    counter_rules.push_back(rule);
  endfunction

  task automatic check_counter_rules();
    while (counter_rules.size() > 0) begin
      counter_rule_t rule = counter_rules.pop_front();
      logic [31:0] value;
      u0.read_ok(rule.address, value);
      check(int'(value) >= rule.low && int'(value) <= rule.high,
            $sformatf("%s: expected %0d to %0d, seen %0d", rule.name, rule.low, rule.high, value));
    end
  endtask

  // tests

  task automatic test_smoke();
    logic [31:0] status;
    bring_up();
    impact_in(400);
    wait_records(1, 300000);
    finish();
    expect_counter(CNT_RECORDS, "RECORDS after one impact", 1);

    // interrupt: RECORD is set and enabled, so irq is high until every cause is cleared
    u0.read_ok(REG_IRQ_STATUS, status);
    check(status[IRQ_RECORD] && status[IRQ_COMMIT_DONE],
          $sformatf("IRQ_STATUS after a record: expected RECORD and COMMIT_DONE set, seen %08h", status));
    check(u0.irq, "irq low with RECORD set and enabled");
    u0.clear_irq(status);
    u0.flush();
    u0.wait_cycles(4);
    u0.read_ok(REG_IRQ_STATUS, status);
    check(status == 0 && !u0.irq, $sformatf("after clearing every cause: IRQ_STATUS %08h, irq %0b", status, u0.irq));
  endtask

  // a stream and a 64-tree bank from the stimulus generator, seeded by the test's seed
  task automatic test_generated();
    int events = 10;
    string folder;
    string command;
    void'($value$plusargs("events=%d", events));
    folder = $sformatf("build/toptb/gen/seed%0d", seed);
    command = $sformatf({"python3 dv/gen/crs_gen.py --events %0d --seed %0d --out %s --name top --spacing 3000 ",
                         "--lead-in 3000 --trees 64 --classes 6 > %s.log 2>&1"}, events, seed, folder, folder);
    void'($system($sformatf("mkdir -p %s", folder)));
    if ($system(command) != 0) $fatal(1, "stimulus generator failed: %s", command);
    u0.reset_block(8);
    u0.start_consumer();
    u0.set_rings(DESC_RING, 4, PAY_RING, 16);
    u0.flush();
    u0.wait_init_done();
    u0.read_bank_file({folder, "/top_bank1.bank"}, 1);
    u0.load_bank(1, u0.file_trees, u0.file_classes, 16'(u0.file_id));
    u0.flush();
    u0.check_bank(1, 8);
    u0.set_window(1024, 256);
    u0.set_holdoff(1024);
    u0.set_coinc(2, 64);
    u0.set_classify(1, 100);
    u0.set_irq_enable(32'h3FFF);
    u0.set_ctrl(1, 1, 1);
    u0.commit_ok();
    if (!u0.u_adc.open_playback({folder, "/top_000.adc"})) $fatal(1, "cannot open %s/top_000.adc", folder);
    u0.u_adc.start();
    while (u0.u_adc.playback) u0.wait_cycles(1024);
    u0.u_adc.start();
    finish();
    check(u0.records_loose == 0,
          $sformatf("generated: %0d records compared without their class or some entries", u0.records_loose));
    energy_float_report();
  endtask

  task automatic test_back_to_back();
    bring_up(512, 128, 64);
    u0.set_holdoff(520);
    u0.commit_ok();
    for (int i = 0; i < 8; i++)
      u0.u_adc.add_impact(u0.u_adc.frame + 400 + 530 * i, 800.0 + 900.0 * i, i * 2, i % 4, 20.0 + 10 * i, 4.0 + i);
    u0.wait_frames(400 + 530 * 8 + 600);
    finish();
  endtask

  task automatic test_window_extremes();
    bring_up(256, 128);
    impact_in(300);
    u0.wait_frames(1200);
    u0.set_window(2048, 1024);
    u0.set_holdoff(2048);
    recommit();
    impact_in(1500);
    u0.wait_frames(4000);
    u0.set_window(2048, 128);
    recommit();
    impact_in(400, 5000.0, 12, 5);
    u0.wait_frames(2600);
    finish();
    expect_counter(CNT_RECORDS, "RECORDS with W 256, 2048/1024 and 2048/128", 3);
  endtask

  // an impact before P frames are in the rings after reset
  task automatic test_pretrigger_short();
    u0.reset_block(8);
    u0.start_consumer();
    u0.u_adc.start();
    u0.set_rings(DESC_RING, 4, PAY_RING, 16);
    u0.set_ctrl(1, 1, 1);
    u0.set_irq_enable(32'h3FFF);
    u0.flush();
    impact_in(300);
    u0.wait_frames(2000);
    finish();
    expect_counter(CNT_RECORDS, "RECORDS for an impact 300 frames after reset", 1);
  endtask

  // an impact during the init sweep must not trigger, a later one does
  task automatic test_init_sweep();
    u0.reset_block(8);
    u0.start_consumer();
    u0.u_adc.start();
    impact_in(20, 6000.0, 0, 1);
    u0.set_rings(DESC_RING, 4, PAY_RING, 16);
    u0.set_ctrl(1, 1, 1);
    u0.flush();
    u0.wait_frames(1500);
    impact_in(100, 3000.0, 9, 2);
    u0.wait_frames(1600);
    finish();
  endtask

  // two long windows hold both slots, a retrigger falls in the second's hold-off
  task automatic test_retrigger_full();
    bring_up(2048, 128);
    u0.set_holdoff(300);
    u0.commit_ok();
    u0.u_adc.add_impact(u0.u_adc.frame + 300, 3000.0, 2, 1, 30.0, 10.0);
    u0.u_adc.add_impact(u0.u_adc.frame + 700, 3000.0, 8, 1, 30.0, 10.0);
    u0.u_adc.add_impact(u0.u_adc.frame + 850, 3000.0, 12, 1, 30.0, 10.0);
    u0.u_adc.add_impact(u0.u_adc.frame + 1200, 3000.0, 5, 1, 30.0, 10.0);
    u0.wait_frames(6000);
    finish();
    expect_counter(CNT_RETRIGGERS, "RETRIGGERS", 1, 32'h7FFF_FFFF);
    expect_counter(CNT_DROP_SLOT, "DROP_SLOT", 1, 2);
  endtask

  task automatic test_clip_all();
    bring_up(512, 128, 64);
    u0.u_adc.add_impact(u0.u_adc.frame + 300, 40000.0, 7, 0, 200.0, 9.0);
    u0.wait_frames(1800);
    finish();
  endtask

  // a new W is committed while an event is in flight, which keeps its own
  task automatic test_commit_traffic();
    bring_up(1024, 256, 64);
    impact_in(300);
    impact_in(1400, 2500.0, 10, 3);
    u0.wait_frames(500);
    u0.set_window(256, 128);
    u0.set_holdoff(256);
    u0.queue_write(REG_COMMIT, 1);
    u0.flush();
    u0.wait_frames(3000);
    impact_in(100);
    u0.wait_frames(1000);
    finish();
    u0.read_check(REG_WINDOW + REG_ACTIVE, "active WINDOW");
  endtask

  // An impact that is still ringing when triggering becomes allowed again after an apply, with the COMMIT
  // write meeting the frame at a different word each time, so the record's trigger frame shows where the
  // count of P frames started.
  task automatic test_apply_ringing();
    localparam int P = 128;
    logic [31:0] time_low;
    longint offset;
    longint write_frame;
    longint trigger_frame;
    bring_up(256, P);
    for (int i = 0; i < 8; i++) begin
      u0.wait_frames(2000);
      u0.read_ok(REG_TIME_LO, time_low);
      offset = longint'(time_low) - longint'(u0.u_adc.frame);
      while (u0.u_adc.channel != 2 * i) @(posedge clk);
      write_frame = longint'(u0.u_adc.frame);
      u0.queue_write(REG_COMMIT, 1);
      u0.flush();
      u0.u_adc.add_impact(longint'(write_frame) + P - 6, 6000.0, 7, 1, 20.0, 4.0);
      wait_records(i + 1, 300000);

      // the trigger must fall at the end of the hold-off, or the run shows nothing about its first frame
      trigger_frame = longint'(u0.last_timestamp) - offset;
      check(trigger_frame + 3 >= write_frame + P && trigger_frame <= write_frame + P + 3,
            $sformatf("apply_ringing: trigger %0d frames after the COMMIT write, expected about %0d",
                      trigger_frame - write_frame, P));
    end
    finish();
    expect_counter(CNT_RECORDS, "RECORDS after one impact per apply", 8);
  endtask

  // A commit that waits for the boundary made by clearing TRIG_EN under an open candidate, with the CTRL
  // write meeting the frame at a different word each time and an impact ringing at the P-th frame after
  // the apply. The candidate is held open by channel 7 while every other gain is 0, and the commit gives
  // every channel a gain again, so the record's first frames also show where the front end switched.
  task automatic test_apply_trig_en();
    localparam int P = 128;
    logic [31:0] time_low;
    int pending;
    longint offset;
    longint write_frame;
    longint trigger_frame;
    bring_up(256, P);
    for (int i = 0; i < 8; i++) begin
      u0.wait_frames(2000);
      for (int c = 0; c < 16; c++) u0.set_gain(c, c == 7 ? 1024 : 0);
      u0.set_coinc(2, 8000);
      u0.commit_ok();
      u0.wait_frames(P + 20);
      u0.u_adc.add_impact(u0.u_adc.frame + 10, 4000.0, 7, 0, 8.0, 6.0);
      u0.wait_frames(100);

      for (int c = 0; c < 16; c++) u0.set_gain(c, 960 + 32 * i + 8 * c);
      u0.set_coinc(2, 64);
      u0.queue_write(REG_COMMIT, 1);
      u0.flush();
      u0.read_check(REG_COMMIT, "COMMIT under an open candidate");
      check(crs_model_reg_read(u0.model, int'(REG_COMMIT), pending) == 1 && pending[0],
            "apply_trig_en: the model applied the commit before TRIG_EN was cleared, so no boundary was awaited");
      // the span of frames ahead of the COMMIT write ends before TRIG_EN is cleared
      u0.wait_frames(4);

      u0.read_ok(REG_TIME_LO, time_low);
      offset = longint'(time_low) - longint'(u0.u_adc.frame);
      while (u0.u_adc.channel != 2 * i) @(posedge clk);
      write_frame = longint'(u0.u_adc.frame);
      u0.set_ctrl(0, 1, 1);
      u0.flush();
      u0.u_adc.add_impact(longint'(write_frame) + P - 6, 6000.0, 7, 1, 20.0, 4.0);
      u0.wait_frames(8);
      u0.read_check(REG_COMMIT, "COMMIT after TRIG_EN was cleared");
      u0.set_ctrl(1, 1, 1);
      u0.flush();
      wait_records(i + 1, 300000);

      // the trigger must fall at the end of the hold-off, or the run shows nothing about its first frame
      trigger_frame = longint'(u0.last_timestamp) - offset;
      check(trigger_frame + 3 >= write_frame + P && trigger_frame <= write_frame + P + 3,
            $sformatf("apply_trig_en: trigger %0d frames after the CTRL write, expected about %0d",
                      trigger_frame - write_frame, P));
    end
    finish();
    expect_counter(CNT_RECORDS, "RECORDS after one impact per apply", 8);
  endtask

  // A commit with no boundary to wait for that changes GAIN, HP_SHIFT, MS_SHIFT and MS_MIN while an impact
  // rings through the apply, with the COMMIT write meeting the frame at a different word each time. The
  // record triggered at the end of the hold-off starts in the frame before the first counted one, so its
  // first frames ran under both settings and show the frame where the front end switched.
  task automatic test_apply_gain();
    localparam int P = 128;
    logic [31:0] time_low;
    longint offset;
    longint write_frame;
    longint trigger_frame;
    bring_up(256, P);
    for (int i = 0; i < 8; i++) begin
      u0.wait_frames(2000);
      u0.set_ctrl(0, 1, 1);
      for (int c = 0; c < 16; c++) u0.set_gain(c, i % 2 == 0 ? 1536 - 32 * c : 1024);
      if (i % 2 == 0) u0.set_filter(8, 11);
      else u0.set_filter(10, 12);
      u0.set_ms_min(i % 2 == 0 ? 320 : 256);
      u0.flush();
      u0.u_adc.add_impact(u0.u_adc.frame + 4, 2500.0, 4, 1, 30.0, 7.0);
      u0.read_ok(REG_TIME_LO, time_low);
      offset = longint'(time_low) - longint'(u0.u_adc.frame);
      u0.wait_frames(8);
      while (u0.u_adc.channel != (2 * i + 1) % 16) @(posedge clk);
      write_frame = longint'(u0.u_adc.frame);
      u0.queue_write(REG_COMMIT, 1);
      u0.flush();
      u0.u_adc.add_impact(longint'(write_frame) + P - 6, 6000.0, 11, 1, 20.0, 4.0);
      u0.wait_frames(8);
      u0.set_ctrl(1, 1, 1);
      u0.flush();
      wait_records(i + 1, 300000);

      trigger_frame = longint'(u0.last_timestamp) - offset;
      check(trigger_frame + 3 >= write_frame + P && trigger_frame <= write_frame + P + 3,
            $sformatf("apply_gain: trigger %0d frames after the COMMIT write, expected about %0d",
                      trigger_frame - write_frame, P));
    end
    finish();
    expect_counter(CNT_RECORDS, "RECORDS after one impact per apply", 8);
  endtask

  task automatic test_tag_errors();
    bring_up(512, 128, 64);
    u0.u_adc.errors_per_million = 300;
    for (int i = 0; i < 6; i++) u0.u_adc.add_random_impact(u0.u_adc.frame + 300 + 1100 * i);
    u0.u_adc.inject(u0.u_adc.frame + 2000, 0, u0.u_adc.LOSE_CHANNEL0, 0);
    u0.u_adc.inject(u0.u_adc.frame + 2001, 15, u0.u_adc.LOSE, 0);
    u0.u_adc.inject(u0.u_adc.frame + 2002, 0, u0.u_adc.LOSE, 0);
    u0.u_adc.inject(u0.u_adc.frame + 2100, 5, u0.u_adc.DUPLICATE, 0);
    u0.u_adc.inject(u0.u_adc.frame + 2200, 9, u0.u_adc.MISTAG, 0);
    u0.wait_frames(300 + 1100 * 6 + 600);
    u0.u_adc.errors_per_million = 0;
    finish();
    expect_counter(CNT_FRAME_ERRORS, "FRAME_ERRORS", 3, 100000);
    u0.read_check(REG_TIME_LO, "TIME_LO");
  endtask

  task automatic test_adc_gaps();
    bring_up(512, 128, 64);
    u0.u_adc.gap_percent = 35;
    for (int i = 0; i < 4; i++) u0.u_adc.add_random_impact(u0.u_adc.frame + 300 + 1200 * i);
    u0.wait_frames(300 + 1200 * 4 + 600);
    u0.u_adc.gap_percent = 0;
    finish();
  endtask

  // the ADC stops mid-window with a second event queued and a commit pending
  task automatic test_adc_stop();
    bring_up(1024, 128, 64);
    u0.set_watchdog(3000);
    u0.set_holdoff(200);
    u0.commit_ok();
    impact_in(200);
    impact_in(450, 2500.0, 11, 2);
    u0.wait_frames(700);
    u0.set_coinc(3, 64);
    u0.queue_write(REG_COMMIT, 1);
    u0.flush();
    u0.u_adc.stop();
    u0.wait_cycles(20000);
    wait_records(2, 200000);
    u0.u_adc.start();
    u0.wait_frames(1000);
    finish();
    expect_counter(CNT_WATCHDOG, "WATCHDOG after one stop", 1);
    u0.read_check(REG_COINC + REG_ACTIVE, "active COINC after the pending commit");
  endtask

  // two descriptors and a stalled consumer: events are dropped, nothing hangs
  task automatic test_desc_full();
    bring_up(256, 128, 1, 1);
    u0.set_irq_enable(32'h1 << IRQ_DROP);
    u0.clear_irq(32'h3FFF);
    u0.flush();
    u0.consumer_hold = 1;
    u0.track_drop_desc = 1;
    for (int i = 0; i < 6; i++) impact_in(300 + 700 * i, 2000.0 + 300 * i, i, 1);
    u0.wait_frames(300 + 700 * 6 + 800);
    expect_counter(CNT_DROP_DESC, "DROP_DESC with a full ring", 1, 6);
    check_counter_rules();
    u0.consumer_hold = 0;
    impact_in(200);
    u0.wait_frames(1500);
    finish();
  endtask

  // one page of payload ring for W 1024: truncation
  task automatic test_pay_full();
    bring_up(1024, 256, 64, 4, 1);
    u0.consumer_lag = 1;
    for (int i = 0; i < 4; i++) impact_in(300 + 1600 * i, 6000.0, i * 4, 2);
    u0.wait_frames(300 + 1600 * 4 + 800);
    u0.consumer_lag = 0;
    finish();
    expect_counter(CNT_TRUNCATED, "TRUNCATED with a one-page ring", 1, 4);
  endtask

  task automatic test_axi_errors();
    bring_up(512, 128, 64);
    u_mem.inject_count(u_mem.bursts_done + 2, RESP_SLVERR);
    impact_in(300);
    u0.wait_frames(1400);
    u_mem.inject_address(longint'(DESC_RING) + 256 * longint'(u0.desc_prod_seen % 16),
                         longint'(DESC_RING) + 256 * longint'(u0.desc_prod_seen % 16) + 255, RESP_SLVERR, 1);
    impact_in(300);
    u0.wait_frames(1400);
    u_mem.inject_count(u_mem.bursts_done + 1, RESP_DECERR);
    impact_in(300);
    u0.wait_frames(1400);
    finish();
    expect_counter(CNT_PAYLOAD_ERR, "PAYLOAD_ERR", 1, 2);
    expect_counter(CNT_DROP_DESC_ERR, "DROP_DESC_ERR", 1);
    u0.read_check(REG_AXI_ERR_INFO, "AXI_ERR_INFO");
    check_axi_error("after three injected errors");
  endtask

  // AXI_ERR_ADDR and AXI_ERR_INFO against the last error burst seen at the port
  task automatic check_axi_error(string when);
    logic [31:0] value;
    u0.read_ok(REG_AXI_ERR_ADDR, value);
    check(value == u0.axi_error_address,
          $sformatf("AXI_ERR_ADDR %s: expected %08h, seen %08h", when, u0.axi_error_address, value));
    u0.read_ok(REG_AXI_ERR_INFO, value);
    check(value == {29'h0, u0.axi_error_info},
          $sformatf("AXI_ERR_INFO %s: expected %08h, seen %08h", when, {29'h0, u0.axi_error_info}, value));
  endtask

  `include "tb_top_stream.svh"

  // reset with events in flight, and a read presented in the first cycle after reset
  task automatic test_reset_traffic();
    bring_up(1024, 256, 64);
    impact_in(300);
    impact_in(1000, 4000.0, 9, 2);
    u0.wait_frames(1500);
    u0.u_adc.stop();
    u0.reset_block(3, 1);
    u0.u_adc.start();
    while (!u0.first_read_done) @(posedge clk);
    check(u0.first_read_response == RESP_OKAY && u0.first_read_data == 32'h43525301,
          $sformatf("ID read presented in the first cycle after reset: expected 43525301, seen %08h (response %0d)",
                    u0.first_read_data, u0.first_read_response));
    u0.start_consumer();
    u0.read_check(CNT_TRIGGERS, "TRIGGERS after reset");
    u0.read_check(REG_CTRL, "CTRL after reset");
    u0.set_rings(DESC_RING, 4, PAY_RING, 16);
    u0.flush();
    u0.wait_init_done();
    u0.build_stump(1, 800);
    u0.load_bank(1, 1, 2, 16'hB002);
    u0.set_classify(1, 0);
    u0.set_ctrl(1, 1, 1);
    u0.commit_ok();
    impact_in(300);
    u0.wait_frames(1600);
    finish();
  endtask

  // a threshold-only commit keeps the bank in use; BANK_CLEAR and reload
  task automatic test_bank_rules();
    logic [31:0] value;
    bring_up(512, 128, 64);
    u0.set_thresholds(96);
    u0.commit_ok();
    u0.queue_write(reg_node(1, 5), 32'h1234, RESP_SLVERR);
    u0.queue_write(reg_node(1, 5) + 4, 32'h0, RESP_SLVERR);
    u0.queue_write(reg_bank_size(1), 32'h0201, RESP_SLVERR);
    u0.queue_write(REG_CMD, 32'h2, RESP_SLVERR);
    u0.queue_write(REG_CMD, 32'h1);
    u0.flush();
    u0.wait_cycles(2200);
    u0.read_ok(reg_bank_state(0), value);
    check(value[9:8] == 0, $sformatf("bank 0 state after BANK_CLEAR: expected not BAD and not busy, seen %08h", value));
    u0.build_ensemble(0, 16, 3, 40);
    u0.load_bank(0, 16, 3, 16'hB00C);
    u0.flush();
    u0.check_bank(0, 8);
    u0.set_classify(0, 0);
    u0.commit_ok();
    u0.queue_write(REG_CMD, 32'h2);
    u0.flush();
    u0.wait_cycles(2200);
    impact_in(300);
    u0.wait_frames(1400);
    finish();
  endtask

  // a time load backwards flags the next record TIME_LATE, a load forwards moves the timestamps on
  task automatic test_time_load();
    logic [31:0] status;
    bring_up();
    u0.set_time_load(48'd100);
    u0.flush();
    u0.wait_frames(600);
    u0.pulse_time_sync();
    u0.wait_frames(8);
    u0.read_ok(REG_IRQ_STATUS, status);
    check(status[IRQ_TIME_LATE], $sformatf("IRQ_STATUS after a load to time 100: expected TIME_LATE, seen %08h", status));
    u0.read_check(REG_TIME_LO, "TIME_LO after a backward load");
    impact_in(300);
    u0.wait_frames(1400);
    u0.set_time_load(48'h1234_5678_0000);
    u0.flush();
    u0.pulse_time_sync();
    u0.wait_frames(8);
    u0.read_check(REG_TIME_LO, "TIME_LO after a forward load");
    u0.read_check(REG_TIME_HI, "TIME_HI after a forward load");
    impact_in(300, 4000.0, 10, 1);
    u0.wait_frames(1400);
    finish();
  endtask

  // CRS_GATE builds the testbench around a netlist of crs_top, so every test that reaches into the
  // RTL hierarchy or its bound modules is left out and the netlist's own tests come in

`ifndef CRS_GATE
  // cycles with the payload FIFO above its high-water mark (the capture's pay_hwm input)
  longint unsigned hwm_cycles = 0;
  always @(posedge clk) if (rst_n && u0.u_dut.u_capture.pay_hwm) hwm_cycles++;

  // memory upsets through the bound flip tasks

  `include "tb_top_upsets.svh"
  `include "tb_top_staging.svh"
  `include "tb_top_queue.svh"
  `include "tb_top_guard.svh"
  `include "tb_top_review.svh"
  `include "tb_top_control.svh"
  `include "tb_top_scale.svh"
`else
  `include "tb_top_gate.svh"
`endif
  `include "tb_top_frames.svh"
  `include "tb_top_energy.svh"
  `include "tb_top_ports.svh"
  `include "tb_top_boundary.svh"
  `include "tb_top_settings.svh"

  // test selection; each test runs in its own process to keep the generated code apart

  bit started = 0;
  bit finished = 0;

  `define CRS_TEST(name) \
    initial begin \
      wait (started); \
      if (test_name == `"name`") begin \
        test_``name(); \
        check_counter_rules(); \
        finished = 1; \
      end \
    end

  `CRS_TEST(smoke)
  `CRS_TEST(generated)
  `CRS_TEST(back_to_back)
  `CRS_TEST(window_extremes)
  `CRS_TEST(pretrigger_short)
  `CRS_TEST(init_sweep)
  `CRS_TEST(retrigger_full)
  `CRS_TEST(clip_all)
  `CRS_TEST(commit_traffic)
  `CRS_TEST(apply_ringing)
  `CRS_TEST(apply_trig_en)
  `CRS_TEST(apply_gain)
  `CRS_TEST(tag_errors)
  `CRS_TEST(adc_gaps)
  `CRS_TEST(adc_stop)
  `CRS_TEST(desc_full)
  `CRS_TEST(pay_full)
  `CRS_TEST(axi_errors)
  `CRS_TEST(reset_traffic)
  `CRS_TEST(bank_rules)
  `CRS_TEST(time_load)
  `CRS_TEST(stream)
  `CRS_FRAME_TESTS
  `CRS_ENERGY_TESTS
  `CRS_PORT_TESTS
  `CRS_BOUNDARY_TESTS
  `CRS_SETTINGS_TESTS
`ifndef CRS_GATE
  `CRS_UPSET_TESTS
  `CRS_STAGING_TESTS
  `CRS_QUEUE_TESTS
  `CRS_CONTROL_TESTS
  `CRS_SCALE_TESTS
  localparam string HOOK_TESTS = {`CRS_UPSET_NAMES, " ", `CRS_STAGING_NAMES, " ", `CRS_QUEUE_NAMES, " ",
                                  `CRS_CONTROL_NAMES, " ", `CRS_SCALE_NAMES};
`else
  `CRS_GATE_TESTS
  localparam string HOOK_TESTS = `CRS_GATE_NAMES;
`endif

  localparam string TESTS = {"smoke generated back_to_back window_extremes pretrigger_short init_sweep ",
                             "retrigger_full clip_all commit_traffic apply_ringing apply_trig_en apply_gain tag_errors adc_gaps ",
                             "adc_stop desc_full ",
                             "pay_full axi_errors reset_traffic bank_rules time_load stream ", `CRS_FRAME_NAMES, " ",
                             `CRS_ENERGY_NAMES, " ", `CRS_PORT_NAMES, " ", `CRS_BOUNDARY_NAMES, " ",
                             `CRS_SETTINGS_NAMES, " ",
                             HOOK_TESTS};

  function automatic bit known_test(string name);
    string padded = {" ", TESTS, " "};
    string key = {" ", name, " "};
    for (int i = 0; i + key.len() <= padded.len(); i++)
      if (padded.substr(i, i + key.len() - 1) == key) return 1;
    return 0;
  endfunction

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("watchdog=%d", u0.watchdog_limit));
    u0.watchdog_armed = 1;
    $display("tb_top: test %s, seed %0d", test_name, seed);
    if (!known_test(test_name)) begin
      check_fail($sformatf("unknown test %s", test_name));
    end else begin
      started = 1;
      wait (finished);
    end
    u0.summary(test_name);
    $display("memory: %0d bursts, %0d beats, %0d error responses, at most %0d outstanding", u_mem.bursts_done,
             u_mem.beats_done, u_mem.error_responses, u_mem.outstanding_max);
    report_result("tb_top");
    $finish;
  end

endmodule
