module crs_tb_axi_mem
  import crs_tb_pkg::*;
(
    input  logic        clk,
    input  logic        rst_n,
    input  logic        m_axi_awvalid,
    output logic        m_axi_awready,
    input  logic [31:0] m_axi_awaddr,
    input  logic [ 7:0] m_axi_awlen,
    input  logic [ 2:0] m_axi_awsize,
    input  logic [ 1:0] m_axi_awburst,
    input  logic [ 3:0] m_axi_awcache,
    input  logic [ 2:0] m_axi_awprot,
    input  logic        m_axi_wvalid,
    output logic        m_axi_wready,
    input  logic [63:0] m_axi_wdata,
    input  logic [ 7:0] m_axi_wstrb,
    input  logic        m_axi_wlast,
    output logic        m_axi_bvalid,
    input  logic        m_axi_bready,
    output logic [ 1:0] m_axi_bresp
);

  // backpressure and latency knobs
  int unsigned aw_stall_percent = 20;
  int unsigned w_stall_percent = 20;
  int unsigned b_latency_min = 1;
  int unsigned b_latency_max = 12;

  // error rules: an address range, and a count of bursts to answer with an error
  typedef struct {
    longint unsigned low;
    longint unsigned high;
    logic [1:0] response;
    int remaining;
  } error_rule_t;
  error_rule_t address_rules[$];
  longint unsigned error_at_burst[$];
  logic [1:0] error_at_response[$];

  typedef struct {
    logic [31:0] address;
    int beats;
  } burst_t;
  burst_t bursts_open[$];
  logic [63:0] beats_held[$];
  logic last_held[$];

  typedef struct {
    longint unsigned due;
    logic [1:0] response;
    logic [31:0] address;
  } response_t;
  response_t responses[$];

  // a response whose burst address matches (address & hold_mask) == hold_match waits while hold is set;
  // holding shows that one is waiting
  bit hold = 0;
  logic [31:0] hold_mask = 0;
  logic [31:0] hold_match = 0;
  bit holding = 0;

  longint unsigned cycle = 0;
  longint unsigned bursts_done = 0;
  longint unsigned beats_done = 0;
  longint unsigned error_responses = 0;
  int unsigned outstanding = 0;
  int unsigned outstanding_max = 0;

  // bursts as they complete, for the testbench monitors
  typedef struct {
    logic [31:0] address;
    int beats;
    logic [1:0] response;
    longint unsigned cycle;
    logic [63:0] first_beat;
  } completed_t;
  completed_t completed[$];

  function automatic void inject_address(longint unsigned low, longint unsigned high, logic [1:0] response,
                                         int times);
    error_rule_t rule;
    rule.low = low;
    rule.high = high;
    rule.response = response;
    rule.remaining = times;
    address_rules.push_back(rule);
  endfunction

  // answer burst number (counted from 0 since reset of the model) with an error
  function automatic void inject_count(longint unsigned burst, logic [1:0] response);
    error_at_burst.push_back(burst);
    error_at_response.push_back(response);
  endfunction

  function automatic logic [1:0] decide_response(logic [31:0] address, int beats);
    logic [1:0] response = RESP_OKAY;
    foreach (error_at_burst[i]) begin
      if (error_at_burst[i] == bursts_done) begin
        response = error_at_response[i];
        error_at_burst.delete(i);
        error_at_response.delete(i);
        break;
      end
    end
    foreach (address_rules[i]) begin
      if (response == RESP_OKAY && address_rules[i].remaining != 0 &&
          longint'(address) + 8 * beats > address_rules[i].low && longint'(address) <= address_rules[i].high) begin
        response = address_rules[i].response;
        if (address_rules[i].remaining > 0) address_rules[i].remaining--;
      end
    end
    return response;
  endfunction

  function automatic void clear();
    bursts_open.delete();
    beats_held.delete();
    last_held.delete();
    responses.delete();
    outstanding = 0;
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      clear();
      m_axi_awready <= 0;
      m_axi_wready <= 0;
      m_axi_bvalid <= 0;
      m_axi_bresp <= 0;
    end else begin
      // address channel
      if (m_axi_awvalid && m_axi_awready) begin
        burst_t burst;
        burst.address = m_axi_awaddr;
        burst.beats = int'(m_axi_awlen) + 1;
        check(m_axi_awaddr[2:0] == 0, $sformatf("memory: AW address %h not 8-byte aligned", m_axi_awaddr));
        check(m_axi_awlen < 16, $sformatf("memory: AW at %h has %0d beats, more than 16", m_axi_awaddr,
                                          burst.beats));
        check((m_axi_awaddr & 32'hFFF) + 8 * burst.beats <= 4096,
              $sformatf("memory: AW at %h, %0d beats, crosses a 4 KB boundary", m_axi_awaddr, burst.beats));
        check(m_axi_awsize == 3 && m_axi_awburst == 2'b01 && m_axi_awcache == 4'b0011 && m_axi_awprot == 0,
              $sformatf("memory: AW at %h size %0d burst %0d cache %b prot %b", m_axi_awaddr, m_axi_awsize,
                        m_axi_awburst, m_axi_awcache, m_axi_awprot));
        bursts_open.push_back(burst);
        outstanding++;
        if (outstanding > outstanding_max) outstanding_max = outstanding;
      end

      // data channel, beats may arrive ahead of their address
      if (m_axi_wvalid && m_axi_wready) begin
        check(m_axi_wstrb == 8'hFF, $sformatf("memory: W strobe %h", m_axi_wstrb));
        beats_held.push_back(m_axi_wdata);
        last_held.push_back(m_axi_wlast);
      end

      // complete the oldest burst once all its beats are held
      if (bursts_open.size() > 0 && beats_held.size() >= bursts_open[0].beats) begin
        automatic burst_t burst = bursts_open.pop_front();
        response_t response;
        completed_t done;
        response.response = decide_response(burst.address, burst.beats);
        response.address = burst.address;
        for (int beat = 0; beat < burst.beats; beat++) begin
          automatic logic last = last_held.pop_front();
          automatic logic [63:0] data = beats_held.pop_front();
          check(last == (beat == burst.beats - 1),
                $sformatf("memory: burst at %h beat %0d of %0d has WLAST %0b", burst.address, beat,
                          burst.beats, last));
          beats_done++;
          // error bursts are stored too, so a PAYLOAD_ERR record keeps a payload to compare
          memory_write(longint'(burst.address) + 8 * beat, data);
          if (beat == 0) done.first_beat = data;
        end
        response.due = cycle + $urandom_range(b_latency_max, b_latency_min);
        if (responses.size() > 0 && responses[$].due > response.due) response.due = responses[$].due;
        if (response.response != RESP_OKAY) error_responses++;
        responses.push_back(response);
        done.address = burst.address;
        done.beats = burst.beats;
        done.response = response.response;
        done.cycle = cycle;
        completed.push_back(done);
        bursts_done++;
      end

      // responses in address order
      if (m_axi_bvalid && m_axi_bready) begin
        m_axi_bvalid <= 0;
        outstanding--;
      end else if (!m_axi_bvalid && responses.size() > 0 && responses[0].due <= cycle &&
                   !(hold && (responses[0].address & hold_mask) == hold_match)) begin
        automatic response_t response = responses.pop_front();
        m_axi_bvalid <= 1;
        m_axi_bresp <= response.response;
      end

      holding = hold && responses.size() > 0 && (responses[0].address & hold_mask) == hold_match;

      m_axi_awready <= $urandom_range(99) >= aw_stall_percent;
      m_axi_wready <= $urandom_range(99) >= w_stall_percent;
    end
  end

endmodule
