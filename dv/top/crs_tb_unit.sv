module crs_tb_unit
  import crs_tb_pkg::*;
  import crs_model_pkg::*;
#(
    parameter int INSTANCE = 0
) (
    input  logic        clk,
    output logic        rst_n,
    output logic        m_axi_awvalid,
    input  logic        m_axi_awready,
    output logic [31:0] m_axi_awaddr,
    output logic [ 7:0] m_axi_awlen,
    output logic [ 2:0] m_axi_awsize,
    output logic [ 1:0] m_axi_awburst,
    output logic [ 3:0] m_axi_awcache,
    output logic [ 2:0] m_axi_awprot,
    output logic        m_axi_wvalid,
    input  logic        m_axi_wready,
    output logic [63:0] m_axi_wdata,
    output logic [ 7:0] m_axi_wstrb,
    output logic        m_axi_wlast,
    input  logic        m_axi_bvalid,
    output logic        m_axi_bready,
    input  logic [ 1:0] m_axi_bresp
);

  logic time_sync = 0;
  logic irq;
  logic s_adc_valid;
  logic [3:0] s_adc_channel;
  logic [13:0] s_adc_data;
  logic s_axil_awvalid;
  logic s_axil_awready;
  logic [17:0] s_axil_awaddr;
  logic [2:0] s_axil_awprot;
  logic s_axil_wvalid;
  logic s_axil_wready;
  logic [31:0] s_axil_wdata;
  logic [3:0] s_axil_wstrb;
  logic s_axil_bvalid;
  logic s_axil_bready;
  logic [1:0] s_axil_bresp;
  logic s_axil_arvalid;
  logic s_axil_arready;
  logic [17:0] s_axil_araddr;
  logic [2:0] s_axil_arprot;
  logic s_axil_rvalid;
  logic s_axil_rready;
  logic [31:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;

  initial rst_n = 0;

  crs_top u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .instance_id(2'(INSTANCE)),
      .time_sync(time_sync),
      .s_adc_valid(s_adc_valid),
      .s_adc_channel(s_adc_channel),
      .s_adc_data(s_adc_data),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr(s_axil_awaddr),
      .s_axil_awprot(s_axil_awprot),
      .s_axil_wvalid(s_axil_wvalid),
      .s_axil_wready(s_axil_wready),
      .s_axil_wdata(s_axil_wdata),
      .s_axil_wstrb(s_axil_wstrb),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_bready(s_axil_bready),
      .s_axil_bresp(s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr(s_axil_araddr),
      .s_axil_arprot(s_axil_arprot),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(s_axil_rready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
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
      .m_axi_bresp(m_axi_bresp),
      .irq(irq)
  );

  crs_tb_adc u_adc (
      .clk(clk),
      .s_adc_valid(s_adc_valid),
      .s_adc_channel(s_adc_channel),
      .s_adc_data(s_adc_data)
  );

  crs_tb_axil u_axil (
      .clk(clk),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr(s_axil_awaddr),
      .s_axil_awprot(s_axil_awprot),
      .s_axil_wvalid(s_axil_wvalid),
      .s_axil_wready(s_axil_wready),
      .s_axil_wdata(s_axil_wdata),
      .s_axil_wstrb(s_axil_wstrb),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_bready(s_axil_bready),
      .s_axil_bresp(s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr(s_axil_araddr),
      .s_axil_arprot(s_axil_arprot),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(s_axil_rready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp)
  );

  // cycle count, the time base of every model call
  longint unsigned cycle = 0;
  longint unsigned reset_cycle = 0;
  int unsigned resets = 0;

  // ring layout as last written with OKAY, and the consumer's indices as sent
  logic [31:0] desc_base = 0;
  int unsigned desc_log2 = 4;
  logic [31:0] pay_base = 0;
  int unsigned pay_pages = 1;
  bit ring_enabled = 0;
  logic [15:0] desc_cons_view = 0;
  logic [31:0] pay_cons_view = 0;

  // what the port monitors saw since reset
  logic [15:0] desc_prod_seen = 0;
  logic [31:0] pay_ptr_seen = 0;
  int unsigned payload_errors_seen = 0;
  int unsigned desc_errors_seen = 0;
  int unsigned desc_halves_ok = 0;

  // scoreboard tallies
  int unsigned records_checked = 0;
  int unsigned records_at_reset = 0;
  longint unsigned payload_bytes = 0;
  longint unsigned samples_coded = 0;
  longint unsigned last_event = 0;
  bit have_last = 0;
  longint unsigned last_timestamp = 0;
  logic [31:0] last_pay_end = 0;
  int unsigned time_loads = 0;
  int unsigned observed_flags = 0;
  // samples a WINDOW_UE record's rebuilt window may differ in: four per uncorrectable ring word, or any number (-1)
  // after an uncorrectable transform or coder word
  int ue_samples_allowed = 4;
  // per event number, where a test knows them: whether the record must carry WINDOW_UE, and the samples its
  // rebuilt window may differ in (overrides ue_samples_allowed)
  bit window_ue_expected[int];
  int ue_samples_by_event[int];
  // events whose payload start, end or length the test flipped twice in the record writer: the record is flagged
  // but its window is sound, so its start, length, payload and rebuilt window must all be exact
  bit pay_info_upset[int];
  int unsigned latency_max = 0;
  longint unsigned latency_sum = 0;
  int unsigned latency_count = 0;
  int unsigned latency_limit = 80000;
  int unsigned latency_missing = 0;

  // records whose class or feature entries the model left out of the comparison, and an open text file
  // that takes the feature entries 56 to 62 and model window of every other record
  int unsigned records_loose = 0;
  // records whose readout the model's age tests ended
  int unsigned records_age_ended = 0;

  // ABORTED records checked, and whether their payload must be an exact prefix of the model's stream (not so
  // after a flip that could have changed a sample before the event was ended)
  int unsigned records_aborted = 0;
  bit aborted_payload_exact = 1;
  int unsigned desc_errors_at_last = 0;
  int energy_dump = 0;

  // last write burst with an error response, as AXI_ERR_ADDR and AXI_ERR_INFO should show it
  logic [31:0] axi_error_address = 0;
  logic [2:0] axi_error_info = 0;

  // one line per checked record and per latency, for the full run's summary, and the model's event of every
  // checked record for the float64 pipeline
  int record_log = 0;
  chandle event_dump = null;

  // software consumer
  int unsigned consumer_lag = 0;
  bit consumer_hold = 0;
  int unsigned consumer_poll = 200;
  int unsigned consumer_epoch = 0;
  logic [15:0] consumed = 0;
  logic [15:0] prod_read = 0;
  int unsigned drop_desc_seen = 0;
  bit track_drop_desc = 0;
  bit released[int];
  bit recorded[int];

  // cycle watchdog
  longint unsigned progress_cycle = 0;
  longint unsigned watchdog_limit = 400000;
  bit watchdog_armed = 0;

  chandle model = null;
  bit trace_axi = 0;
  initial trace_axi = $test$plusargs("trace_axi");
  bit model_reset_pending = 0;

  function automatic void note_progress();
    progress_cycle = cycle;
  endfunction

  always @(posedge clk) begin
    if (watchdog_armed && cycle > progress_cycle + watchdog_limit)
      $fatal(1, "unit %0d: no record or register progress for %0d cycles (cycle %0d)", INSTANCE,
             watchdog_limit, cycle);
  end

  // model feed, held in cycle order until every earlier write has its response

  localparam int FEED_ADC = 0;
  localparam int FEED_IDLE = 1;
  localparam int FEED_WRITE = 2;
  localparam int FEED_SYNC = 3;
  localparam int FEED_RELEASE = 4;
  localparam int FEED_BANK_UPSET = 5;
  localparam int FEED_FE_UPSET = 6;
  localparam int FEED_TRIGGER_FAIL = 7;

  typedef struct {
    int kind;
    longint cycle;
    int a;
    int b;
    int c;
    int d;
    bit ready;
    int unsigned id;
  } feed_t;
  feed_t feed[$];
  int unsigned feed_id = 0;
  int unsigned write_mismatches = 0;

  function automatic int unsigned feed_push(int kind, longint at, int a, int b, int c, int d, bit ready);
    feed_t entry;
    entry.kind = kind;
    entry.cycle = at;
    entry.a = a;
    entry.b = b;
    entry.c = c;
    entry.d = d;
    entry.ready = ready;
    entry.id = feed_id++;
    feed.push_back(entry);
    return entry.id;
  endfunction

  function automatic void feed_flush();
    while (feed.size() > 0 && feed[0].ready) begin
      feed_t entry = feed.pop_front();
      if (model == null) continue;
      case (entry.kind)
        FEED_ADC: crs_model_adc(model, entry.cycle, entry.a, entry.b);
        FEED_IDLE: crs_model_idle(model, entry.cycle);
        FEED_WRITE: begin
          int predicted = crs_model_reg_write(model, entry.cycle, entry.a, entry.b, entry.c, entry.d);
          if (predicted >= 0 && predicted != entry.d) begin
            write_mismatches++;
            check_fail($sformatf("unit %0d: write %05h = %08h strobe %h at cycle %0d: expected response %0d, seen %0d",
                                 INSTANCE, entry.a, entry.b, entry.c, entry.cycle, predicted, entry.d));
          end else if (predicted >= 0) begin
            check_pass();
          end
        end
        FEED_SYNC: crs_model_time_sync(model, entry.cycle);
        FEED_RELEASE: crs_model_slot_release(model, entry.cycle, entry.a);
        FEED_BANK_UPSET: crs_model_bank_upset(model, entry.cycle, entry.a, entry.b, entry.c, entry.d);
        FEED_FE_UPSET: crs_model_fe_upset(model, entry.cycle, entry.a, entry.b);
        FEED_TRIGGER_FAIL: crs_model_trigger_check_fail(model, entry.cycle, entry.a);
        default: ;
      endcase
    end
  endfunction

  // bits flipped in a tree bank word by the testbench, told to the model in cycle order
  function automatic void note_bank_upset(int bank, bit root, int address, int bits);
    void'(feed_push(FEED_BANK_UPSET, cycle, bank, int'(root), address, bits, 1));
  endfunction

  // A failed control check of the trigger turns away words from the next port cycle on. The note is held
  // and pushed ahead of that cycle's word, because the caller can run before or after the port recorder
  // in its own cycle.
  int trigger_fail_words = 0;
  longint unsigned trigger_fail_cycle = 0;

  function automatic void note_trigger_check_fail(int words);
    trigger_fail_words = words;
    trigger_fail_cycle = cycle;
  endfunction

  // bits flipped in a channel's front-end state while no word of it is in the front end
  function automatic void note_fe_upset(int channel, int bits);
    void'(feed_push(FEED_FE_UPSET, cycle, channel, bits, 0, 0, 1));
  endfunction

  // port monitors

  logic [17:0] lite_aw[$];
  logic [35:0] lite_w[$];
  typedef struct {
    int unsigned id;
    logic [17:0] address;
    logic [31:0] data;
    logic [15:0] old_desc_cons;
    logic [31:0] old_pay_cons;
  } lite_write_t;
  lite_write_t lite_pending[$];

  typedef struct {
    logic [31:0] address;
    int beats;
    int kind;
    int event_index;
    longint unsigned cycle;
  } burst_t;
  localparam int BURST_PAYLOAD = 0;
  localparam int BURST_DESC_LOW = 1;
  localparam int BURST_DESC_HIGH = 2;
  localparam int BURST_STRAY = 3;
  localparam int BURST_DESC_REWRITE = 4;
  int unsigned desc_rewrites = 0;
  burst_t axi_aw[$];
  logic [63:0] axi_w[$];
  logic axi_w_last[$];
  burst_t axi_b[$];
  int desc_low_index = -1;
  logic [1:0] desc_low_response = 0;
  longint unsigned desc_low_cycle = 0;
  bit time_sync_last = 0;
  bit irq_last = 0;
  bit adc_was_valid = 0;

  // window close per trigger index, for the decision latency
  longint unsigned window_close[int];

  // ABORTED records published before their window closed, which have no decision latency
  int unsigned aborted_early = 0;

  // word 0 of the descriptor whose high half this is, read back from the memory model
  function automatic bit aborted_early_allowed(burst_t burst);
    logic [63:0] word0 = memory_read(longint'(burst.address) - 128);
    return (observed_flags & CRS_ABORTED_FLAG) != 0 && word0[16+FLAG_ABORTED];
  endfunction

  function automatic longint unsigned desc_count();
    return longint'(1) << desc_log2;
  endfunction

  function automatic longint unsigned pay_size();
    return longint'(pay_pages) * 4096;
  endfunction

  function automatic burst_t classify_burst(logic [31:0] address, int beats);
    burst_t burst;
    longint unsigned offset;
    burst.address = address;
    burst.beats = beats;
    burst.event_index = -1;
    burst.cycle = cycle;
    burst.kind = BURST_STRAY;
    if (address >= desc_base && longint'(address) < longint'(desc_base) + 256 * desc_count()) begin
      offset = address - desc_base;
      burst.kind = offset[7] ? BURST_DESC_HIGH : BURST_DESC_LOW;
      if (beats == 4 && offset[7:0] == 0) begin
        // words 0 to 3 written again after an uncorrectable descriptor word, before or after the high half's response
        burst.kind = BURST_DESC_REWRITE;
        desc_rewrites++;
        check((offset >> 8) == (desc_prod_seen & (desc_count() - 1)) ||
              (offset >> 8) == ((desc_prod_seen - 1) & (desc_count() - 1)),
              $sformatf("unit %0d: descriptor rewrite to slot %0d, expected slot %0d or the one before", INSTANCE,
                        offset >> 8, desc_prod_seen & (desc_count() - 1)));
      end else begin
        check(offset[6:0] == 0 && beats == 16,
              $sformatf("unit %0d: descriptor burst at %h with %0d beats, expected 16 at a 128-byte half",
                        INSTANCE, address, beats));
        check((offset >> 8) == (desc_prod_seen & (desc_count() - 1)),
              $sformatf("unit %0d: descriptor write to slot %0d, expected slot %0d (DESC_PROD %0d)", INSTANCE,
                        offset >> 8, desc_prod_seen & (desc_count() - 1), desc_prod_seen));
        check(16'(desc_prod_seen - desc_cons_view) < desc_count(),
              $sformatf("unit %0d: descriptor %0d written while DESC_CONS is %0d, ring of %0d", INSTANCE,
                        desc_prod_seen, desc_cons_view, desc_count()));
      end
    end else if (address >= pay_base && longint'(address) < longint'(pay_base) + pay_size()) begin
      burst.kind = BURST_PAYLOAD;
      check(longint'(address) == longint'(pay_base) + longint'(pay_ptr_seen) % pay_size(),
            $sformatf("unit %0d: payload burst at %h, expected %h (byte count %0d)", INSTANCE, address,
                      longint'(pay_base) + longint'(pay_ptr_seen) % pay_size(), pay_ptr_seen));
      check(32'(pay_ptr_seen + 8 * beats - pay_cons_view) <= pay_size(),
            $sformatf("unit %0d: payload bytes %0d to %0d written while PAY_CONS is %0d, ring of %0d", INSTANCE,
                      pay_ptr_seen, pay_ptr_seen + 8 * beats, pay_cons_view, pay_size()));
      pay_ptr_seen += 8 * beats;
    end else begin
      check_fail($sformatf("unit %0d: AXI4 write at %h outside both rings", INSTANCE, address));
    end
    return burst;
  endfunction

  always @(posedge clk) begin
    automatic longint unsigned now = cycle;
    cycle <= cycle + 1;

    if (rst_n && model_reset_pending) begin
      // the model's reset comes before any input of the first cycle out of reset
      reset_cycle = now;
      crs_model_reset(model, longint'(now));
      model_reset_pending = 0;
    end

    // a DROP raises irq one cycle after the drop; only DROP is enabled while drops are tracked
    if (rst_n && track_drop_desc && irq && !irq_last && model != null) release_next_unrecorded(now - 1);
    irq_last = irq;

    if (rst_n) begin
      // ADC
      if (trigger_fail_words > 0 && now > trigger_fail_cycle) begin
        void'(feed_push(FEED_TRIGGER_FAIL, now, trigger_fail_words, 0, 0, 0, 1));
        trigger_fail_words = 0;
      end
      if (s_adc_valid) void'(feed_push(FEED_ADC, now, int'(s_adc_channel), int'($signed(s_adc_data)), 0, 0, 1));
      else void'(feed_push(FEED_IDLE, now, 0, 0, 0, 0, 1));

      // time_sync, seen by the block two cycles after its rise
      if (time_sync && !time_sync_last) void'(feed_push(FEED_SYNC, now + 2, 0, 0, 0, 0, 1));

      // AXI4-Lite writes: the later of AW and W is the cycle of acceptance
      if (s_axil_awvalid && s_axil_awready) lite_aw.push_back(s_axil_awaddr);
      if (s_axil_wvalid && s_axil_wready) lite_w.push_back({s_axil_wstrb, s_axil_wdata});
      while (lite_aw.size() > 0 && lite_w.size() > 0) begin
        lite_write_t write;
        automatic logic [35:0] data = lite_w.pop_front();
        write.address = lite_aw.pop_front();
        write.data = data[31:0];
        write.old_desc_cons = desc_cons_view;
        write.old_pay_cons = pay_cons_view;
        write.id = feed_push(FEED_WRITE, now, int'({write.address[17:2], 2'b00}), int'(data[31:0]),
                             int'(data[35:32]), -1, 0);
        if ({write.address[17:2], 2'b00} == REG_DESC_CONS) desc_cons_view = data[15:0];
        if ({write.address[17:2], 2'b00} == REG_PAY_CONS) pay_cons_view = {data[31:3], 3'b000};
        lite_pending.push_back(write);
      end
      if (s_axil_bvalid && s_axil_bready && lite_pending.size() > 0) begin
        automatic lite_write_t write = lite_pending.pop_front();
        foreach (feed[i]) begin
          if (feed[i].id == write.id) begin
            feed[i].d = int'(s_axil_bresp);
            feed[i].ready = 1;
          end
        end
        if (s_axil_bresp != RESP_OKAY) begin
          desc_cons_view = write.old_desc_cons;
          pay_cons_view = write.old_pay_cons;
        end
      end else if (s_axil_bvalid && s_axil_bready) begin
        check_fail($sformatf("unit %0d: AXI4-Lite write response with no write accepted", INSTANCE));
      end

      // AXI4 master
      if (trace_axi && m_axi_awvalid && m_axi_awready)
        $display("unit %0d cycle %0d: AW %h len %0d", INSTANCE, now, m_axi_awaddr, m_axi_awlen);
      if (trace_axi && m_axi_wvalid && m_axi_wready)
        $display("unit %0d cycle %0d: W %h last %0b", INSTANCE, now, m_axi_wdata, m_axi_wlast);
      if (trace_axi && m_axi_bvalid && m_axi_bready)
        $display("unit %0d cycle %0d: B %0d", INSTANCE, now, m_axi_bresp);
      if (m_axi_awvalid && m_axi_awready) axi_aw.push_back(classify_burst(m_axi_awaddr, int'(m_axi_awlen) + 1));
      if (m_axi_wvalid && m_axi_wready) begin
        axi_w.push_back(m_axi_wdata);
        axi_w_last.push_back(m_axi_wlast);
        note_progress();
      end
      while (axi_aw.size() > 0 && axi_w.size() >= axi_aw[0].beats) begin
        automatic burst_t burst = axi_aw.pop_front();
        for (int beat = 0; beat < burst.beats; beat++) begin
          automatic logic [63:0] data = axi_w.pop_front();
          void'(axi_w_last.pop_front());
          if (beat == 0 && burst.kind == BURST_DESC_LOW && model != null)
            burst.event_index = crs_model_find_event(model, int'(data[63:32]));
        end
        axi_b.push_back(burst);
      end
      if (m_axi_bvalid && m_axi_bready) begin
        note_progress();
        if (axi_b.size() == 0) begin
          check_fail($sformatf("unit %0d: AXI4 write response with no complete burst", INSTANCE));
        end else begin
          automatic burst_t burst = axi_b.pop_front();
          if (m_axi_bresp != RESP_OKAY) begin
            axi_error_address = burst.address;
            axi_error_info = {burst.kind == BURST_DESC_LOW || burst.kind == BURST_DESC_HIGH, m_axi_bresp};
          end
          case (burst.kind)
            BURST_PAYLOAD: if (m_axi_bresp != RESP_OKAY) payload_errors_seen++;
            BURST_DESC_LOW: begin
              desc_low_index = burst.event_index;
              desc_low_response = m_axi_bresp;
            end
            BURST_DESC_HIGH: begin
              if (m_axi_bresp == RESP_OKAY && desc_low_response == RESP_OKAY) begin
                desc_prod_seen++;
                // an event ended by a clear during its readout is published before its window closes
                if (desc_low_index >= 0 && !window_close.exists(desc_low_index) && aborted_early_allowed(burst)) begin
                  aborted_early++;
                  $display("unit %0d: ABORTED record of trigger %0d published before its window closed", INSTANCE,
                           desc_low_index);
                end else if (desc_low_index < 0 || !window_close.exists(desc_low_index)) begin
                  latency_missing++;
                  check_fail($sformatf("unit %0d: record of trigger %0d published with no window close seen, %s",
                                       INSTANCE, desc_low_index, "so its decision latency is not measured"));
                end else begin
                  automatic int unsigned latency = int'(now - window_close[desc_low_index]);
                  latency_sum += latency;
                  latency_count++;
                  if (latency > latency_max) latency_max = latency;
                  if (record_log != 0) $fdisplay(record_log, "latency %0d %0d", desc_low_index, latency);
                  check(latency <= latency_limit,
                        $sformatf("unit %0d: trigger %0d decided %0d cycles after its window closed, limit %0d",
                                  INSTANCE, desc_low_index, latency, latency_limit));
                end
              end else begin
                desc_errors_seen++;
              end
              if (desc_low_index >= 0) begin
                void'(feed_push(FEED_RELEASE, now, desc_low_index, 0, 0, 0, 1));
                released[desc_low_index] = 1;
              end
              desc_low_index = -1;
            end
            default: ;
          endcase
        end
      end
      time_sync_last = time_sync;
      feed_flush();
    end
  end

  // window close: the model lists a trigger as ready once its window is complete
  int watch_next = 0;
  int watch_open[$];
  always @(posedge clk) begin
    if (rst_n && model != null) begin
      longint desc[32];
      longint care[32];
      int outcome;
      int still_open[$];
      still_open.delete();
      while (watch_next < crs_model_expected_count(model)) watch_open.push_back(watch_next++);
      foreach (watch_open[i]) begin
        if (crs_model_get_expected(model, watch_open[i], desc, care, outcome) == 1)
          window_close[watch_open[i]] = cycle;
        else still_open.push_back(watch_open[i]);
      end
      watch_open = still_open;
    end
  end

  // reset

  // a read of ID raised together with rst_n, so it is presented in the first cycle after reset
  logic [31:0] first_read_data = 0;
  logic [1:0] first_read_response = 0;
  bit first_read_done = 0;

  task automatic first_cycle_read();
    int unsigned saved = u_axil.delay_percent;
    u_axil.delay_percent = 0;
    first_read_done = 0;
    u_axil.read(REG_ID, first_read_data, first_read_response);
    u_axil.delay_percent = saved;
    first_read_done = 1;
  endtask

  task automatic reset_block(int cycles, bit first_read = 0);
    rst_n <= 0;
    u_axil.abort();
    lite_aw.delete();
    lite_w.delete();
    lite_pending.delete();
    axi_aw.delete();
    axi_w.delete();
    axi_w_last.delete();
    axi_b.delete();
    repeat (cycles) @(posedge clk);
    feed.delete();
    if (model != null) crs_model_free(model);
    model = crs_model_new(INSTANCE);
    crs_model_energies(model, 1);
    window_close.delete();
    watch_next = 0;
    watch_open.delete();
    desc_base = 0;
    desc_log2 = 4;
    pay_base = 0;
    pay_pages = 1;
    ring_enabled = 0;
    desc_cons_view = 0;
    pay_cons_view = 0;
    desc_prod_seen = 0;
    pay_ptr_seen = 0;
    desc_low_index = -1;
    axi_error_address = 0;
    axi_error_info = 0;
    have_last = 0;
    last_pay_end = 0;
    consumed = 0;
    prod_read = 0;
    consumer_epoch++;
    records_at_reset = records_checked;
    triggers_at_clear = 0;
    payload_errors_seen = 0;
    desc_errors_seen = 0;
    desc_errors_at_last = 0;
    drop_desc_seen = 0;
    released.delete();
    recorded.delete();
    window_ue_expected.delete();
    pay_info_upset.delete();
    ue_samples_by_event.delete();
    model_reset_pending = 1;
    rst_n <= 1;
    if (first_read) begin
      fork
        first_cycle_read();
      join_none
    end
    @(posedge clk);
    resets++;
    note_progress();
  endtask

  // register access

  // one server per direction keeps the driver's tasks out of every call site
  typedef struct {
    logic [17:0] address;
    logic [31:0] data;
    logic [3:0] strobe;
  } request_t;
  request_t write_requests[$];
  request_t read_requests[$];
  int unsigned write_issued = 0;
  int unsigned write_completed = 0;
  int unsigned read_issued = 0;
  int unsigned read_completed = 0;
  logic [1:0] write_responses[int unsigned];
  logic [33:0] read_responses[int unsigned];

  initial begin
    forever begin
      request_t request;
      logic [1:0] response;
      while (write_requests.size() == 0) @(posedge clk);
      request = write_requests.pop_front();
      u_axil.write_strobe(request.address, request.data, request.strobe, response);
      write_responses[write_completed++] = response;
    end
  end

  initial begin
    forever begin
      request_t request;
      logic [31:0] data;
      logic [1:0] response;
      while (read_requests.size() == 0) @(posedge clk);
      request = read_requests.pop_front();
      u_axil.read(request.address, data, response);
      read_responses[read_completed++] = {response, data};
    end
  end

  task automatic reg_write_strobe(logic [17:0] address, logic [31:0] data, logic [3:0] strobe,
                                  output logic [1:0] response);
    request_t request;
    int unsigned ticket = write_issued++;
    request.address = address;
    request.data = data;
    request.strobe = strobe;
    write_requests.push_back(request);
    while (!write_responses.exists(ticket)) @(posedge clk);
    response = write_responses[ticket];
    write_responses.delete(ticket);
  endtask

  task automatic reg_write(logic [17:0] address, logic [31:0] data, output logic [1:0] response);
    reg_write_strobe(address, data, 4'hF, response);
    note_progress();
    if (response == RESP_OKAY) begin
      case (address)
        REG_DESC_BASE: desc_base = {data[31:8], 8'h00};
        REG_DESC_COUNT: desc_log2 = data[3:0];
        REG_PAY_BASE: pay_base = {data[31:12], 12'h000};
        REG_PAY_PAGES: pay_pages = data[15:0];
        REG_CTRL: ring_enabled = data[1];
        default: ;
      endcase
    end
  endtask

  task automatic write_expect(logic [17:0] address, logic [31:0] data, logic [1:0] expected);
    logic [1:0] response;
    reg_write(address, data, response);
    check(response == expected,
          $sformatf("unit %0d: write %05h = %08h: expected response %0d, seen %0d", INSTANCE, address, data,
                    expected, response));
  endtask

  task automatic write_ok(logic [17:0] address, logic [31:0] data);
    write_expect(address, data, RESP_OKAY);
  endtask

  task automatic reg_read_raw(logic [17:0] address, output logic [31:0] data, output logic [1:0] response);
    request_t request;
    int unsigned ticket = read_issued++;
    request.address = address;
    request.data = 0;
    request.strobe = 0;
    read_requests.push_back(request);
    while (!read_responses.exists(ticket)) @(posedge clk);
    {response, data} = read_responses[ticket];
    read_responses.delete(ticket);
  endtask

  task automatic reg_read(logic [17:0] address, output logic [31:0] data, output logic [1:0] response);
    reg_read_raw(address, data, response);
    note_progress();
  endtask

  task automatic read_ok(logic [17:0] address, output logic [31:0] data);
    logic [1:0] response;
    reg_read(address, data, response);
    check(response == RESP_OKAY,
          $sformatf("unit %0d: read %05h: expected OKAY, seen response %0d", INSTANCE, address, response));
  endtask

  // a register read compared with the model's value
  task automatic read_check(logic [17:0] address, string name);
    logic [31:0] data;
    int expected;
    read_ok(address, data);
    if (model != null && crs_model_reg_read(model, int'(address), expected) == 1)
      check(data == expected, $sformatf("unit %0d: read %s (%05h): expected %08h, seen %08h", INSTANCE, name,
                                        address, expected, data));
  endtask

  task automatic wait_cycles(int cycles);
    note_progress();
    repeat (cycles) @(posedge clk);
    note_progress();
  endtask

  task automatic wait_frames(int frames);
    longint unsigned target = u_adc.frame + frames;
    note_progress();
    while (u_adc.frame < target) @(posedge clk);
    note_progress();
  endtask

  task automatic pulse_time_sync();
    time_sync <= 1;
    repeat (3) @(posedge clk);
    time_sync <= 0;
    time_loads++;
  endtask

  // configuration

  // writes are queued by the helpers below and sent by flush, so a test expands one writer only
  typedef struct {
    logic [17:0] address;
    logic [31:0] data;
    logic [1:0] expected;
  } queued_write_t;
  queued_write_t queued[$];
  logic [31:0] gain_words[8] = '{default: 32'h0400_0400};

  function automatic void queue_write(logic [17:0] address, logic [31:0] data, logic [1:0] expected = RESP_OKAY);
    queued_write_t write;
    write.address = address;
    write.data = data;
    write.expected = expected;
    queued.push_back(write);
  endfunction

  task automatic flush();
    while (queued.size() > 0) begin
      queued_write_t write = queued.pop_front();
      write_expect(write.address, write.data, write.expected);
    end
  endtask

  function automatic void set_window(int w, int p);
    queue_write(REG_WINDOW, 32'(w) | (32'(p) << 16));
  endfunction

  function automatic void set_holdoff(int frames);
    queue_write(REG_HOLDOFF, 32'(frames));
  endfunction

  function automatic void set_coinc(int count, int window);
    queue_write(REG_COINC, 32'(count) | (32'(window) << 16));
  endfunction

  function automatic void set_filter(int hp_shift, int ms_shift);
    queue_write(REG_FILTER, 32'(hp_shift) | (32'(ms_shift) << 8));
  endfunction

  function automatic void set_ms_min(int unsigned value);
    queue_write(REG_MS_MIN, value);
  endfunction

  function automatic void set_watchdog(int cycles);
    queue_write(REG_WATCHDOG, 32'(cycles));
  endfunction

  function automatic void set_classify(int bank, int margin);
    queue_write(REG_CLASSIFY, 32'(bank) | (32'(margin) << 8));
  endfunction

  function automatic void set_gain(int channel, int gain);
    if (channel % 2 == 0) gain_words[channel / 2][11:0] = 12'(gain);
    else gain_words[channel / 2][27:16] = 12'(gain);
    queue_write(REG_GAIN + 18'(4 * (channel / 2)), gain_words[channel / 2]);
  endfunction

  function automatic void set_thresholds(int multiple);
    for (int i = 0; i < 4; i++) queue_write(REG_THRESH + 18'(4 * i), {4{8'(multiple)}});
  endfunction

  function automatic void set_threshold(int channel, int multiple);
    queue_write(REG_THRESH + 18'(4 * (channel / 4)), 32'(multiple) << (8 * (channel % 4)), RESP_OKAY);
  endfunction

  function automatic void clear_irq(logic [31:0] mask);
    queue_write(REG_IRQ_STATUS, mask);
  endfunction

  function automatic void command(bit bank0_clear, bit bank1_clear, bit counters_clear, bit errlog_pop);
    queue_write(REG_CMD, {28'h0, errlog_pop, counters_clear, bank1_clear, bank0_clear});
  endfunction

  // model triggers before the last COUNTERS_CLEAR, which TRIGGERS no longer counts
  int triggers_at_clear = 0;

  // COUNTERS_CLEAR with no event in flight. Event numbers start again from 1 after it, so every earlier trigger
  // must have its record checked, or a record could be matched to an earlier trigger of the same number.
  task automatic clear_counters();
    if (model != null) begin
      int predicted = crs_model_expected_count(model);
      for (int index = triggers_at_clear; index < predicted; index++)
        check(recorded.exists(index), $sformatf("unit %0d: COUNTERS_CLEAR with model trigger %0d not yet recorded",
                                                INSTANCE, index));
      triggers_at_clear = predicted;
    end
    command(0, 0, 1, 0);
    flush();
    have_last = 0;
    records_at_reset = records_checked;
    payload_errors_seen = 0;
    desc_errors_seen = 0;
    desc_errors_at_last = 0;
    drop_desc_seen = 0;
  endtask

  function automatic void set_irq_enable(logic [31:0] mask);
    queue_write(REG_IRQ_ENABLE, mask);
  endfunction

  function automatic void set_scrub_interval(int cycles);
    queue_write(REG_SCRUB_INTERVAL, 32'(cycles));
  endfunction

  function automatic void set_time_load(longint unsigned value);
    queue_write(REG_TIME_LOAD_LO, value[31:0]);
    queue_write(REG_TIME_LOAD_HI, {16'h0, value[47:32]});
  endfunction

  function automatic void set_ctrl(bit trig_en, bit ring_en, bit scrub_en);
    queue_write(REG_CTRL, {29'h0, scrub_en, ring_en, trig_en});
  endfunction

  function automatic void set_rings(logic [31:0] descriptors, int log2_count, logic [31:0] payload, int pages);
    queue_write(REG_DESC_BASE, descriptors);
    queue_write(REG_DESC_COUNT, 32'(log2_count));
    queue_write(REG_PAY_BASE, payload);
    queue_write(REG_PAY_PAGES, 32'(pages));
  endfunction

  // request a commit and wait for it to apply or be refused; returns REFUSED
  task automatic commit(output bit refused, input int timeout = 200000);
    logic [31:0] value;
    longint unsigned start = cycle;
    queue_write(REG_COMMIT, 1);
    flush();
    do begin
      wait_cycles(64);
      read_ok(REG_COMMIT, value);
      if (cycle > start + timeout) $fatal(1, "unit %0d: commit still pending after %0d cycles", INSTANCE, timeout);
    end while (value[0]);
    refused = value[1];
  endtask

  task automatic commit_ok();
    bit refused;
    commit(refused);
    check(!refused, $sformatf("unit %0d: commit refused, expected applied", INSTANCE));
  endtask

  task automatic wait_init_done();
    logic [31:0] status;
    do begin
      wait_cycles(128);
      read_ok(REG_STATUS, status);
      if (cycle > reset_cycle + 20000) $fatal(1, "unit %0d: INIT_DONE not set 20000 cycles after reset", INSTANCE);
    end while (!status[0]);
  endtask

  // tree ensembles

  logic [55:0] bank_nodes[2][$];
  int bank_roots[2][64];

  function automatic logic [15:0] random_threshold(int feature);
    int value;
    if (feature < 16) value = $urandom_range(3000);
    else if (feature < 32) value = int'($urandom_range(300)) - 1;
    else if (feature < 36) value = $urandom_range(15);
    else if (feature == 36) value = $urandom_range(100);
    else if (feature == 37) value = $urandom_range(16);
    else if (feature == 38) value = $urandom_range(40);
    else if (feature == 39) value = int'($urandom_range(100)) - 1;
    else if (feature < 56) value = $urandom_range(500);
    else if (feature < 63) value = int'($urandom_range(4)) - 2;
    else value = $urandom_range(15);
    return 16'(value);
  endfunction

  // random trees, breadth first, leaves forced at the eighth node of a walk
  function automatic void build_ensemble(int bank, int trees, int classes, int leaf_percent);
    bank_nodes[bank].delete();
    for (int t = 0; t < trees; t++) begin
      int open_nodes[$];
      int open_depth[$];
      bank_roots[bank][t] = bank_nodes[bank].size();
      bank_nodes[bank].push_back(0);
      open_nodes.push_back(bank_roots[bank][t]);
      open_depth.push_back(1);
      while (open_nodes.size() > 0) begin
        int node = open_nodes.pop_front();
        int depth = open_depth.pop_front();
        if (depth == 8 || (depth > 1 && $urandom_range(99) < leaf_percent) || bank_nodes[bank].size() > 8000) begin
          logic [55:0] leaf = 0;
          leaf[55] = 1;
          leaf[54:52] = 3'($urandom_range(classes - 1));
          leaf[15:0] = 16'(int'($urandom_range(2000)) - 1000);
          bank_nodes[bank][node] = leaf;
        end else begin
          logic [55:0] inner = 0;
          int feature = $urandom_range(63);
          int left = bank_nodes[bank].size();
          bank_nodes[bank].push_back(0);
          bank_nodes[bank].push_back(0);
          inner[54:49] = 6'(feature);
          inner[48:33] = random_threshold(feature);
          inner[25:13] = 13'(left);
          inner[12:0] = 13'(left + 1);
          bank_nodes[bank][node] = inner;
          open_nodes.push_back(left);
          open_depth.push_back(depth + 1);
          open_nodes.push_back(left + 1);
          open_depth.push_back(depth + 1);
        end
      end
    end
  endfunction

  // a one-tree ensemble: peak of channel 0 against a threshold
  function automatic void build_stump(int bank, int threshold);
    logic [55:0] node = 0;
    bank_nodes[bank].delete();
    node[54:49] = 0;
    node[48:33] = 16'(threshold);
    node[25:13] = 1;
    node[12:0] = 2;
    bank_nodes[bank].push_back(node);
    node = 0;
    node[55] = 1;
    node[54:52] = 0;
    node[15:0] = 16'd100;
    bank_nodes[bank].push_back(node);
    node[54:52] = 1;
    node[15:0] = 16'd250;
    bank_nodes[bank].push_back(node);
    bank_roots[bank][0] = 0;
  endfunction

  // a bank file from the stimulus generator, loaded into bank_nodes of the given bank
  int file_trees = 0;
  int file_classes = 0;
  int file_id = 0;

  function automatic void read_bank_file(string path, int bank);
    int file = $fopen(path, "r");
    string word;
    int index;
    logic [55:0] value;
    int ignored;
    if (file == 0) $fatal(1, "unit %0d: cannot open bank file %s", INSTANCE, path);
    bank_nodes[bank].delete();
    while ($fscanf(file, "%s", word) == 1) begin
      case (word)
        "bank": void'($fscanf(file, "%d id %d trees %d classes %d", ignored, file_id, file_trees, file_classes));
        "root": begin
          void'($fscanf(file, "%d %d", index, ignored));
          bank_roots[bank][index] = ignored;
        end
        "node": begin
          void'($fscanf(file, "%d %h", index, value));
          while (bank_nodes[bank].size() <= index) bank_nodes[bank].push_back(0);
          bank_nodes[bank][index] = value;
        end
        "end": break;
        default: $fatal(1, "unit %0d: bank file %s: unexpected %s", INSTANCE, path, word);
      endcase
    end
    $fclose(file);
  endfunction

  function automatic void load_bank(int bank, int trees, int classes, logic [15:0] id,
                                    logic [1:0] expected = RESP_OKAY);
    foreach (bank_nodes[bank][n]) begin
      queue_write(reg_node(bank, n), bank_nodes[bank][n][31:0], expected);
      queue_write(reg_node(bank, n) + 4, {8'h00, bank_nodes[bank][n][55:32]}, expected);
    end
    for (int t = 0; t < trees; t++) queue_write(reg_root(bank, t), 32'(bank_roots[bank][t]), expected);
    queue_write(reg_bank_id(bank), {16'h0, id}, expected);
    queue_write(reg_bank_size(bank), 32'(trees) | (32'(classes) << 8), expected);
  endfunction

  // read back a few nodes of a loaded bank
  task automatic check_bank(int bank, int samples);
    for (int i = 0; i < samples && bank_nodes[bank].size() > 0; i++) begin
      int n = $urandom_range(bank_nodes[bank].size() - 1);
      logic [31:0] low;
      logic [31:0] high;
      read_ok(reg_node(bank, n), low);
      read_ok(reg_node(bank, n) + 4, high);
      check({high[23:0], low} == bank_nodes[bank][n],
            $sformatf("unit %0d: bank %0d node %0d read back %h, written %h", INSTANCE, bank, n,
                      {high[23:0], low}, bank_nodes[bank][n]));
    end
  endtask

  // software consumer and record checks


  // fields of the record being checked, for the record log
  int logged_index;
  logic [31:0] logged_event;
  longint unsigned logged_timestamp;
  logic [63:0] logged_word1;
  logic [63:0] logged_word2;
  logic [63:0] logged_word3;
  logic [15:0] logged_flags;

  // with keep_verdicts set, a record's differences from the model are counted and kept instead of failing, and
  // the test that set it judges them
  bit keep_verdicts = 0;
  verdict_t verdicts[$];
  int difference_word;
  logic [63:0] difference_expected;
  logic [63:0] difference_seen;
  // the fields of every checked record and the failed checks it took, kept while keep_record_notes is set
  record_note_t record_notes[$];
  bit keep_record_notes = 0;

  task automatic check_record(logic [15:0] position);
    int unsigned errors_before = errors;
    verdict_t verdict;
    logged_index = -1;
    logged_event = 0;
    logged_timestamp = 0;
    logged_word1 = 0;
    logged_word2 = 0;
    logged_word3 = 0;
    logged_flags = 0;
    difference_word = -1;
    difference_expected = 0;
    difference_seen = 0;
    if (keep_verdicts) begin
      soft_checks = 1;
      soft_errors = 0;
      soft_first = "";
    end
    check_record_fields(position);
    if (keep_verdicts) begin
      soft_checks = 0;
      verdict.index = logged_index;
      verdict.event_number = logged_event;
      verdict.flags = logged_flags;
      verdict.class_id = logged_word3[19:16];
      verdict.differences = int'(soft_errors);
      verdict.first = soft_first;
      verdict.word = difference_word;
      verdict.expected = difference_expected;
      verdict.seen = difference_seen;
      verdict.cycle = cycle;
      verdicts.push_back(verdict);
    end
    if (keep_record_notes) begin
      record_note_t note;
      note.index = logged_index;
      note.event_number = int'(logged_event);
      note.flags = logged_flags;
      note.class_value = int'(logged_word3[19:16]);
      note.generation = int'(logged_word1[55:48]);
      note.window = int'(logged_word2[11:0]);
      note.pretrigger = int'(logged_word2[26:16]);
      note.bank = int'(logged_word2[32]);
      note.bank_id = int'(logged_word2[63:48]);
      note.failed = int'(errors - errors_before);
      record_notes.push_back(note);
    end
    if (record_log != 0)
      $fdisplay(record_log, "record %0d %0d %0d %0d %0d %04h %0d", logged_index, logged_event, logged_timestamp,
                logged_word3[19:16], logged_word3[47:24], logged_flags, errors - errors_before);
  endtask

  task automatic check_record_fields(logic [15:0] position);
    longint desc[32];
    longint expected[32];
    longint care[32];
    logic [63:0] word;
    longint unsigned address = longint'(desc_base) + 256 * (longint'(position) % desc_count());
    int index;
    int outcome;
    int mismatches;
    int words;
    int model_words;
    longint unsigned timestamp;
    logic [31:0] start;
    logic [31:0] length;
    logic [31:0] flags;
    logic [31:0] event_number;
    int ready_wait = 0;
    bit ue_window;
    bit age_end;
    bit span_upset;
    bit loose;
    int allowed = ue_samples_allowed;

    for (int k = 0; k < 32; k++) desc[k] = memory_read(address + 8 * k);
    word = desc[0];
    event_number = word[63:32];
    flags = {16'h0, word[31:16]};
    word = desc[1];
    timestamp = word[47:0];
    word = desc[4];
    start = word[31:0];
    length = word[63:32];
    span_upset = pay_info_upset.exists(int'(event_number));
    records_checked++;
    logged_event = event_number;
    logged_timestamp = timestamp;
    logged_word1 = desc[1];
    logged_word2 = desc[2];
    logged_word3 = desc[3];
    logged_flags = flags[15:0];

    check(desc[0][7:0] == 8'hC5 && desc[0][9:8] == 2'(INSTANCE),
          $sformatf("unit %0d: record %0d word 0 = %h: expected magic C5 and instance %0d", INSTANCE, position,
                    desc[0], INSTANCE));
    check(!have_last || event_number > last_event,
          $sformatf("unit %0d: record %0d has event %0d after event %0d", INSTANCE, position, event_number,
                    last_event));
    check(!have_last || timestamp >= last_timestamp || time_loads != 0,
          $sformatf("unit %0d: record %0d event %0d has time %0d before the previous record's %0d", INSTANCE,
                    position, event_number, timestamp, last_timestamp));
    check(flags[FLAG_UNCLASSIFIED] == (desc[3][19:16] == 4'hF),
          $sformatf("unit %0d: event %0d class %0d with UNCLASSIFIED %0b", INSTANCE, event_number,
                    desc[3][19:16], flags[FLAG_UNCLASSIFIED]));
    check(desc[5][31:0] == 16 * desc[2][11:0],
          $sformatf("unit %0d: event %0d coefficient count %0d for W %0d", INSTANCE, event_number, desc[5][31:0],
                    desc[2][11:0]));
    check(length[2:0] == 0 && start[2:0] == 0,
          $sformatf("unit %0d: event %0d payload start %0d length %0d not whole words", INSTANCE, event_number,
                    start, length));
    check(!have_last || 32'(start - last_pay_end) <= 32'(pay_ptr_seen - last_pay_end),
          $sformatf("unit %0d: event %0d payload starts at %0d, before the previous record's end %0d",
                    INSTANCE, event_number, start, last_pay_end));
    check(!have_last || event_number != last_event + 1 || start == last_pay_end || length == 0,
          $sformatf("unit %0d: event %0d payload starts at %0d, expected %0d right after event %0d", INSTANCE,
                    event_number, start, last_pay_end, last_event));
    check(32'(start + length - pay_cons_view) <= 32'(pay_ptr_seen - pay_cons_view),
          $sformatf("unit %0d: event %0d payload %0d+%0d beyond the %0d bytes written", INSTANCE, event_number,
                    start, length, pay_ptr_seen));
    check(!flags[FLAG_ABORTED] || !have_last || desc_errors_seen != desc_errors_at_last || start == last_pay_end,
          $sformatf("unit %0d: ABORTED event %0d payload starts at %0d, expected the previous record's end %0d",
                    INSTANCE, event_number, start, last_pay_end));
    desc_errors_at_last = desc_errors_seen;
    last_event = event_number;
    last_timestamp = timestamp;
    last_pay_end = start + length;
    have_last = 1;
    payload_bytes += length;
    samples_coded += 16 * desc[2][11:0];

    if (model == null) return;
    index = crs_model_find_event(model, int'(event_number));
    if (index < 0) begin
      check_fail($sformatf("unit %0d: record %0d has event %0d, which the model never triggered", INSTANCE,
                           position, event_number));
      return;
    end
    recorded[index] = 1;
    logged_index = index;
    while (crs_model_get_expected(model, index, expected, care, outcome) != 1) begin
      @(posedge clk);
      if (++ready_wait > 100000) begin
        check_fail($sformatf("unit %0d: event %0d published but the model's window is still open", INSTANCE,
                             event_number));
        return;
      end
    end
    check(outcome != CRS_OUTCOME_DROP_SLOT,
          $sformatf("unit %0d: event %0d has a record, the model dropped it for want of a slot", INSTANCE,
                    event_number));
    if (outcome == CRS_OUTCOME_EITHER)
      check(crs_model_slot_outcome(model, index, 1) == 0,
            $sformatf("unit %0d: event %0d slot outcome contradicts the model", INSTANCE, event_number));
    // an accepted WINDOW_UE leaves a window that differs from the model's in one ring word, so the
    // coded length and stream differ too; the record's length is still exact, so the model takes it
    // for its running payload start, and the rebuilt window may differ in at most the four samples
    // of that word
    words = length / 8;
    model_words = crs_model_payload_words(model, index);
    ue_window = flags[FLAG_WINDOW_UE] && (observed_flags & CRS_UE_FLAGS) != 0;
    // a readout that the model's age tests end carries an empty or cut window, so its payload is not compared
    age_end = flags[FLAG_WINDOW_UE] &&
        (crs_model_readout_age(model, index) & (CRS_AGE_START | CRS_AGE_RUNNING)) != 0;
    if (window_ue_expected.exists(int'(event_number)))
      check(flags[FLAG_WINDOW_UE] == window_ue_expected[int'(event_number)],
            $sformatf("unit %0d: event %0d flags %04h, expected WINDOW_UE %0b", INSTANCE, event_number, flags[15:0],
                      window_ue_expected[int'(event_number)]));
    if (ue_samples_by_event.exists(int'(event_number))) allowed = ue_samples_by_event[int'(event_number)];
    if (age_end) begin
      ue_window = 1;
      allowed = -1;
      records_age_ended++;
    end
    // the start is held to the previous record's end by the continuity check above
    if (span_upset) begin
      check(flags[FLAG_WINDOW_UE] && length == 32'(8 * model_words),
            $sformatf("unit %0d: event %0d with a flipped payload start or length: flags %04h length %0d, expected %0d",
                      INSTANCE, event_number, flags[15:0], length, 8 * model_words));
      allowed = 0;
    end
    if (flags[FLAG_ABORTED]) begin
      check_aborted(index, desc, start, length, model_words);
      return;
    end
    if (keep_verdicts) begin
      for (int k = 0; k < 32 && difference_word < 0; k++) begin
        if (((desc[k] ^ expected[k]) & care[k]) != 0) begin
          difference_word = k;
          difference_expected = expected[k];
          difference_seen = desc[k];
        end
      end
    end
    mismatches = crs_model_check_record(model, index, desc, int'(observed_flags));
    check(mismatches == 0, $sformatf("unit %0d: event %0d descriptor differs from the model in %0d fields",
                                     INSTANCE, event_number, mismatches));

    // payload
    if (ue_window)
      check(flags[FLAG_UNCLASSIFIED], $sformatf("unit %0d: event %0d flagged WINDOW_UE but not UNCLASSIFIED",
                                                INSTANCE, event_number));
    else if (flags[FLAG_TRUNCATED])
      check(words < model_words, $sformatf("unit %0d: event %0d TRUNCATED with %0d words of %0d", INSTANCE,
                                           event_number, words, model_words));
    else
      check(words == model_words, $sformatf("unit %0d: event %0d payload of %0d words, model has %0d", INSTANCE,
                                            event_number, words, model_words));
    mismatches = 0;
    for (int k = 0; k < words; k++) begin
      logic [63:0] data = memory_read(longint'(pay_base) + (longint'(start) + 8 * k) % pay_size());
      mismatches += crs_model_check_payload(model, index, k, data);
    end
    if (!ue_window || span_upset)
      check(mismatches == 0, $sformatf("unit %0d: event %0d payload differs from the model in %0d of %0d words",
                                       INSTANCE, event_number, mismatches, words));
    mismatches = crs_model_decode_window(model, index);
    if (ue_window)
      check(allowed < 0 || (mismatches >= 0 && mismatches <= allowed),
            $sformatf("unit %0d: event %0d with WINDOW_UE: rebuilt window differs in %0d samples, at most %0d expected",
                      INSTANCE, event_number, mismatches, allowed));
    else
      check(mismatches == 0, $sformatf("unit %0d: event %0d window rebuilt from the payload: %0d samples differ",
                                       INSTANCE, event_number, mismatches));

    // class and features left out: an order-free mean square or bank, or an accepted uncorrectable flag
    void'(crs_model_get_expected(model, index, expected, care, outcome));
    loose = care[3][19:16] != 4'hF || (flags[15:0] & 16'(observed_flags) & 16'(CRS_UE_FLAGS)) != 0 || age_end;
    for (int k = 10; k < 26; k++) if (care[k] != -1) loose = 1;
    if (loose) begin
      records_loose++;
      $display("unit %0d: event %0d compared without its class or some feature entries (flags %04h)", INSTANCE,
               event_number, flags[15:0]);
    end else if (energy_dump != 0) begin
      $fwrite(energy_dump, "record %0d %0d", event_number, int'(desc[2][11:0]));
      for (int k = 56; k < 63; k++) begin
        logic [63:0] packed_word;
        logic signed [15:0] entry;
        packed_word = desc[10+k/4];
        entry = packed_word[16*(k%4)+:16];
        $fwrite(energy_dump, " %0d", entry);
      end
      $fwrite(energy_dump, "\n");
      for (int frame = 0; frame < int'(desc[2][11:0]); frame++) begin
        $fwrite(energy_dump, "%0d", crs_model_window_sample(model, index, frame, 0));
        for (int channel = 1; channel < 16; channel++)
          $fwrite(energy_dump, " %0d", crs_model_window_sample(model, index, frame, channel));
        $fwrite(energy_dump, "\n");
      end
    end
    if (event_dump != null)
      check(crs_tb_events_write(event_dump, model, index) == 1,
            $sformatf("unit %0d: event %0d not written to the event dump", INSTANCE, event_number));
    crs_model_retire(model, index);
  endtask

  // An event ended by the progress guard or a control check. The model checks the fields (each the model's value
  // or 0, the flags and class, word 4 exact), and the words written must be the start of the model's stream.
  task automatic check_aborted(int index, longint desc[32], logic [31:0] start, logic [31:0] length,
                               int model_words);
    int mismatches;
    int words = int'(length / 8);
    records_aborted++;
    check((observed_flags & CRS_ABORTED_FLAG) != 0,
          $sformatf("unit %0d: event %0d ABORTED (flags %04h) in a test that ends no event", INSTANCE,
                    desc[0][63:32], desc[0][31:16]));
    mismatches = crs_model_check_record(model, index, desc, int'(observed_flags));
    check(mismatches == 0, $sformatf("unit %0d: ABORTED event %0d differs from the rules in %0d fields", INSTANCE,
                                     desc[0][63:32], mismatches));
    if (keep_verdicts && mismatches != 0) difference_word = 0;
    mismatches = 0;
    for (int k = 0; k < words && k < model_words; k++) begin
      logic [63:0] data = memory_read(longint'(pay_base) + (longint'(start) + 8 * k) % pay_size());
      mismatches += crs_model_check_payload(model, index, k, data);
    end
    if (aborted_payload_exact)
      check(mismatches == 0 && words <= model_words,
            $sformatf("unit %0d: ABORTED event %0d: %0d of its %0d payload words differ from the stream of %0d words",
                      INSTANCE, desc[0][63:32], mismatches, words, model_words));
    $display("unit %0d: event %0d ABORTED at cycle %0d, %0d of %0d payload words, flags %04h", INSTANCE,
             desc[0][63:32], cycle, words, model_words, desc[0][31:16]);
    crs_model_retire(model, index);
  endtask

  task automatic consumer();
    int unsigned epoch = consumer_epoch;
    logic [31:0] value;
    logic [1:0] response;
    forever begin
      repeat (consumer_poll) @(posedge clk);
      if (epoch != consumer_epoch || !rst_n) return;
      reg_read_raw(REG_DESC_PROD, value, response);
      // a read that a reset of the block abandoned carries no DESC_PROD value
      if (epoch != consumer_epoch || !rst_n) return;
      check(response == RESP_OKAY && 16'(value[15:0] - prod_read) <= 16'(desc_prod_seen - prod_read),
            $sformatf("unit %0d: DESC_PROD read %0d (response %0d), records seen published %0d", INSTANCE,
                      value[15:0], response, desc_prod_seen));
      prod_read = value[15:0];
      if (track_drop_desc && irq) begin
        reg_write_strobe(REG_IRQ_STATUS, 32'h2, 4'hF, response);
        drop_desc_seen++;
      end
      if (consumer_hold) continue;
      while (consumed != prod_read && epoch == consumer_epoch) begin
        check_record(consumed);
        consumed++;
        note_progress();
      end
      if (16'(consumed - desc_cons_view) > consumer_lag && epoch == consumer_epoch) begin
        logic [15:0] target = 16'(consumed - consumer_lag);
        reg_write_strobe(REG_DESC_CONS, {16'h0, target}, 4'hF, response);
        check(response == RESP_OKAY, $sformatf("unit %0d: DESC_CONS = %0d refused", INSTANCE, target));
        if (consumer_lag == 0) begin
          reg_write_strobe(REG_PAY_CONS, last_pay_end, 4'hF, response);
          check(response == RESP_OKAY, $sformatf("unit %0d: PAY_CONS = %0d refused", INSTANCE, last_pay_end));
        end else begin
          logic [63:0] word = memory_read(longint'(desc_base) + 256 * (longint'(target - 1) % desc_count()) + 32);
          reg_write_strobe(REG_PAY_CONS, word[31:0] + word[63:32], 4'hF, response);
          check(response == RESP_OKAY, $sformatf("unit %0d: PAY_CONS refused", INSTANCE));
        end
      end
    end
  endtask

  // a DROP_DESC frees the oldest trigger that holds a slot and has no record
  function automatic void release_next_unrecorded(longint unsigned at);
    longint desc[32];
    longint care[32];
    int outcome;
    for (int index = 0; index < crs_model_expected_count(model); index++) begin
      void'(crs_model_get_expected(model, index, desc, care, outcome));
      if (outcome != CRS_OUTCOME_DROP_SLOT && !released.exists(index)) begin
        void'(feed_push(FEED_RELEASE, at, index, 0, 0, 0, 1));
        released[index] = 1;
        return;
      end
    end
  endfunction

  task automatic start_consumer();
    fork
      consumer();
    join_none
  endtask

  // end of test: drain, then the counter invariant and the model's counts

  task automatic drain(int timeout);
    logic [31:0] status;
    longint unsigned start = cycle;
    do begin
      wait_cycles(256);
      read_ok(REG_STATUS, status);
      if (cycle > start + timeout)
        $fatal(1, "unit %0d: still busy %0d cycles into the drain (STATUS %08h)", INSTANCE, timeout, status);
    end while (status[3:2] != 0 || status[4] || consumed != desc_prod_seen || 16'(prod_read) != desc_prod_seen);
  endtask

  task automatic check_counters();
    logic [31:0] triggers;
    logic [31:0] records;
    logic [31:0] drops;
    logic [31:0] drop_slot;
    logic [31:0] drop_desc;
    logic [31:0] drop_desc_err;
    logic [31:0] value;
    int mismatches;
    read_ok(CNT_TRIGGERS, triggers);
    read_ok(CNT_RECORDS, records);
    read_ok(CNT_DROPS, drops);
    read_ok(CNT_DROP_SLOT, drop_slot);
    read_ok(CNT_DROP_DESC, drop_desc);
    read_ok(CNT_DROP_DESC_ERR, drop_desc_err);
    check(triggers == records + drops,
          $sformatf("unit %0d: at rest TRIGGERS %0d, RECORDS %0d + DROPS %0d", INSTANCE, triggers, records, drops));
    check(drops == drop_slot + drop_desc + drop_desc_err,
          $sformatf("unit %0d: DROPS %0d, DROP_SLOT %0d + DROP_DESC %0d + DROP_DESC_ERR %0d", INSTANCE, drops,
                    drop_slot, drop_desc, drop_desc_err));
    check(records == 32'(records_checked_since_reset()),
          $sformatf("unit %0d: RECORDS %0d, records consumed %0d", INSTANCE, records, records_checked_since_reset()));
    check(drop_desc_err == desc_errors_seen,
          $sformatf("unit %0d: DROP_DESC_ERR %0d, descriptor error responses seen %0d", INSTANCE, drop_desc_err,
                    desc_errors_seen));
    read_ok(CNT_PAYLOAD_ERR, value);
    check(value == payload_errors_seen,
          $sformatf("unit %0d: PAYLOAD_ERR %0d, payload error responses seen %0d", INSTANCE, value,
                    payload_errors_seen));
    read_ok(REG_PAY_PROD, value);
    check(value == pay_ptr_seen,
          $sformatf("unit %0d: PAY_PROD %0d, payload bytes written %0d", INSTANCE, value, pay_ptr_seen));
    if (model != null) begin
      int predicted = crs_model_expected_count(model);
      int unaccounted = 0;
      check(triggers == 32'(predicted - triggers_at_clear),
            $sformatf("unit %0d: TRIGGERS %0d, model triggers %0d since COUNTERS_CLEAR", INSTANCE, triggers,
                      predicted - triggers_at_clear));
      // every model trigger ends as a record or a counted drop
      for (int index = triggers_at_clear; index < predicted; index++) begin
        longint desc[32];
        longint care[32];
        int outcome;
        void'(crs_model_get_expected(model, index, desc, care, outcome));
        if (!recorded.exists(index) && outcome == CRS_OUTCOME_SLOT) unaccounted++;
      end
      check(unaccounted == int'(drop_desc + drop_desc_err),
            $sformatf("unit %0d: %0d triggers took a slot without a record, DROP_DESC + DROP_DESC_ERR = %0d",
                      INSTANCE, unaccounted, drop_desc + drop_desc_err));
      mismatches = crs_model_counters_check(model, int'(triggers), int'(records), int'(drops), int'(drop_slot));
      check(mismatches == 0, $sformatf("unit %0d: counters differ from the model in %0d places", INSTANCE,
                                       mismatches));
      read_check(CNT_RETRIGGERS, "RETRIGGERS");
      read_check(CNT_FRAME_ERRORS, "FRAME_ERRORS");
      read_check(CNT_WATCHDOG, "WATCHDOG");
      read_check(CNT_CAND_EXPIRED, "CAND_EXPIRED");
    end
  endtask

  function automatic int unsigned records_checked_since_reset();
    return records_checked - records_at_reset;
  endfunction

  function automatic void summary(string name);
    $display("unit %0d %s: %0d records checked, %0d payload bytes for %0d samples (%0.3f of 14 bits per sample)",
             INSTANCE, name, records_checked, payload_bytes, samples_coded,
             samples_coded == 0 ? 0.0 : real'(payload_bytes) * 8.0 / (14.0 * real'(samples_coded)));
    $display("unit %0d %s: impacts injected %0d, ADC words %0d (lost %0d, duplicated %0d, mistagged %0d)", INSTANCE,
             name, u_adc.impacts_added, u_adc.words_sent, u_adc.words_lost, u_adc.words_duplicated,
             u_adc.words_mistagged);
    if (latency_count != 0)
      $display("unit %0d %s: decision latency mean %0d, max %0d cycles over %0d records (limit %0d)", INSTANCE,
               name, latency_sum / latency_count, latency_max, latency_count, latency_limit);
    $display("unit %0d %s: %0d records without a latency, %0d compared without their class or some features, %0d ABORTED, %0d ended by an age test",
             INSTANCE, name, latency_missing, records_loose, records_aborted, records_age_ended);
    if (aborted_early != 0)
      $display("unit %0d %s: %0d ABORTED records published before their window closed, without a latency", INSTANCE,
               name, aborted_early);
  endfunction

endmodule
