`timescale 1ns / 1ps

module tb_dual;
  import crs_tb_pkg::*;
  import crs_model_pkg::*;

  logic clk = 0;
  always #7.8125 clk = ~clk;

  logic [1:0] rst_n;
  logic [1:0] awvalid;
  logic [1:0] awready;
  logic [31:0] awaddr[2];
  logic [7:0] awlen[2];
  logic [2:0] awsize[2];
  logic [1:0] awburst[2];
  logic [3:0] awcache[2];
  logic [2:0] awprot[2];
  logic [1:0] wvalid;
  logic [1:0] wready;
  logic [63:0] wdata[2];
  logic [7:0] wstrb[2];
  logic [1:0] wlast;
  logic [1:0] bvalid;
  logic [1:0] bready;
  logic [1:0] bresp[2];

  logic m_awvalid;
  logic m_awready;
  logic [31:0] m_awaddr;
  logic [7:0] m_awlen;
  logic [2:0] m_awsize;
  logic [1:0] m_awburst;
  logic [3:0] m_awcache;
  logic [2:0] m_awprot;
  logic m_wvalid;
  logic m_wready;
  logic [63:0] m_wdata;
  logic [7:0] m_wstrb;
  logic m_wlast;
  logic m_bvalid;
  logic m_bready;
  logic [1:0] m_bresp;

  wire system_rst_n = rst_n[0] && rst_n[1];

  crs_tb_unit #(.INSTANCE(1)) u1 (
      .clk(clk),
      .rst_n(rst_n[0]),
      .m_axi_awvalid(awvalid[0]),
      .m_axi_awready(awready[0]),
      .m_axi_awaddr(awaddr[0]),
      .m_axi_awlen(awlen[0]),
      .m_axi_awsize(awsize[0]),
      .m_axi_awburst(awburst[0]),
      .m_axi_awcache(awcache[0]),
      .m_axi_awprot(awprot[0]),
      .m_axi_wvalid(wvalid[0]),
      .m_axi_wready(wready[0]),
      .m_axi_wdata(wdata[0]),
      .m_axi_wstrb(wstrb[0]),
      .m_axi_wlast(wlast[0]),
      .m_axi_bvalid(bvalid[0]),
      .m_axi_bready(bready[0]),
      .m_axi_bresp(bresp[0])
  );

  crs_tb_unit #(.INSTANCE(2)) u2 (
      .clk(clk),
      .rst_n(rst_n[1]),
      .m_axi_awvalid(awvalid[1]),
      .m_axi_awready(awready[1]),
      .m_axi_awaddr(awaddr[1]),
      .m_axi_awlen(awlen[1]),
      .m_axi_awsize(awsize[1]),
      .m_axi_awburst(awburst[1]),
      .m_axi_awcache(awcache[1]),
      .m_axi_awprot(awprot[1]),
      .m_axi_wvalid(wvalid[1]),
      .m_axi_wready(wready[1]),
      .m_axi_wdata(wdata[1]),
      .m_axi_wstrb(wstrb[1]),
      .m_axi_wlast(wlast[1]),
      .m_axi_bvalid(bvalid[1]),
      .m_axi_bready(bready[1]),
      .m_axi_bresp(bresp[1])
  );

  crs_tb_axi_mux u_mux (
      .clk(clk),
      .rst_n(system_rst_n),
      .s_awvalid(awvalid),
      .s_awready(awready),
      .s_awaddr(awaddr),
      .s_awlen(awlen),
      .s_awsize(awsize),
      .s_awburst(awburst),
      .s_awcache(awcache),
      .s_awprot(awprot),
      .s_wvalid(wvalid),
      .s_wready(wready),
      .s_wdata(wdata),
      .s_wstrb(wstrb),
      .s_wlast(wlast),
      .s_bvalid(bvalid),
      .s_bready(bready),
      .s_bresp(bresp),
      .m_awvalid(m_awvalid),
      .m_awready(m_awready),
      .m_awaddr(m_awaddr),
      .m_awlen(m_awlen),
      .m_awsize(m_awsize),
      .m_awburst(m_awburst),
      .m_awcache(m_awcache),
      .m_awprot(m_awprot),
      .m_wvalid(m_wvalid),
      .m_wready(m_wready),
      .m_wdata(m_wdata),
      .m_wstrb(m_wstrb),
      .m_wlast(m_wlast),
      .m_bvalid(m_bvalid),
      .m_bready(m_bready),
      .m_bresp(m_bresp)
  );

  crs_tb_axi_mem u_mem (
      .clk(clk),
      .rst_n(system_rst_n),
      .m_axi_awvalid(m_awvalid),
      .m_axi_awready(m_awready),
      .m_axi_awaddr(m_awaddr),
      .m_axi_awlen(m_awlen),
      .m_axi_awsize(m_awsize),
      .m_axi_awburst(m_awburst),
      .m_axi_awcache(m_awcache),
      .m_axi_awprot(m_awprot),
      .m_axi_wvalid(m_wvalid),
      .m_axi_wready(m_wready),
      .m_axi_wdata(m_wdata),
      .m_axi_wstrb(m_wstrb),
      .m_axi_wlast(m_wlast),
      .m_axi_bvalid(m_bvalid),
      .m_axi_bready(m_bready),
      .m_axi_bresp(m_bresp)
  );

  int seed = 1;
  int events = 8;
  real rate = 600.0;
  int window = 1024;
  int pretrigger = 256;
  int holdoff = 1024;
  int pages = 64;
  int desc_log2 = 8;
  int poll = 200;
  string test_name = "sustained";
  longint unsigned last_onset[2] = '{0, 0};
  int injected[2] = '{0, 0};

  // software stall from the onset of impact stall_after of instance 1
  int stall_after = -1;
  longint unsigned stall_frame = 0;

  // drop interrupts, and the DROP_DESC count already told to the model
  int drop_edges[2] = '{0, 0};
  int desc_releases[2] = '{0, 0};
  logic [31:0] drop_desc_known[2] = '{0, 0};
  int unsigned edge_ids[2][$];
  int edge_reserved[2][$];
  bit irq_before[2] = '{0, 0};
  bit tracking = 0;

  // Poisson onsets at the requested rate, 4,000,000 frames per second
  function automatic longint unsigned next_gap();
    real uniform = (real'($urandom_range(1000000)) + 1.0) / 1000002.0;
    return longint'(-4.0e6 / rate * $ln(uniform)) + 1;
  endfunction

  `define DUAL_BRING_UP(unit, lane) \
    begin \
      unit.reset_block(8); \
      unit.start_consumer(); \
      unit.set_rings(32'h1000_0000 + 32'h0100_0000 * (lane), desc_log2, 32'h2000_0000 + 32'h0100_0000 * (lane), \
                     pages); \
      unit.flush(); \
      unit.u_adc.start(); \
      unit.wait_init_done(); \
      unit.build_ensemble(1, 64, 5, 30); \
      unit.load_bank(1, 64, 5, 16'hD000 + 16'(lane)); \
      unit.flush(); \
      unit.check_bank(1, 4); \
      unit.set_window(window, pretrigger); \
      unit.set_holdoff(holdoff); \
      unit.set_coinc(2, 64); \
      unit.set_classify(1, 80); \
      unit.set_irq_enable(32'h1 << IRQ_DROP); \
      unit.clear_irq(32'h3FFF); \
      unit.set_ctrl(1, 1, 1); \
      unit.commit_ok(); \
      unit.read_check(REG_INSTANCE, "INSTANCE"); \
      unit.consumer_poll = poll; \
    end

  `define DUAL_TRAFFIC(unit, lane) \
    begin \
      longint unsigned onset = unit.u_adc.frame + 300; \
      for (int i = 0; i < events; i++) begin \
        unit.u_adc.add_random_impact(onset); \
        if (lane == 0 && i == stall_after) stall_frame = onset; \
        injected[lane]++; \
        last_onset[lane] = onset; \
        onset += next_gap(); \
      end \
      while (unit.u_adc.frame < last_onset[lane] + 3000) unit.wait_cycles(4096); \
      unit.wait_frames(64); \
      unit.drain(600000 + poll); \
      unit.check_counters(); \
      unit.watchdog_armed = 0; \
    end

  // Only DROP is enabled, so irq rises one cycle after a drop that found IRQ_STATUS clear. The edge holds
  // the model feed at that cycle until CNT_DROP_DESC tells a slot drop from a descriptor drop, because a
  // DROP_DESC frees its slot there and the model must see the release in cycle order.
  // The dropped event is not always the oldest one without a record, because the event ahead of it may still
  // hold a reserved descriptor. Such a reservation shows as a free descriptor at the edge.
  `define DUAL_DROP_EDGE(unit, lane) \
    always @(negedge clk) begin \
      if (tracking && unit.rst_n && unit.irq && !irq_before[lane]) begin \
        edge_ids[lane].push_back(unit.feed_push(unit.FEED_RELEASE, unit.cycle - 1, -1, 0, 0, 0, 0)); \
        edge_reserved[lane].push_back((1 << desc_log2) - int'(16'(unit.desc_prod_seen - unit.desc_cons_view))); \
        drop_edges[lane]++; \
      end \
      irq_before[lane] = unit.irq; \
    end

  `define DUAL_DROP_RESOLVE(unit, lane) \
    forever begin \
      int unsigned id; \
      logic [31:0] value; \
      logic [1:0] response; \
      int index; \
      int fresh; \
      int reserved; \
      while (edge_ids[lane].size() == 0) @(posedge clk); \
      id = edge_ids[lane].pop_front(); \
      reserved = edge_reserved[lane].pop_front(); \
      index = -1; \
      unit.reg_write_strobe(REG_IRQ_STATUS, 32'h1 << IRQ_DROP, 4'hF, response); \
      unit.read_ok(CNT_DROP_DESC, value); \
      fresh = int'(value - drop_desc_known[lane]); \
      drop_desc_known[lane] = value; \
      if (fresh > 1) \
        check_fail($sformatf("unit %0d: %0d DROP_DESC behind one drop interrupt, so their release cycles are unknown", \
                             lane + 1, fresh)); \
      if (fresh > 0) begin \
        longint desc[32]; \
        longint care[32]; \
        int outcome; \
        int skip; \
        skip = reserved; \
        for (int k = 0; k < crs_model_expected_count(unit.model) && index < 0; k++) begin \
          void'(crs_model_get_expected(unit.model, k, desc, care, outcome)); \
          if (outcome != CRS_OUTCOME_DROP_SLOT && !unit.released.exists(k)) begin \
            if (skip == 0) index = k; \
            else skip--; \
          end \
        end \
        check(index >= 0 && reserved >= 0 && reserved <= 1, \
              $sformatf("unit %0d: DROP_DESC with %0d descriptors reserved, no trigger in the model to release", \
                        lane + 1, reserved)); \
        if (index >= 0) unit.released[index] = 1; \
        desc_releases[lane]++; \
      end \
      foreach (unit.feed[i]) begin \
        if (unit.feed[i].id == id) begin \
          unit.feed[i].a = index; \
          unit.feed[i].ready = 1; \
        end \
      end \
    end

  `DUAL_DROP_EDGE(u1, 0)
  `DUAL_DROP_EDGE(u2, 1)

  initial begin
    wait (tracking);
    fork
      `DUAL_DROP_RESOLVE(u1, 0)
      `DUAL_DROP_RESOLVE(u2, 1)
    join_none
  end

  `define DUAL_COUNTS(unit, lane) \
    begin \
      unit.read_ok(CNT_TRIGGERS, counts[lane][0]); \
      unit.read_ok(CNT_RETRIGGERS, counts[lane][1]); \
      unit.read_ok(CNT_RECORDS, counts[lane][2]); \
      unit.read_ok(CNT_DROPS, counts[lane][3]); \
      unit.read_ok(CNT_DROP_SLOT, counts[lane][4]); \
      unit.read_ok(CNT_DROP_DESC, counts[lane][5]); \
      unit.read_ok(CNT_DROP_DESC_ERR, counts[lane][6]); \
      unit.read_ok(CNT_TRUNCATED, counts[lane][7]); \
    end

  task automatic report(int lane, logic [31:0] counts[8]);
    $write("instance %0d: impacts injected %0d, triggers %0d, retriggers %0d, records %0d, drops %0d ", lane + 1,
           injected[lane], counts[0], counts[1], counts[2], counts[3]);
    $display("(DROP_SLOT %0d, DROP_DESC %0d, DROP_DESC_ERR %0d), truncated %0d", counts[4], counts[5], counts[6],
             counts[7]);
    $display("instance %0d: drop interrupts %0d, DROP_DESC releases told to the model %0d", lane + 1,
             drop_edges[lane], desc_releases[lane]);
  endtask

  // The consumers stop until both rings of both instances are full: the descriptor ring holds only
  // unconsumed records, and TRUNCATED and DROP_DESC have grown since the stop.
  `define DUAL_RING_STATE(unit, lane) \
    begin \
      unit.read_ok(CNT_TRUNCATED, truncated[lane]); \
      unit.read_ok(CNT_DROP_DESC, dropped[lane]); \
      waiting[lane] = int'(16'(unit.desc_prod_seen - unit.desc_cons_view)); \
      full[lane] = waiting[lane] == int'(unit.desc_count()) && truncated[lane] != truncated_before[lane] && \
                   dropped[lane] != dropped_before[lane]; \
    end

  task automatic consumer_stall();
    logic [31:0] truncated[2];
    logic [31:0] dropped[2];
    logic [31:0] truncated_before[2];
    logic [31:0] dropped_before[2];
    int waiting[2];
    bit full[2];
    longint unsigned start;
    longint unsigned limit;
    if (stall_after >= events) begin
      check_fail($sformatf("stall: impact %0d of %0d never comes", stall_after, events));
      return;
    end
    wait (stall_frame != 0);
    while (u1.u_adc.frame < stall_frame) u1.wait_cycles(256);
    u1.consumer_hold = 1;
    u2.consumer_hold = 1;
    start = u1.cycle;
    `DUAL_RING_STATE(u1, 0)
    `DUAL_RING_STATE(u2, 1)
    truncated_before = truncated;
    dropped_before = dropped;

    // give up once every impact has rung out, so the drain still finds a consumer
    limit = (last_onset[0] > last_onset[1] ? last_onset[0] : last_onset[1]) + 2000;
    do begin
      u1.wait_cycles(2048);
      `DUAL_RING_STATE(u1, 0)
      `DUAL_RING_STATE(u2, 1)
    end while (!(full[0] && full[1]) && u1.u_adc.frame < limit);
    u1.consumer_hold = 0;
    u2.consumer_hold = 0;

    for (int lane = 0; lane < 2; lane++)
      $display("stalled instance %0d: %0d records waiting, TRUNCATED %0d and DROP_DESC %0d during the stall", lane + 1,
               waiting[lane], truncated[lane] - truncated_before[lane], dropped[lane] - dropped_before[lane]);
    if (full[0] && full[1])
      $display("stall: consumers held for %0d cycles, both rings of both instances full", u1.cycle - start);
    else
      check_fail($sformatf("stall: rings not full after %0d cycles, when the last impact had rung out",
                           u1.cycle - start));
  endtask

  task automatic test_sustained();
    logic [31:0] counts[2][8];
    u_mem.aw_stall_percent = 30;
    u_mem.w_stall_percent = 30;
    u_mem.b_latency_max = 40;
    fork
      `DUAL_BRING_UP(u1, 0)
      `DUAL_BRING_UP(u2, 1)
    join
    tracking = 1;
    fork
      `DUAL_TRAFFIC(u1, 0)
      `DUAL_TRAFFIC(u2, 1)
      if (stall_after >= 0) consumer_stall();
    join
    `DUAL_COUNTS(u1, 0)
    `DUAL_COUNTS(u2, 1)
    for (int lane = 0; lane < 2; lane++) begin
      report(lane, counts[lane]);
      check(edge_ids[lane].size() == 0 && counts[lane][5] == 32'(desc_releases[lane]),
            $sformatf("unit %0d: DROP_DESC %0d, releases told to the model %0d, %0d drop interrupts unresolved",
                      lane + 1, counts[lane][5], desc_releases[lane], edge_ids[lane].size()));
    end
    check(counts[0][0] + counts[1][0] > 0, "no trigger in either instance");
  endtask

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("events=%d", events));
    void'($value$plusargs("rate=%f", rate));
    void'($value$plusargs("w=%d", window));
    void'($value$plusargs("p=%d", pretrigger));
    void'($value$plusargs("holdoff=%d", holdoff));
    void'($value$plusargs("pages=%d", pages));
    void'($value$plusargs("desc_log2=%d", desc_log2));
    void'($value$plusargs("poll=%d", poll));
    void'($value$plusargs("stall=%d", stall_after));
    void'($value$plusargs("watchdog=%d", u1.watchdog_limit));
    // a slow consumer publishes no progress between its polls
    if (u1.watchdog_limit < 400000 + longint'(poll)) u1.watchdog_limit = 400000 + longint'(poll);
    u2.watchdog_limit = u1.watchdog_limit;
    u1.watchdog_armed = 1;
    u2.watchdog_armed = 1;
    $display("tb_dual: test %s, seed %0d, %0d events per instance at %0.1f per second, W %0d, P %0d, hold-off %0d",
             test_name, seed, events, rate, window, pretrigger, holdoff);
    $display("tb_dual: %0d descriptors, payload ring of %0d pages, consumer polls every %0d cycles",
             1 << desc_log2, pages, poll);
    if (stall_after >= 0)
      $display("tb_dual: consumers stop at impact %0d until both rings of both instances are full", stall_after);
    if (test_name == "sustained") test_sustained();
    else check_fail($sformatf("unknown test %s", test_name));
    u1.summary(test_name);
    u2.summary(test_name);
    $display("memory: %0d bursts, %0d beats, %0d error responses, at most %0d outstanding", u_mem.bursts_done,
             u_mem.beats_done, u_mem.error_responses, u_mem.outstanding_max);
    report_result("tb_dual");
    $finish;
  end

endmodule
