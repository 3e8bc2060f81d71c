`timescale 1ns / 1ps

// the full run's shards on their own, without the testbench hooks into the design's arrays, so that the
// simulator evaluates the design once per edge and the build can take full optimization
module tb_stream;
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

  task automatic finish(int timeout = 400000);
    u0.wait_frames(64);
    u0.drain(timeout);
    u0.check_counters();
  endtask

  `include "tb_top_stream.svh"

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    void'($value$plusargs("watchdog=%d", u0.watchdog_limit));
    u0.watchdog_armed = 1;
    $display("tb_stream: test stream, seed %0d", seed);
    test_stream();
    u0.summary("stream");
    $display("memory: %0d bursts, %0d beats, %0d error responses, at most %0d outstanding", u_mem.bursts_done,
             u_mem.beats_done, u_mem.error_responses, u_mem.outstanding_max);
    report_result("tb_stream");
    $finish;
  end

endmodule
