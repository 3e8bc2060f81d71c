`include "crs_defs.vh"

module tb_record_guard;

  localparam SLOT_W = `CRS_SLOT_W;
  localparam SCORE_W = `CRS_SCORE_W;
  localparam int GUARD_FRAMES = 16;
  localparam int GUARD_CYCLES = 512;
  localparam int GUARD_REARM = 96;
  localparam int FRAME_CYCLES = 16;
  localparam int WATCHDOG_CYCLES = 200000;
  localparam longint DESC_BASE = 64'h0001_0000;
  localparam longint PAY_BASE = 64'h0010_0000;
  localparam int DESC_COUNT = 3;
  localparam int PAY_PAGES = 4;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // upstream and trigger side
  logic ev_start = 1'b0;
  logic ev_slot = 1'b0;
  logic [2*SLOT_W-1:0] slot_info = '0;
  logic pay_valid = 1'b0;
  logic [63:0] pay_data = '0;
  logic pay_last = 1'b0;
  logic fv_valid = 1'b0;
  logic [5:0] fv_index = '0;
  logic [15:0] fv_data = '0;
  logic fv_slot = 1'b0;
  logic fv_last = 1'b0;
  logic res_valid = 1'b0;
  logic res_slot = 1'b0;
  logic [3:0] res_class = '0;
  logic [SCORE_W-1:0] res_margin = '0;
  logic [8*SCORE_W-1:0] res_scores = '0;
  logic [7:0] res_flags = '0;
  wire [1:0] slot_held;
  logic [1:0] slot_capturing = 2'b00;
  logic slot_oldest = 1'b0;
  logic fe_frame_start = 1'b0;
  logic rd_last = 1'b0;
  logic rd_slot = 1'b0;
  logic ctl_abort = 1'b0;
  logic [15:0] desc_cons = '0;
  logic [31:0] pay_cons = '0;

  wire desc_avail;
  wire ring_busy;
  wire pay_hwm;
  wire event_clear;
  wire [1:0] slot_reserved;
  wire guard_drop;
  wire guard_drop_slot;
  wire [1:0] slot_free;
  wire [15:0] desc_prod;
  wire [31:0] pay_prod;
  wire cnt_record;
  wire cnt_drop_desc_err;
  wire cnt_truncated;
  wire cnt_payload_err;
  wire axi_err_valid;
  wire [31:0] axi_err_addr;
  wire [2:0] axi_err_info;
  wire err_valid;
  wire err_ue;
  wire [5:0] err_mem;
  wire [15:0] err_addr;
  wire [2:0] err_ce_count;
  wire [2:0] err_ue_count;
  wire err_lost;
  wire tmr_fix;

  wire m_axi_awvalid;
  logic m_axi_awready = 1'b0;
  wire [31:0] m_axi_awaddr;
  wire [7:0] m_axi_awlen;
  wire [2:0] m_axi_awsize;
  wire [1:0] m_axi_awburst;
  wire [3:0] m_axi_awcache;
  wire [2:0] m_axi_awprot;
  wire m_axi_wvalid;
  logic m_axi_wready = 1'b0;
  wire [63:0] m_axi_wdata;
  wire [7:0] m_axi_wstrb;
  wire m_axi_wlast;
  logic m_axi_bvalid = 1'b0;
  wire m_axi_bready;
  logic [1:0] m_axi_bresp = 2'b00;

  crs_record #(
      .GUARD_FRAMES(GUARD_FRAMES),
      .GUARD_CYCLES(GUARD_CYCLES),
      .GUARD_REARM (GUARD_REARM)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .instance_id(2'd1),
      .ctrl_ring_en(1'b1),
      .desc_base(DESC_BASE[31:0]),
      .desc_count(4'(DESC_COUNT)),
      .desc_cons(desc_cons),
      .pay_base(PAY_BASE[31:0]),
      .pay_pages(16'(PAY_PAGES)),
      .pay_cons(pay_cons),
      .scrub_en(1'b1),
      .scrub_tick(1'b1),
      .ev_start(ev_start),
      .ev_slot(ev_slot),
      .slot_info(slot_info),
      .desc_avail(desc_avail),
      .ring_busy(ring_busy),
      .slot_held(slot_held),
      .slot_capturing(slot_capturing),
      .slot_oldest(slot_oldest),
      .fe_frame_start(fe_frame_start),
      .rd_valid(rd_last),
      .rd_first(1'b0),
      .rd_last(rd_last),
      .rd_slot(rd_slot),
      .rd_ue(1'b0),
      .ctl_abort(ctl_abort),
      .event_clear(event_clear),
      .slot_reserved(slot_reserved),
      .guard_drop(guard_drop),
      .guard_drop_slot(guard_drop_slot),
      .pay_valid(pay_valid),
      .pay_data(pay_data),
      .pay_last(pay_last),
      .pay_ue(1'b0),
      .pay_hwm(pay_hwm),
      .fv_valid(fv_valid),
      .fv_index(fv_index),
      .fv_data(fv_data),
      .fv_slot(fv_slot),
      .fv_last(fv_last),
      .fv_ue(1'b0),
      .res_valid(res_valid),
      .res_slot(res_slot),
      .res_class(res_class),
      .res_margin(res_margin),
      .res_scores(res_scores),
      .res_flags(res_flags),
      .slot_free(slot_free),
      .desc_prod(desc_prod),
      .pay_prod(pay_prod),
      .cnt_record(cnt_record),
      .cnt_drop_desc_err(cnt_drop_desc_err),
      .cnt_truncated(cnt_truncated),
      .cnt_payload_err(cnt_payload_err),
      .axi_err_valid(axi_err_valid),
      .axi_err_addr(axi_err_addr),
      .axi_err_info(axi_err_info),
      .err_valid(err_valid),
      .err_ue(err_ue),
      .err_mem(err_mem),
      .err_addr(err_addr),
      .err_ce_count(err_ce_count),
      .err_ue_count(err_ue_count),
      .err_lost(err_lost),
      .tmr_fix(tmr_fix),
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

  // bookkeeping
  string scenario = "one";
  int checks = 0;
  int errors = 0;
  longint cycle = 0;

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("%s", what);
    end
  endtask

  // events as the testbench sends them
  class event_c;
    int id;
    bit slot;
    bit [63:0] words[];
    int words_sent;
    bit last_sent;
    bit [15:0] features[64];
    int features_sent;
    bit result_sent;
    // what the writer took, which the specification gives as what came before the clear cycle
    int words_in;
    bit last_in;
    int features_in;
    bit result_in;
    bit [3:0] res_class;
    bit [SCORE_W-1:0] margin;
    bit [SCORE_W-1:0] scores[8];
    bit [7:0] res_flags;
    bit [SLOT_W-1:0] info;
    // outcome the specification gives
    bit ended;
  endclass

  event_c record_q[$];
  int records_seen = 0;
  int records_expected = 0;
  longint model_pay_prod = 0;
  int model_desc = 0;

  function automatic event_c make_event(input int id, input bit slot, input int n_words);
    event_c e = new();
    e.id = id;
    e.slot = slot;
    e.words = new[n_words];
    foreach (e.words[i]) e.words[i] = {$urandom, $urandom};
    foreach (e.features[i]) e.features[i] = $urandom;
    e.res_class = 4'($urandom % 8);
    e.margin = $urandom;
    foreach (e.scores[i]) e.scores[i] = $urandom;
    e.res_flags = $urandom & 8'hF0;
    e.info = '0;
    e.info[`CRS_SLOT_VALID] = 1'b1;
    e.info[`CRS_SLOT_BANK] = $urandom;
    e.info[`CRS_SLOT_TIME_MSB:`CRS_SLOT_TIME_LSB] = {$urandom, $urandom};
    e.info[`CRS_SLOT_W_MSB:`CRS_SLOT_W_LSB] = 12'(256 + 32 * ($urandom % 57));
    e.info[`CRS_SLOT_P_MSB:`CRS_SLOT_P_LSB] = 11'(128 + ($urandom % 897));
    e.info[`CRS_SLOT_GEN_MSB:`CRS_SLOT_GEN_LSB] = $urandom;
    e.info[`CRS_SLOT_HIT_MSB:`CRS_SLOT_HIT_LSB] = $urandom;
    e.info[`CRS_SLOT_FLAGS_MSB:`CRS_SLOT_FLAGS_LSB] = $urandom & 8'h1E;
    e.info[`CRS_SLOT_EVENT_MSB:`CRS_SLOT_EVENT_LSB] = id + 1;
    e.info[`CRS_SLOT_BANK_ID_MSB:`CRS_SLOT_BANK_ID_LSB] = $urandom;
    return e;
  endfunction

  // axi slave: addresses and beats in order, responses after a latency
  int aw_ready_pct = 100;
  int w_ready_pct = 100;
  int b_latency_max = 2;
  bit [63:0] mem[longint];
  typedef struct {
    longint addr;
    int beats;
  } aw_t;
  aw_t aw_q[$];
  bit [63:0] w_q[$];
  bit w_last_q[$];
  longint b_due_q[$];
  longint pay_bytes_written = 0;
  int bursts_open = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    m_axi_awready <= ($urandom % 100) < aw_ready_pct;
    m_axi_wready <= ($urandom % 100) < w_ready_pct;
    if (rst_n) begin
      if (m_axi_awvalid && m_axi_awready) begin
        aw_q.push_back('{m_axi_awaddr, int'(m_axi_awlen) + 1});
        bursts_open++;
      end
      if (m_axi_wvalid && m_axi_wready) begin
        w_q.push_back(m_axi_wdata);
        w_last_q.push_back(m_axi_wlast);
      end
      while (aw_q.size() > 0 && w_q.size() >= aw_q[0].beats) begin
        aw_t a;
        bit last;
        a = aw_q.pop_front();
        for (int i = 0; i < a.beats; i++) begin
          last = w_last_q.pop_front();
          mem[a.addr+8*i] = w_q.pop_front();
          check(last == (i == a.beats - 1), $sformatf("wlast at beat %0d of %0d", i, a.beats));
        end
        if (a.addr >= PAY_BASE) pay_bytes_written += 8 * a.beats;
        b_due_q.push_back(cycle + 1 + $urandom % b_latency_max);
      end
      if (m_axi_bvalid && m_axi_bready) begin
        m_axi_bvalid <= 1'b0;
        bursts_open--;
      end else if (!m_axi_bvalid && b_due_q.size() > 0 && b_due_q[0] <= cycle) begin
        void'(b_due_q.pop_front());
        m_axi_bvalid <= 1'b1;
      end
    end
  end

  // frame starts
  always @(posedge clk) fe_frame_start <= (cycle % FRAME_CYCLES) == 0;

  // error port, counts and clear pulses
  int ue_total = 0;
  int ce_total = 0;
  int log_mem[$];
  int log_addr[$];
  int clears = 0;
  int drops = 0;
  int drop_slot_seen = -1;
  int fixes = 0;
  always @(posedge clk) begin
    if (rst_n) begin
      ue_total += err_ue_count;
      ce_total += err_ce_count;
      fixes += tmr_fix;
      if (err_valid) begin
        log_mem.push_back(err_mem);
        log_addr.push_back(err_addr);
      end
      if (event_clear) clears++;
      if (guard_drop) begin
        drops++;
        drop_slot_seen = guard_drop_slot;
      end
    end
  end

  // records: each descriptor is checked against the model when its record is counted
  always @(posedge clk) begin
    if (rst_n && cnt_record) begin
      records_seen++;
      fork
        check_record();
      join_none
    end
    if (rst_n) check(!cnt_drop_desc_err, "descriptor dropped for an error response");
  end

  function automatic longint pay_addr(input longint count);
    return PAY_BASE + (count % (PAY_PAGES * 4096));
  endfunction

  task automatic check_record();
    event_c e;
    bit [63:0] w[32];
    bit [63:0] want[32];
    longint start;
    longint length;
    bit trunc;
    bit [15:0] flags;
    bit [3:0] cls;
    int written;
    string tag;
    // the writer finishes its last beat before the response, so memory is complete here
    if (record_q.size() == 0) begin
      check(0, "record with no event expected");
      return;
    end
    e = record_q.pop_front();
    tag = $sformatf("event %0d slot %0d", e.id, e.slot);
    for (int i = 0; i < 32; i++) begin
      longint a = DESC_BASE + 256 * (model_desc % (1 << DESC_COUNT)) + 8 * i;
      w[i] = mem.exists(a) ? mem[a] : 64'hX;
    end
    model_desc++;
    start  = w[4][31:0];
    length = w[4][63:32];

    // payload start follows the previous record, and the length is what reached memory
    check(start == (model_pay_prod & 32'hFFFF_FFFF), $sformatf(
          "%s start %0d, expected %0d", tag, start, model_pay_prod));
    check(length % 8 == 0 && length <= 8 * e.words_in, $sformatf(
          "%s length %0d for %0d words taken", tag, length, e.words_in));
    if (!e.ended) check(length == 8 * e.words.size(), $sformatf(
          "%s length %0d of %0d words", tag, length, e.words.size()));
    for (int i = 0; i < length / 8; i++) begin
      longint a = pay_addr(model_pay_prod + 8 * i);
      check(mem.exists(a) && mem[a] == e.words[i], $sformatf("%s payload word %0d", tag, i));
    end
    model_pay_prod += length;
    check(pay_bytes_written >= model_pay_prod, $sformatf(
          "%s payload bytes on the bus %0d, records account for %0d", tag, pay_bytes_written,
          model_pay_prod));
    trunc = e.ended ? (!e.last_in || length < 8 * e.words_in) : 1'b0;

    // fields, the ones that never arrived are 0
    flags = {e.info[`CRS_SLOT_FLAGS_MSB:`CRS_SLOT_FLAGS_LSB], e.result_in ? e.res_flags : 8'h00};
    flags[`CRS_DFLAG_TRUNCATED] = trunc;
    if (e.ended) begin
      flags[`CRS_DFLAG_WINDOW_UE] = 1'b1;
      flags[`CRS_DFLAG_UNCLASSIFIED] = 1'b1;
      flags[`CRS_DFLAG_ABORTED] = 1'b1;
    end
    cls = e.ended ? 4'hF : e.res_class;
    want[0] = {e.info[`CRS_SLOT_EVENT_MSB:`CRS_SLOT_EVENT_LSB], flags, 6'd0, 2'd1, 8'hC5};
    want[1] = {8'd0, e.info[`CRS_SLOT_GEN_MSB:`CRS_SLOT_GEN_LSB],
               e.info[`CRS_SLOT_TIME_MSB:`CRS_SLOT_TIME_LSB]};
    want[2] = {e.info[`CRS_SLOT_BANK_ID_MSB:`CRS_SLOT_BANK_ID_LSB], 15'd0, e.info[`CRS_SLOT_BANK],
               5'd0, e.info[`CRS_SLOT_P_MSB:`CRS_SLOT_P_LSB], 4'd0,
               e.info[`CRS_SLOT_W_MSB:`CRS_SLOT_W_LSB]};
    want[3] = {16'd0, e.result_in ? e.margin : 24'd0, 4'd0, cls,
               e.info[`CRS_SLOT_HIT_MSB:`CRS_SLOT_HIT_LSB]};
    want[4] = w[4];
    want[5] = 64'(16 * e.info[`CRS_SLOT_W_MSB:`CRS_SLOT_W_LSB]);
    for (int i = 0; i < 4; i++)
      want[6+i] = e.result_in ? {{8{e.scores[2*i+1][SCORE_W-1]}}, e.scores[2*i+1],
                                   {8{e.scores[2*i][SCORE_W-1]}}, e.scores[2*i]} : 64'd0;
    written = e.features_in / 4;
    for (int i = 0; i < 16; i++)
      want[10+i] = (i < written) ? {e.features[4*i+3], e.features[4*i+2], e.features[4*i+1],
                                    e.features[4*i]} : 64'd0;
    for (int i = 26; i < 32; i++) want[i] = 64'd0;
    for (int i = 0; i < 32; i++)
      check(w[i] === want[i], $sformatf("%s word %0d: expected %h, seen %h", tag, i, want[i], w[i]));

    // software consumes the record
    desc_cons <= desc_cons + 16'd1;
    pay_cons <= 32'(model_pay_prod);
  endtask

  // sources, each stops sending at the clear as the cleared units do
  bit stop_sources = 1'b0;
  always @(posedge clk) if (rst_n && event_clear) stop_sources <= 1'b1;

  // Inputs in the clear cycle and the one after it are dropped by the writer, so each source
  // counts an item as arrived only when the edge that took it was outside those two cycles.
  event_c pay_event;
  event_c slot_event[2];
  bit clear_prev = 1'b0;
  bit discarded = 1'b0;
  always @(posedge clk) begin
    clear_prev <= rst_n && event_clear;
    discarded <= (rst_n && event_clear) || clear_prev;
  end

  // sources drive on the falling edge, so the writer and the monitor sample settled values
  task automatic start_event(input event_c e);
    @(negedge clk);
    while (!desc_avail) @(negedge clk);
    slot_info[SLOT_W*e.slot+:SLOT_W] = e.info;
    slot_event[e.slot] = e;
    ev_start = 1'b1;
    ev_slot = e.slot;
    @(negedge clk);
    ev_start = 1'b0;
    @(negedge clk);
  endtask

  task automatic send_payload(input event_c e, input int count, input bit last);
    pay_event = e;
    @(negedge clk);
    for (int i = e.words_sent; i < count && !stop_sources; i++) begin
      pay_valid = 1'b1;
      pay_data = e.words[i];
      pay_last = last && (i == e.words.size() - 1);
      @(negedge clk);
      e.words_sent = i + 1;
      if (last && i == e.words.size() - 1) e.last_sent = 1'b1;
      if (!discarded) begin
        e.words_in++;
        if (pay_last) e.last_in = 1'b1;
      end
      pay_valid = 1'b0;
      pay_last = 1'b0;
      repeat ($urandom % 3) @(negedge clk);
    end
  endtask

  task automatic send_features(input event_c e, input int count);
    @(negedge clk);
    for (int i = e.features_sent; i < count && !stop_sources; i++) begin
      fv_valid = 1'b1;
      fv_index = 6'(i);
      fv_data = e.features[i];
      fv_slot = e.slot;
      fv_last = (i == 63);
      @(negedge clk);
      e.features_sent = i + 1;
      if (!discarded) e.features_in++;
    end
    fv_valid = 1'b0;
    fv_last = 1'b0;
  endtask

  task automatic send_result(input event_c e);
    @(negedge clk);
    if (stop_sources) return;
    res_valid = 1'b1;
    res_slot = e.slot;
    res_class = e.res_class;
    res_margin = e.margin;
    foreach (e.scores[i]) res_scores[SCORE_W*i+:SCORE_W] = e.scores[i];
    res_flags = e.res_flags;
    @(negedge clk);
    res_valid = 1'b0;
    e.result_sent = 1'b1;
    if (!discarded) e.result_in = 1'b1;
    repeat (8) @(negedge clk);
  endtask

  task automatic readout_end(input event_c e);
    @(negedge clk);
    if (stop_sources) return;
    rd_last = 1'b1;
    rd_slot = e.slot;
    @(negedge clk);
    rd_last = 1'b0;
  endtask

  // trigger model: a slot is held from its trigger to its record, and the oldest is watched
  logic [1:0] held = 2'b00;
  int take_order[$];
  assign slot_held = held;

  function automatic void order_changed();
    slot_oldest <= (take_order.size() > 0) ? 1'(take_order[0]) : 1'b0;
  endfunction

  always @(posedge clk) begin
    for (int s = 0; s < 2; s++)
      if (rst_n && (slot_free[s] || (guard_drop && guard_drop_slot == s))) begin
        held[s] <= 1'b0;
        for (int i = 0; i < take_order.size(); i++)
          if (take_order[i] == s) begin
            take_order.delete(i);
            break;
          end
        order_changed();
      end
  end

  task automatic take_slot(input bit slot);
    check(!held[slot], $sformatf("slot %0d taken while held", slot));
    held[slot] <= 1'b1;
    take_order.push_back(slot);
    order_changed();
    slot_capturing[slot] <= 1'b1;
    repeat (4) @(posedge clk);
    slot_capturing[slot] <= 1'b0;
  endtask

  task automatic wait_idle(input string what);
    longint limit = cycle + 20000;
    while ((ring_busy || held[0] || held[1]) && cycle < limit) @(posedge clk);
    check(!ring_busy && !held[0] && !held[1], $sformatf("%s: writer still busy", what));
    repeat (10) @(posedge clk);
    stop_sources = 1'b0;
  endtask

  // one whole event, expected exact
  task automatic normal_event(input int id, input bit slot);
    event_c e = make_event(id, slot, 8 + $urandom % 30);
    take_slot(slot);
    start_event(e);
    record_q.push_back(e);
    fork
      begin
        send_payload(e, e.words.size(), 1'b1);
        readout_end(e);
      end
      send_features(e, 64);
    join
    send_result(e);
    wait_idle($sformatf("event %0d", id));
  endtask

  // the expected log: every fire or check adds one entry, in order
  int want_mem[$];
  int want_addr[$];
  int want_ue = 0;
  int want_clears = 0;
  int want_drops = 0;
  int want_fixes = 0;

  // registers formed again every cycle, one bit each: the planner's decide and burst groups, the
  // descriptor address stages and the span stages
  localparam int FLIP_REGS = 18;
  localparam int FLIP_SPAN = 16;

  function automatic string flip_name(input int which);
    case (which)
      0: return "settle_reg";
      1: return "room_settle_reg";
      2: return "burst_cap_reg";
      3: return "page_fill_reg";
      4: return "used_low_reg";
      5: return "used_high_reg";
      6: return "cons_used_reg";
      7: return "cons_room_reg";
      8: return "room_left_reg";
      9: return "plan_addr_reg";
      10: return "page_next_reg";
      11: return "last_page_reg";
      12: return "prod_high_next_reg";
      13: return "desc_entry_reg";
      14: return "desc_base_reg";
      15: return "desc_addr_reg";
      16: return "span_pick_reg";
      default: return "span_word_reg";
    endcase
  endfunction

  task automatic flip_register(input int which);
    case (which)
      0: u_dut.u_plan.settle_reg = !u_dut.u_plan.settle_reg;
      1: u_dut.u_plan.room_settle_reg = !u_dut.u_plan.room_settle_reg;
      2: u_dut.u_plan.burst_cap_reg[2] = !u_dut.u_plan.burst_cap_reg[2];
      3: u_dut.u_plan.page_fill_reg = !u_dut.u_plan.page_fill_reg;
      4: u_dut.u_plan.used_low_reg[5] = !u_dut.u_plan.used_low_reg[5];
      5: u_dut.u_plan.used_high_reg[3] = !u_dut.u_plan.used_high_reg[3];
      6: u_dut.u_plan.cons_used_reg[7] = !u_dut.u_plan.cons_used_reg[7];
      7: u_dut.u_plan.cons_room_reg[4] = !u_dut.u_plan.cons_room_reg[4];
      8: u_dut.u_plan.room_left_reg[31] = !u_dut.u_plan.room_left_reg[31];
      9: u_dut.u_plan.plan_addr_reg[12] = !u_dut.u_plan.plan_addr_reg[12];
      10: u_dut.u_plan.page_next_reg[0] = !u_dut.u_plan.page_next_reg[0];
      11: u_dut.u_plan.last_page_reg = !u_dut.u_plan.last_page_reg;
      12: u_dut.u_plan.prod_high_next_reg[2] = !u_dut.u_plan.prod_high_next_reg[2];
      13: u_dut.desc_entry_reg[1] = !u_dut.desc_entry_reg[1];
      14: u_dut.desc_base_reg[3] = !u_dut.desc_base_reg[3];
      15: u_dut.desc_addr_reg[8] = !u_dut.desc_addr_reg[8];
      16: u_dut.u_plan.span_pick_reg[40] = !u_dut.u_plan.span_pick_reg[40];
      default: u_dut.u_plan.span_word_reg[3] = !u_dut.u_plan.span_word_reg[3];
    endcase
    // A failed check is reported once. The span stages hold word 4 and count like a TMR
    // correction instead.
    if (which >= FLIP_SPAN) begin
      want_fixes++;
    end else begin
      want_mem.push_back(`CRS_MEM_CTL_PAYLOAD);
      want_addr.push_back(1);
      want_ue++;
    end
  endtask

  // A flip in the cycle before a start, which the clear of a failed check would end at once.
  task automatic flip_at_start(input int id, input bit slot, input int which);
    event_c e = make_event(id, slot, 8 + $urandom % 30);
    take_slot(slot);
    @(negedge clk);
    while (!desc_avail) @(negedge clk);
    flip_register(which);
    @(negedge clk);
    slot_info[SLOT_W*e.slot+:SLOT_W] = e.info;
    slot_event[e.slot] = e;
    ev_start = 1'b1;
    ev_slot = e.slot;
    @(negedge clk);
    ev_start = 1'b0;
    record_q.push_back(e);
    fork
      begin
        send_payload(e, e.words.size(), 1'b1);
        readout_end(e);
      end
      send_features(e, 64);
    join
    send_result(e);
    wait_idle($sformatf("%s before a start", flip_name(which)));
  endtask

  // A flip while an event waits for its vector and result, after its plan has ended.
  task automatic flip_in_wait(input int id, input bit slot, input int which);
    event_c e = make_event(id, slot, 8 + $urandom % 30);
    take_slot(slot);
    start_event(e);
    record_q.push_back(e);
    send_payload(e, e.words.size(), 1'b1);
    readout_end(e);
    send_features(e, 20);
    while (!u_dut.plan_done[slot] || u_dut.u_plan.plan_state_reg != 3'd0) @(negedge clk);
    repeat ($urandom % 4) @(negedge clk);
    flip_register(which);
    send_features(e, 64);
    send_result(e);
    wait_idle($sformatf("%s in a wait", flip_name(which)));
  endtask

  // A flip that the planner reads while it plans an event whose payload is still coming ends
  // that event.
  task automatic flip_in_plan(input int id, input bit slot, input int which);
    event_c e = make_event(id, slot, 40);
    take_slot(slot);
    start_event(e);
    e.ended = 1'b1;
    record_q.push_back(e);
    fork
      send_payload(e, 30, 1'b0);
      begin
        @(negedge clk);
        if (which >= 9) begin
          while (!u_dut.u_plan.burst_pay_reg || u_dut.desc_req) @(negedge clk);
        end else begin
          while (!u_dut.u_plan.burst_due) @(negedge clk);
        end
        flip_register(which);
      end
    join
    want_clears++;
    wait_idle($sformatf("%s in a plan", flip_name(which)));
  endtask

  // A flip of a descriptor address stage while that descriptor is requested.
  task automatic flip_in_request(input int id, input bit slot, input int which);
    event_c e = make_event(id, slot, 8 + $urandom % 30);
    take_slot(slot);
    start_event(e);
    record_q.push_back(e);
    fork
      begin
        send_payload(e, e.words.size(), 1'b1);
        readout_end(e);
      end
      send_features(e, 64);
    join
    fork
      send_result(e);
      begin
        @(negedge clk);
        while (!u_dut.desc_req) @(negedge clk);
        flip_register(which);
      end
    join
    wait_idle($sformatf("%s in a request", flip_name(which)));
  endtask

  task automatic run_scenario();
    event_c a;
    event_c b;
    longint t0;
    case (scenario)
      // one stuck event after its readout: counted in free bus cycles, ended with its features
      // up to the stall and no result
      "one": begin
        a = make_event(100, 1'b0, 20);
        take_slot(1'b0);
        start_event(a);
        a.ended = 1'b1;
        record_q.push_back(a);
        send_payload(a, a.words.size(), 1'b1);
        readout_end(a);
        send_features(a, 22);
        want_mem.push_back(`CRS_MEM_GUARD);
        want_addr.push_back(0);
        want_ue++;
        want_clears++;
        wait_idle("one");
      end

      // a stuck oldest event and a second one in its payload, both ended, the second cut
      "two": begin
        a = make_event(100, 1'b0, 24);
        b = make_event(101, 1'b1, 40);
        take_slot(1'b0);
        start_event(a);
        a.ended = 1'b1;
        b.ended = 1'b1;
        record_q.push_back(a);
        record_q.push_back(b);
        send_payload(a, a.words.size(), 1'b1);
        readout_end(a);
        send_features(a, 64);
        take_slot(1'b1);
        start_event(b);
        fork
          send_payload(b, b.words.size(), 1'b1);
          begin
            // payload is held back by the stuck result
            while (!stop_sources) @(posedge clk);
          end
        join_any
        want_mem.push_back(`CRS_MEM_GUARD);
        want_addr.push_back(0);
        want_ue++;
        want_clears++;
        wait_idle("two");
      end

      // the second event is complete when the guard fires, so it is written as it is
      "complete": begin
        a = make_event(100, 1'b1, 16);
        b = make_event(101, 1'b0, 12);
        held[1] <= 1'b1;
        take_order.push_back(1);
        order_changed();
        slot_capturing[1] <= 1'b1;
        start_event(a);
        a.ended = 1'b1;
        record_q.push_back(a);
        record_q.push_back(b);
        send_payload(a, a.words.size(), 1'b1);
        take_slot(1'b0);
        start_event(b);
        send_payload(b, b.words.size(), 1'b1);
        readout_end(b);
        send_features(b, 64);
        send_result(b);
        slot_capturing[1] <= 1'b0;
        readout_end(a);
        send_features(a, 9);
        want_mem.push_back(`CRS_MEM_GUARD);
        want_addr.push_back(1);
        want_ue++;
        want_clears++;
        wait_idle("complete");
      end

      // slow bus with long responses: the clear meets outstanding bursts and the ended record
      // waits for their responses
      "backpressure": begin
        aw_ready_pct = 20;
        w_ready_pct = 30;
        b_latency_max = 200;
        a = make_event(100, 1'b0, 60);
        take_slot(1'b0);
        start_event(a);
        a.ended = 1'b1;
        record_q.push_back(a);
        fork
          send_payload(a, 50, 1'b0);
          send_features(a, 40);
        join
        // the readout has not ended, so the guard counts frames
        want_mem.push_back(`CRS_MEM_GUARD);
        want_addr.push_back(0);
        want_ue++;
        want_clears++;
        t0 = cycle;
        while (!stop_sources) @(posedge clk);
        check(bursts_open > 0 || b_due_q.size() > 0 || aw_q.size() > 0,
              "no burst outstanding at the clear");
        wait_idle("backpressure");
        aw_ready_pct = 100;
        w_ready_pct = 100;
        b_latency_max = 2;
      end

      // a held slot whose readout never starts: clear, short count, then the drop
      "noreserve": begin
        take_slot(1'b0);
        want_mem.push_back(`CRS_MEM_GUARD);
        want_addr.push_back(0);
        want_mem.push_back(`CRS_MEM_GUARD);
        want_addr.push_back(0);
        want_ue += 2;
        want_clears++;
        want_drops++;
        t0 = cycle;
        while (held[0] && cycle < t0 + 4000) @(posedge clk);
        check(!held[0], "slot never dropped");
        check(drop_slot_seen == 0, $sformatf("drop for slot %0d", drop_slot_seen));
        check(cycle - t0 >= (GUARD_FRAMES - 1) * FRAME_CYCLES + GUARD_REARM &&
              cycle - t0 <= (GUARD_FRAMES + 1) * FRAME_CYCLES + GUARD_REARM + 8, $sformatf(
              "dropped %0d cycles after the close", cycle - t0));
        wait_idle("noreserve");
      end

      // the oldest slot has no reservation while the other one has: dropped at once, no clear
      "noreserve_other": begin
        b = make_event(101, 1'b1, 10);
        take_slot(1'b0);
        take_slot(1'b1);
        start_event(b);
        record_q.push_back(b);
        want_mem.push_back(`CRS_MEM_GUARD);
        want_addr.push_back(0);
        want_ue++;
        want_drops++;
        while (held[0]) @(posedge clk);
        send_payload(b, b.words.size(), 1'b1);
        readout_end(b);
        send_features(b, 64);
        send_result(b);
        wait_idle("noreserve_other");
      end

      // an abort request from another unit ends the event in its payload
      "abort": begin
        a = make_event(100, 1'b0, 30);
        take_slot(1'b0);
        start_event(a);
        a.ended = 1'b1;
        record_q.push_back(a);
        send_payload(a, 12, 1'b0);
        send_features(a, 4);
        @(negedge clk);
        ctl_abort = 1'b1;
        @(negedge clk);
        ctl_abort = 1'b0;
        want_clears++;
        wait_idle("abort");
      end

      // Every register formed again every cycle, flipped before a start and while an event waits
      // with its plan ended, leaves every record exact with no clear. Flips that the planner reads
      // while it plans end that event, and a descriptor address flip while it is requested ends
      // none.
      "check_between": begin
        int in_plan[4] = '{4, 8, 9, 12};
        for (int which = 0; which < FLIP_REGS; which++) begin
          flip_at_start(200 + 2 * which, 1'(which), which);
          flip_in_wait(201 + 2 * which, 1'(which + 1), which);
        end
        foreach (in_plan[i]) flip_in_plan(300 + i, 1'(i), in_plan[i]);
        flip_in_request(310, 1'b0, 13);
      end

      // A flipped room register while a burst is decided. The decision is dropped, the failed
      // check is logged as the writer's control check and counted, and the clear ends the event.
      "check_room": begin
        a = make_event(100, 1'b0, 40);
        take_slot(1'b0);
        start_event(a);
        a.ended = 1'b1;
        record_q.push_back(a);
        fork
          send_payload(a, 30, 1'b0);
          begin
            @(negedge clk);
            while (!u_dut.u_plan.burst_due) @(negedge clk);
            u_dut.u_plan.room_left_reg[31] = !u_dut.u_plan.room_left_reg[31];
          end
        join
        want_mem.push_back(`CRS_MEM_CTL_PAYLOAD);
        want_addr.push_back(1);
        want_ue++;
        want_clears++;
        wait_idle("check_room");
      end

      // a flipped burst address while a payload burst is requested: the burst waits for the
      // address formed again, so every payload word lands at its place
      "check_burst": begin
        a = make_event(100, 1'b1, 40);
        take_slot(1'b1);
        start_event(a);
        a.ended = 1'b1;
        record_q.push_back(a);
        fork
          send_payload(a, 30, 1'b0);
          begin
            @(negedge clk);
            while (!u_dut.u_plan.burst_pay_reg || u_dut.desc_req) @(negedge clk);
            u_dut.u_plan.plan_addr_reg[12] = !u_dut.u_plan.plan_addr_reg[12];
          end
        join
        want_mem.push_back(`CRS_MEM_CTL_PAYLOAD);
        want_addr.push_back(1);
        want_ue++;
        want_clears++;
        wait_idle("check_burst");
      end

      // A flipped descriptor address while the descriptor is requested. The request waits for
      // the address formed again and no event is ended, so the record is exact.
      "check_desc": begin
        a = make_event(100, 1'b0, 20);
        take_slot(1'b0);
        start_event(a);
        record_q.push_back(a);
        fork
          begin
            send_payload(a, a.words.size(), 1'b1);
            readout_end(a);
          end
          send_features(a, 64);
        join
        fork
          send_result(a);
          begin
            @(negedge clk);
            while (!u_dut.desc_req) @(negedge clk);
            u_dut.desc_addr_reg[8] = !u_dut.desc_addr_reg[8];
          end
        join
        want_mem.push_back(`CRS_MEM_CTL_PAYLOAD);
        want_addr.push_back(1);
        want_ue++;
        wait_idle("check_desc");
      end

      // A flipped descriptor base while the descriptor is requested. It reaches the address a
      // cycle later with fresh parity, so the request waits two cycles, with one report.
      "check_base": begin
        a = make_event(101, 1'b0, 20);
        take_slot(1'b0);
        start_event(a);
        record_q.push_back(a);
        fork
          begin
            send_payload(a, a.words.size(), 1'b1);
            readout_end(a);
          end
          send_features(a, 64);
        join
        fork
          send_result(a);
          begin
            @(negedge clk);
            while (!u_dut.desc_req) @(negedge clk);
            u_dut.desc_base_reg[3] = !u_dut.desc_base_reg[3];
          end
        join
        want_mem.push_back(`CRS_MEM_CTL_PAYLOAD);
        want_addr.push_back(1);
        want_ue++;
        wait_idle("check_base");
      end

      default: check(0, {"unknown scenario ", scenario});
    endcase
  endtask

  initial begin
    void'($value$plusargs("scenario=%s", scenario));
    repeat (8) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (200) @(posedge clk);

    normal_event(0, 1'b0);
    normal_event(1, 1'b1);
    run_scenario();
    // the block goes on without a reset, and the next events are exact
    normal_event(2, 1'b0);
    normal_event(3, 1'b1);
    normal_event(4, 1'b0);
    repeat (50) @(posedge clk);

    check(record_q.size() == 0, $sformatf("%0d records never written", record_q.size()));
    check(pay_bytes_written == model_pay_prod, $sformatf(
          "payload bytes on the bus %0d, records account for %0d", pay_bytes_written,
          model_pay_prod));
    check(ue_total == want_ue, $sformatf("UE %0d, expected %0d", ue_total, want_ue));
    check(ce_total == 0, $sformatf("CE %0d, expected 0", ce_total));
    check(clears == want_clears, $sformatf("clears %0d, expected %0d", clears, want_clears));
    check(drops == want_drops, $sformatf("drops %0d, expected %0d", drops, want_drops));
    check(log_mem.size() == want_mem.size(), $sformatf(
          "%0d log entries, expected %0d", log_mem.size(), want_mem.size()));
    for (int i = 0; i < log_mem.size() && i < want_mem.size(); i++)
      check(log_mem[i] == want_mem[i] && log_addr[i] == want_addr[i], $sformatf(
            "log entry %0d: memory %0d address %0d, expected %0d address %0d", i, log_mem[i],
            log_addr[i], want_mem[i], want_addr[i]));
    check(fixes == want_fixes, $sformatf("TMR_FIX %0d, expected %0d", fixes, want_fixes));
    $display("scenario %s: %0d records, %0d clears, %0d drops, UE %0d", scenario, records_seen,
             clears, drops, ue_total);
    if (errors == 0 && checks > 0) $display("RESULT tb_record_guard PASS checks=%0d", checks);
    else $display("RESULT tb_record_guard FAIL errors=%0d", errors);
    $finish;
  end

  initial begin
    while (cycle < WATCHDOG_CYCLES) @(posedge clk);
    $error("watchdog: %0d cycles", WATCHDOG_CYCLES);
    $display("RESULT tb_record_guard FAIL watchdog");
    $finish;
  end

endmodule
