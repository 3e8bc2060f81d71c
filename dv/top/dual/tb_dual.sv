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
  string test_name = "sustained";
  longint unsigned last_onset[2] = '{0, 0};
  int injected[2] = '{0, 0};

  // Poisson onsets at the requested rate, 4,000,000 frames per second
  function automatic longint unsigned next_gap();
    real uniform = (real'($urandom_range(1000000)) + 1.0) / 1000002.0;
    return longint'(-4.0e6 / rate * $ln(uniform)) + 1;
  endfunction

  `define DUAL_BRING_UP(unit, lane) \
    begin \
      unit.reset_block(8); \
      unit.start_consumer(); \
      unit.set_rings(32'h1000_0000 + 32'h0100_0000 * (lane), 4, 32'h2000_0000 + 32'h0100_0000 * (lane), 8); \
      unit.flush(); \
      unit.u_adc.start(); \
      unit.wait_init_done(); \
      unit.build_ensemble(1, 64, 5, 30); \
      unit.load_bank(1, 64, 5, 16'hD000 + 16'(lane)); \
      unit.flush(); \
      unit.check_bank(1, 4); \
      unit.set_window(1024, 256); \
      unit.set_holdoff(1024); \
      unit.set_coinc(2, 64); \
      unit.set_classify(1, 80); \
      unit.set_irq_enable(32'h3FFF); \
      unit.set_ctrl(1, 1, 1); \
      unit.commit_ok(); \
      unit.read_check(REG_INSTANCE, "INSTANCE"); \
    end

  `define DUAL_TRAFFIC(unit, lane) \
    begin \
      longint unsigned onset = unit.u_adc.frame + 300; \
      for (int i = 0; i < events; i++) begin \
        unit.u_adc.add_random_impact(onset); \
        injected[lane]++; \
        last_onset[lane] = onset; \
        onset += next_gap(); \
      end \
      while (unit.u_adc.frame < last_onset[lane] + 3000) unit.wait_cycles(4096); \
      unit.wait_frames(64); \
      unit.drain(600000); \
      unit.check_counters(); \
      unit.watchdog_armed = 0; \
    end

  task automatic report(int lane, logic [31:0] triggers, logic [31:0] retriggers, logic [31:0] records,
                        logic [31:0] drops);
    $display("instance %0d: impacts injected %0d, triggers %0d, retriggers %0d, records %0d, drops %0d", lane + 1,
             injected[lane], triggers, retriggers, records, drops);
  endtask

  task automatic test_sustained();
    logic [31:0] counts[2][4];
    u_mem.aw_stall_percent = 30;
    u_mem.w_stall_percent = 30;
    u_mem.b_latency_max = 40;
    fork
      `DUAL_BRING_UP(u1, 0)
      `DUAL_BRING_UP(u2, 1)
    join
    fork
      `DUAL_TRAFFIC(u1, 0)
      `DUAL_TRAFFIC(u2, 1)
    join
    u1.read_ok(CNT_TRIGGERS, counts[0][0]);
    u1.read_ok(CNT_RETRIGGERS, counts[0][1]);
    u1.read_ok(CNT_RECORDS, counts[0][2]);
    u1.read_ok(CNT_DROPS, counts[0][3]);
    u2.read_ok(CNT_TRIGGERS, counts[1][0]);
    u2.read_ok(CNT_RETRIGGERS, counts[1][1]);
    u2.read_ok(CNT_RECORDS, counts[1][2]);
    u2.read_ok(CNT_DROPS, counts[1][3]);
    for (int lane = 0; lane < 2; lane++) report(lane, counts[lane][0], counts[lane][1], counts[lane][2], counts[lane][3]);
    check(counts[0][0] + counts[1][0] > 0, "no trigger in either instance");
  endtask

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("events=%d", events));
    void'($value$plusargs("rate=%f", rate));
    void'($value$plusargs("watchdog=%d", u1.watchdog_limit));
    u2.watchdog_limit = u1.watchdog_limit;
    u1.watchdog_armed = 1;
    u2.watchdog_armed = 1;
    $display("tb_dual: test %s, seed %0d, %0d events per instance at %0.1f per second", test_name, seed, events, rate);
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
