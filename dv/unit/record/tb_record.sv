`include "crs_defs.vh"

module tb_record;

  localparam SLOT_W = `CRS_SLOT_W;
  localparam SCORE_W = `CRS_SCORE_W;
  localparam int INIT_GRACE = 64;
  localparam int WATCHDOG_CYCLES = 40000;

  // clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // ring registers
  logic [1:0] instance_id;
  logic ring_en;
  logic [31:0] desc_base;
  logic [3:0] desc_count;
  logic [15:0] desc_cons;
  // the descriptor room is registered, so desc_avail follows the model a cycle late
  bit room_last = 1'b0;
  logic [31:0] pay_base;
  logic [15:0] pay_pages;
  logic [31:0] pay_cons;

  // upstream
  logic ev_start;
  logic ev_slot;
  logic [2*SLOT_W-1:0] slot_info;
  logic pay_valid;
  logic [63:0] pay_data;
  logic pay_last;
  logic pay_ue;
  logic fv_valid;
  logic [5:0] fv_index;
  logic [15:0] fv_data;
  logic fv_slot;
  logic fv_last;
  logic fv_ue;
  logic res_valid;
  logic res_slot;
  logic [3:0] res_class;
  logic [SCORE_W-1:0] res_margin;
  logic [8*SCORE_W-1:0] res_scores;
  logic [7:0] res_flags;

  // outputs
  wire desc_avail;
  wire ring_busy;
  wire pay_hwm;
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

  // axi
  wire m_axi_awvalid;
  logic m_axi_awready;
  wire [31:0] m_axi_awaddr;
  wire [7:0] m_axi_awlen;
  wire [2:0] m_axi_awsize;
  wire [1:0] m_axi_awburst;
  wire [3:0] m_axi_awcache;
  wire [2:0] m_axi_awprot;
  wire m_axi_wvalid;
  logic m_axi_wready;
  wire [63:0] m_axi_wdata;
  wire [7:0] m_axi_wstrb;
  wire m_axi_wlast;
  logic m_axi_bvalid;
  wire m_axi_bready;
  logic [1:0] m_axi_bresp;

  crs_record u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .instance_id(instance_id),
      .ctrl_ring_en(ring_en),
      .desc_base(desc_base),
      .desc_count(desc_count),
      .desc_cons(desc_cons),
      .pay_base(pay_base),
      .pay_pages(pay_pages),
      .pay_cons(pay_cons),
      .scrub_en(1'b1),
      .scrub_tick(1'b1),
      .ev_start(ev_start),
      .ev_slot(ev_slot),
      .slot_info(slot_info),
      .desc_avail(desc_avail),
      .ring_busy(ring_busy),
      .slot_held(2'b00),
      .slot_capturing(2'b00),
      .slot_oldest(1'b0),
      .fe_frame_start(1'b0),
      .rd_valid(1'b0),
      .rd_first(1'b0),
      .rd_last(1'b0),
      .rd_slot(1'b0),
      .rd_ue(1'b0),
      .ctl_abort(1'b0),
      .event_clear(),
      .slot_reserved(),
      .guard_drop(),
      .guard_drop_slot(),
      .pay_valid(pay_valid),
      .pay_data(pay_data),
      .pay_last(pay_last),
      .pay_ue(pay_ue),
      .pay_hwm(pay_hwm),
      .fv_valid(fv_valid),
      .fv_index(fv_index),
      .fv_data(fv_data),
      .fv_slot(fv_slot),
      .fv_last(fv_last),
      .fv_ue(fv_ue),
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
  int seed = 1;
  string mode = "random";
  int checks = 0;
  int errors = 0;
  longint cycle = 0;
  longint last_progress = 0;
  longint reset_cycle = 0;

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("%s", what);
    end
  endtask

  // knobs, set per mode
  int n_events = 40;
  int aw_ready_pct = 70;
  int w_ready_pct = 70;
  int b_ready_pct = 70;
  int b_latency_max = 20;
  int pay_err_pct = 0;
  int desc_err_pct = 0;
  int words_min = 1;
  int words_max = 200;
  int word_gap_max = 2;
  int word_gap_min = 1;
  int start_gap_max = 300;
  int result_delay_max = 1500;
  int consume_delay_max = 200;
  int consume_pct = 100;
  int ue_pct = 0;
  bit w_before_aw = 1'b0;
  bit serial_events = 1'b0;
  bit stall_during_input = 1'b0;
  int resets = 0;
  int upset_pct = 0;
  // Flips of the writer's registers with check bits, data and check bits alike. One flip in an
  // entry is corrected, counted once in CE and leaves the record exact. Two flips in one entry
  // count once in UE and flag the record, whose expected fields then take the flipped data bits.
  // Both are logged as CRS_MEM_STG_RECORD at 32 * group + word as the interface specification
  // gives.
  typedef struct {
    bit ue;
    int addr;
  } stage_report_t;
  bit stage_mode = 0;
  bit wdata_mode = 0;
  int wdata_flips = 0;
  bit wdata_flipped = 0;
  int stage_rotation = 0;
  int stage_flips[5][2];
  int stage_dead = 0;
  int stage_expected_ce = 0;
  int stage_expected_ue = 0;
  stage_report_t stage_report_q[$];
  int stage_ce_total = 0;
  int stage_ue_total = 0;
  int stage_lost_total = 0;
  int memory_ce_found = 0;
  int memory_ue_found = 0;
  int next_info = 0;

  function automatic void expect_stage(input bit ue, input int address);
    stage_report_t r;
    r.ue = ue;
    r.addr = address;
    stage_report_q.push_back(r);
    if (ue) stage_expected_ue++;
    else stage_expected_ce++;
  endfunction

  // One bit of an entry, or two different ones, -1 for none. The first bit is drawn from a field
  // picked at random (data, check bits, and the index of a descriptor skid entry between them),
  // so that narrow fields are hit as often as the data.
  function automatic void pick_flips(input int data_width, input int middle_width,
                                     input int check_width, input bit twice, output int first,
                                     output int second);
    int width = data_width + middle_width + check_width;
    int field = $urandom % ((middle_width > 0) ? 3 : 2);
    case (field)
      0: first = $urandom % data_width;
      1: first = data_width + middle_width + $urandom % check_width;
      default: first = data_width + $urandom % middle_width;
    endcase
    second = twice ? (first + 1 + $urandom % (width - 1)) % width : -1;
  endfunction

  int hold_upset_pct = 0;
  int hold_upsets[2] = '{0, 0};
  // both fields of one write flipped, per pair kind (scores, class and flags with the margin)
  // and pattern (both once, one twice, both twice)
  bit pair_mode = 0;
  int pair_rotation = 0;
  int pair_flips[2][3];
  int pair_logged = 0;
  bit pair_last_ue = 0;
  int pair_last_addr = -1;
  int upsets_single = 0;
  int upsets_double = 0;
  int tmr_upset_gap = 0;
  int check_upset_gap = 0;
  int send_ue_pct = 0;
  int report_burst_gap = 0;

  task automatic flip_buffer(input bit slot, input int word, input int bit_index);
    if (slot) u_dut.u_desc_buf.g_slot[1].u_ram.g_flop.u_ram.u_upset.flip_bit(word, bit_index);
    else u_dut.u_desc_buf.g_slot[0].u_ram.g_flop.u_ram.u_upset.flip_bit(word, bit_index);
  endtask

  task automatic flip_fifo(input bit half, input int word, input int bit_index);
    if (half) u_dut.u_pay_fifo.g_half[1].u_ram.g_flop.u_ram.u_upset.flip_bit(word, bit_index);
    else u_dut.u_pay_fifo.g_half[0].u_ram.g_flop.u_ram.u_upset.flip_bit(word, bit_index);
  endtask

  // tmr words of the writer, each copy holds the value and a parity bit (odd in the one-bit room)
  // words 14 to 36 hold the control state of the sequencer, the guard and clear, the slot flags,
  // the planner, the result hold and the AXI writer, 37 the error queue's waiting counts, 38 to 45
  // the init, sweep, scrub write-back and user write-back words of the first payload FIFO half and
  // of slot 0's descriptor buffer, 46 the payload skid's uncorrectable marks, 47 to 50 the B queue's
  // response addresses, 51 and 52 the error queue's latest addresses and its port, and 53 and 54 are
  // the two span stages with their parity bits
  localparam int TMR_WORDS = 53;
  localparam int SPAN_WORDS = 2;
  function automatic int tmr_width(input int word);
    case (word)
      0: return 3;
      1: return 32;
      2: return 28;
      3: return 32;
      4: return 16;
      5: return 1;
      10: return 21;
      11: return 9;
      12: return 21;
      13: return 14;
      14: return 7;
      15: return 20;
      16: return 4;
      17: return 20;
      18: return 37;
      19: return 14;
      20: return 23;
      21: return 6;
      22: return 37;
      23: return 17;
      24: return 11;
      25, 26, 27, 28, 29, 30, 31, 32: return 8;
      33, 34, 35, 36: return 2;
      37: return 63;
      38, 41, 42, 45: return 6;
      39, 43: return 9;
      40, 44: return 7;
      46: return 4;
      47, 48, 49, 50: return 32;
      51: return 20;
      52: return 19;
      53, 54: return 64;
      default: return 32;
    endcase
  endfunction

  `define CRS_TB_FLIP_COPY(word_path) \
    case (copy) \
      0: word_path.g_copy[0].u_copy.word_reg[bit_index] = ~word_path.g_copy[0].u_copy.word_reg[bit_index]; \
      1: word_path.g_copy[1].u_copy.word_reg[bit_index] = ~word_path.g_copy[1].u_copy.word_reg[bit_index]; \
      default: word_path.g_copy[2].u_copy.word_reg[bit_index] = ~word_path.g_copy[2].u_copy.word_reg[bit_index]; \
    endcase

  task automatic flip_tmr(input int word, input int copy, input int bit_index);
    case (word)
      0: `CRS_TB_FLIP_COPY(u_dut.u_reservation)
      1: `CRS_TB_FLIP_COPY(u_dut.u_plan.u_pay_prod)
      2: `CRS_TB_FLIP_COPY(u_dut.u_plan.u_pay_offset)
      3: `CRS_TB_FLIP_COPY(u_dut.u_plan.u_plan_start)
      4: `CRS_TB_FLIP_COPY(u_dut.u_desc_prod)
      5: `CRS_TB_FLIP_COPY(u_dut.u_desc_room)
      6: `CRS_TB_FLIP_COPY(u_dut.u_plan.g_span[0].u_start)
      7: `CRS_TB_FLIP_COPY(u_dut.u_plan.g_span[0].u_end)
      8: `CRS_TB_FLIP_COPY(u_dut.u_plan.g_span[1].u_start)
      9: `CRS_TB_FLIP_COPY(u_dut.u_plan.g_span[1].u_end)
      10: `CRS_TB_FLIP_COPY(u_dut.u_pay_fifo.u_ring_word)
      11: `CRS_TB_FLIP_COPY(u_dut.u_pay_fifo.u_skid_word)
      12: `CRS_TB_FLIP_COPY(u_dut.u_desc_buf.u_send_word)
      13: `CRS_TB_FLIP_COPY(u_dut.u_desc_buf.u_skid_word)
      14: `CRS_TB_FLIP_COPY(u_dut.u_desc_word)
      15: `CRS_TB_FLIP_COPY(u_dut.u_guard_word)
      16: `CRS_TB_FLIP_COPY(u_dut.u_clear_word)
      17: `CRS_TB_FLIP_COPY(u_dut.u_flag_word)
      18: `CRS_TB_FLIP_COPY(u_dut.u_plan.u_plan_word)
      19: `CRS_TB_FLIP_COPY(u_dut.u_plan.u_slot_word)
      20: `CRS_TB_FLIP_COPY(u_dut.u_plan.u_offset_word)
      21: `CRS_TB_FLIP_COPY(u_dut.u_desc_buf.u_hold_word)
      22: `CRS_TB_FLIP_COPY(u_dut.u_axi_writer.u_aw_word)
      23: `CRS_TB_FLIP_COPY(u_dut.u_axi_writer.u_queue_word)
      24: `CRS_TB_FLIP_COPY(u_dut.u_axi_writer.u_w_word)
      25: `CRS_TB_FLIP_COPY(u_dut.u_axi_writer.g_wq[0].u_entry)
      26: `CRS_TB_FLIP_COPY(u_dut.u_axi_writer.g_wq[1].u_entry)
      27: `CRS_TB_FLIP_COPY(u_dut.u_axi_writer.g_wq[2].u_entry)
      28: `CRS_TB_FLIP_COPY(u_dut.u_axi_writer.g_wq[3].u_entry)
      29: `CRS_TB_FLIP_COPY(u_dut.u_axi_writer.g_wq[4].u_entry)
      30: `CRS_TB_FLIP_COPY(u_dut.u_axi_writer.g_wq[5].u_entry)
      31: `CRS_TB_FLIP_COPY(u_dut.u_axi_writer.g_wq[6].u_entry)
      32: `CRS_TB_FLIP_COPY(u_dut.u_axi_writer.g_wq[7].u_entry)
      33: `CRS_TB_FLIP_COPY(u_dut.u_axi_writer.g_bq[0].u_entry)
      34: `CRS_TB_FLIP_COPY(u_dut.u_axi_writer.g_bq[1].u_entry)
      35: `CRS_TB_FLIP_COPY(u_dut.u_axi_writer.g_bq[2].u_entry)
      36: `CRS_TB_FLIP_COPY(u_dut.u_axi_writer.g_bq[3].u_entry)
      37: `CRS_TB_FLIP_COPY(u_dut.u_errq.u_wait_word)
      38: `CRS_TB_FLIP_COPY(u_dut.u_pay_fifo.g_half[0].u_ram.u_init_word)
      39: `CRS_TB_FLIP_COPY(u_dut.u_pay_fifo.g_half[0].u_ram.u_scrub.u_sweep_word)
      40: `CRS_TB_FLIP_COPY(u_dut.u_pay_fifo.g_half[0].u_ram.u_scrub.u_wb_word)
      41: `CRS_TB_FLIP_COPY(u_dut.u_pay_fifo.g_half[0].u_ram.g_flop.u_user_wb_word)
      42: `CRS_TB_FLIP_COPY(u_dut.u_desc_buf.g_slot[0].u_ram.u_init_word)
      43: `CRS_TB_FLIP_COPY(u_dut.u_desc_buf.g_slot[0].u_ram.u_scrub.u_sweep_word)
      44: `CRS_TB_FLIP_COPY(u_dut.u_desc_buf.g_slot[0].u_ram.u_scrub.u_wb_word)
      45: `CRS_TB_FLIP_COPY(u_dut.u_desc_buf.g_slot[0].u_ram.g_flop.u_user_wb_word)
      46: `CRS_TB_FLIP_COPY(u_dut.u_pay_fifo.u_skid_ue_word)
      47: `CRS_TB_FLIP_COPY(u_dut.u_axi_writer.g_bq[0].u_addr)
      48: `CRS_TB_FLIP_COPY(u_dut.u_axi_writer.g_bq[1].u_addr)
      49: `CRS_TB_FLIP_COPY(u_dut.u_axi_writer.g_bq[2].u_addr)
      50: `CRS_TB_FLIP_COPY(u_dut.u_axi_writer.g_bq[3].u_addr)
      51: `CRS_TB_FLIP_COPY(u_dut.u_errq.u_last_word)
      default: `CRS_TB_FLIP_COPY(u_dut.u_errq.u_port)
    endcase
  endtask

  // A span stage holds 64 bits and a parity bit, index 64. Its parity finds one flip only.
  task automatic flip_span(input int stage, input int bit_index);
    if (stage == 0) begin
      if (bit_index == 64) u_dut.u_plan.span_pick_parity_reg = ~u_dut.u_plan.span_pick_parity_reg;
      else u_dut.u_plan.span_pick_reg[bit_index] = ~u_dut.u_plan.span_pick_reg[bit_index];
    end else begin
      if (bit_index == 64) u_dut.u_plan.span_word_parity_reg = ~u_dut.u_plan.span_word_parity_reg;
      else u_dut.u_plan.span_word_reg[bit_index] = ~u_dut.u_plan.span_word_reg[bit_index];
    end
  endtask

  // The one-cycle check results and report registers, flipped in one copy each. Bit 2 of the planner's
  // word is the span pick check, bits 19 to 8 of the writer's stage word its found and UE flags, and bit 0
  // of the error queue's stage word the lost pulse.
  task automatic flip_check(input int word, input int copy, input int bit_index);
    case (word)
      0: `CRS_TB_FLIP_COPY(u_dut.u_plan.u_check_word)
      1: `CRS_TB_FLIP_COPY(u_dut.u_entry_check)
      2: `CRS_TB_FLIP_COPY(u_dut.u_stage_word)
      default: `CRS_TB_FLIP_COPY(u_dut.u_errq.u_stage_word)
    endcase
  endtask

  // events
  class event_c;
    int id;
    bit slot;
    int n_words;
    bit [63:0] words[];
    bit [15:0] features[64];
    bit [3:0] res_class;
    bit [SCORE_W-1:0] margin;
    bit [SCORE_W-1:0] scores[8];
    bit [7:0] res_flags;
    int pay_ue_word;
    int fv_ue_index;
    bit [SLOT_W-1:0] info;
    bit late_flag;
    // progress
    bit started;
    bit payload_sent;
    bit features_sent;
    bit result_sent;
    int max_held;
    int kept_limit;
    int offered;
    bit buffer_upset;
    int upset_word;
    bit send_ue;
    int send_ue_word;
    int desc_beats;
    // 1: a word ahead of the data channel, 2: word 0 or 3 right after the check pass, 3: a
    // word that no field comes from
    int send_ue_plan;
    int send_ue_beat;
    // register flip: 0 payload skid, 1 descriptor skid, 2 feature word, 3 tree result,
    // 4 payload start and length, -1 none; stage_done once it was made, stage_ue when it was two
    // flips in one entry
    int stage_kind;
    bit stage_double;
    bit stage_done;
    bit stage_ue;
    // start and length: 0 while the length is formed, 1 while they wait for the buffer; the entry
    // in the order start, end, length
    int info_phase;
    int info_entry;
  endclass

  event_c events[$];
  event_c started_q[$];
  int next_payload = 0;
  int next_features = 0;
  int next_result = 0;
  int next_final = 0;
  int epoch = 0;

  // model state
  int model_reserved = 0;
  int model_prod = 0;
  longint model_pay_prod = 0;
  longint aw_pay_count = 0;
  bit slot_busy[2];
  int records = 0;
  int drops_desc = 0;
  int drops_desc_err = 0;
  int truncated = 0;
  int payload_errs = 0;
  int dut_records = 0;
  int dut_drop_desc_err = 0;
  int dut_truncated = 0;
  int dut_payload_err = 0;
  longint held_words = 0;
  int split_seen[16];
  int wraps_seen = 0;
  int desc_wraps_seen = 0;
  int exact_checked = 0;
  int truncated_exact = 0;
  int overflow_seen = 0;
  int ce_reports = 0;
  int ue_reports = 0;

  // payload bursts in address order
  typedef struct {
    longint count;
    int beats;
    int resp;
    bit done;
  } pay_burst_t;
  pay_burst_t pay_bursts[longint];
  longint pay_order[$];

  // memory model
  bit [63:0] mem[longint];

  typedef struct {
    longint addr;
    int beats;
    int got;
    bit desc;
    longint count;
  } aw_t;
  aw_t aw_q[$];
  typedef struct {
    bit [63:0] data;
    bit last;
    bit [7:0] strb;
  } beat_t;
  beat_t w_buf[$];
  typedef struct {
    longint due;
    int resp;
    bit desc;
    longint addr;
    longint count;
  } b_t;
  b_t b_q[$];
  bit b_hold = 1'b0;
  b_t b_cur;
  int desc_resp_seen = 0;
  int desc_resp_err = 0;
  int desc_aw_seen = 0;

  bit [SLOT_W-1:0] info_reg[2];
  assign slot_info = {info_reg[1], info_reg[0]};

  function automatic longint ring_bytes();
    return longint'(pay_pages) * 4096;
  endfunction

  function automatic longint pay_addr(input longint count);
    return longint'({pay_base[31:12], 12'd0}) + (count % ring_bytes());
  endfunction

  function automatic longint desc_addr(input int index);
    int mask = (1 << desc_count) - 1;
    return longint'({desc_base[31:8], 8'd0}) + 256 * (index & mask);
  endfunction

  // stimulus generation, from the seed only
  function automatic event_c make_event(input int id);
    event_c e = new();
    e.id = id;
    e.n_words = words_min + ($urandom % (words_max - words_min + 1));
    e.words = new[e.n_words];
    foreach (e.words[i]) e.words[i] = {$urandom, $urandom};
    foreach (e.features[i]) e.features[i] = $urandom;
    e.res_class = ($urandom % 5 == 0) ? 4'hF : 4'($urandom % 8);
    e.margin = $urandom;
    foreach (e.scores[i]) e.scores[i] = $urandom;
    // bits 1:0 belong to the writer and must be ignored, bits 3:2 come with class 15
    e.res_flags = $urandom & 8'hF3;
    if (e.res_class == 4'hF) e.res_flags[3:2] = {1'b1, 1'($urandom)};
    e.pay_ue_word = ($urandom % 100 < ue_pct) ? int'($urandom % e.n_words) : -1;
    e.fv_ue_index = ($urandom % 100 < ue_pct) ? int'($urandom % 64) : -1;
    e.info = '0;
    e.info[`CRS_SLOT_VALID] = 1'b1;
    e.info[`CRS_SLOT_BANK] = $urandom;
    e.info[`CRS_SLOT_TIME_MSB:`CRS_SLOT_TIME_LSB] = {$urandom, $urandom};
    e.info[`CRS_SLOT_WS_MSB:`CRS_SLOT_WS_LSB] = $urandom;
    e.info[`CRS_SLOT_W_MSB:`CRS_SLOT_W_LSB] = 12'(256 + 32 * ($urandom % 57));
    e.info[`CRS_SLOT_P_MSB:`CRS_SLOT_P_LSB] = 11'(128 + ($urandom % 897));
    e.info[`CRS_SLOT_GEN_MSB:`CRS_SLOT_GEN_LSB] = $urandom;
    e.info[`CRS_SLOT_HIT_MSB:`CRS_SLOT_HIT_LSB] = $urandom;
    e.info[`CRS_SLOT_FLAGS_MSB:`CRS_SLOT_FLAGS_LSB] = $urandom & 8'h1E;
    e.info[`CRS_SLOT_EVENT_MSB:`CRS_SLOT_EVENT_LSB] = id + 1;
    e.info[`CRS_SLOT_LOWCONF_MSB:`CRS_SLOT_LOWCONF_LSB] = $urandom;
    e.info[`CRS_SLOT_BANK_ID_MSB:`CRS_SLOT_BANK_ID_LSB] = $urandom;
    e.info[`CRS_SLOT_CLASSES_MSB:`CRS_SLOT_CLASSES_LSB] = $urandom;
    e.info[`CRS_SLOT_TREES_MSB:`CRS_SLOT_TREES_LSB] = $urandom;
    e.late_flag = ($urandom % 4 == 0);
    e.kept_limit = e.n_words;
    e.upset_word = -1;
    e.send_ue = 1'b0;
    e.send_ue_word = -1;
    e.desc_beats = 0;
    e.send_ue_plan = 0;
    e.send_ue_beat = 0;
    e.stage_kind = -1;
    e.stage_double = 1'b0;
    e.info_phase = $urandom % 3;
    e.info_entry = $urandom % (e.info_phase ? 3 : 2);
    if (stage_mode) begin
      e.stage_kind = stage_rotation % 5;
      e.stage_double = (stage_rotation / 5) % 2;
      stage_rotation++;
    end
    e.stage_done = 1'b0;
    e.stage_ue = 1'b0;
    if ($urandom % 100 < send_ue_pct) begin
      e.send_ue_plan = 1 + $urandom % 3;
      e.send_ue_beat = $urandom % 16;
    end
    e.pay_ue_word = e.pay_ue_word;
    return e;
  endfunction

  // expected payload length when the room rule alone can cut the event
  function automatic longint exact_length(input event_c e, input longint start, input longint cons);
    longint pos = start;
    int remaining = e.n_words;
    while (remaining > 0) begin
      int to_page = 512 - int'((pay_addr(pos) >> 3) & 511);
      int beats = (remaining < 16) ? remaining : 16;
      if (to_page < beats) beats = to_page;
      if (pos + 8 * beats - (cons & ~longint'(7)) > ring_bytes()) break;
      pos += 8 * beats;
      remaining -= beats;
    end
    return pos - start;
  endfunction

  // descriptor check when both descriptor responses are in
  task automatic finish_event(input bit desc_ok);
    event_c e;
    longint base;
    bit [63:0] w[32];
    longint start;
    longint length;
    bit [15:0] flags;
    bit trunc;
    bit perr;
    bit ue;
    bit [3:0] cls;
    longint pos;
    int burst_sum;
    bit shape_ok;
    string tag;

    if (next_final >= started_q.size()) begin
      check(0, "descriptor responses with no event in flight");
      return;
    end
    e = started_q[next_final];
    next_final++;
    tag  = $sformatf("event %0d slot %0d", e.id, e.slot);
    base = desc_addr(model_prod);
    for (int i = 0; i < 32; i++) w[i] = mem.exists(base + 8 * i) ? mem[base+8*i] : 64'hX;
    // word 4 is exact in every record, a flagged one too
    start  = w[4][31:0];
    length = w[4][63:32];
    flags  = w[0][31:16];
    trunc  = flags[`CRS_DFLAG_TRUNCATED];

    // payload position and length
    check(start == (model_pay_prod & 32'hFFFF_FFFF), $sformatf(
          "%s payload start: expected %0d, seen %0d", tag, model_pay_prod, start));
    check(length % 8 == 0 && length <= 8 * e.n_words, $sformatf(
          "%s payload length %0d for %0d words", tag, length, e.n_words));
    check(trunc == (length < 8 * e.n_words), $sformatf(
          "%s TRUNCATED %0d with length %0d of %0d words", tag, trunc, length, e.n_words));
    if (e.max_held < 60 && !e.buffer_upset) begin
      longint expect_length = exact_length(e, model_pay_prod, pay_cons);
      exact_checked++;
      if (expect_length < 8 * e.n_words) truncated_exact++;
      check(length == expect_length, $sformatf(
            "%s payload length: expected %0d, seen %0d (start %0d, cons %0d, ring %0d)",
            tag,
            expect_length,
            length,
            model_pay_prod,
            pay_cons,
            ring_bytes()
            ));
    end else if (trunc) begin
      // a cut not explained by the ring needs a full FIFO
      longint ring_length = exact_length(e, model_pay_prod, pay_cons);
      if (ring_length != length) begin
        overflow_seen++;
        check(e.max_held >= 64, $sformatf(
              "%s truncated to %0d bytes with at most %0d words held", tag, length, e.max_held));
        // The burst checked after the overflow is discarded with the rest of the event. With
        // the bus stopped only the first burst can have been issued before the FIFO filled.
        if (stall_during_input) begin
          int first_burst = 512 - int'((pay_addr(model_pay_prod) >> 3) & 511);
          if (first_burst > 16) first_burst = 16;
          check(length >= 8 * first_burst && length <= 8 * 65, $sformatf(
                "%s cut at %0d words with the bus stopped, expected %0d to 65",
                tag,
                length / 8,
                first_burst
                ));
        end
      end
    end

    // bursts of this event
    pos = model_pay_prod;
    burst_sum = 0;
    shape_ok = 1'b1;
    while (pos < model_pay_prod + length) begin
      int to_page;
      int want;
      pay_burst_t pb;
      if (pay_order.size() == 0) begin
        shape_ok = 1'b0;
        break;
      end
      pb = pay_bursts[pay_order[0]];
      to_page = 512 - int'((pay_addr(pos) >> 3) & 511);
      want = (to_page < 16) ? to_page : 16;
      if (pb.count != pos || !pb.done) shape_ok = 1'b0;
      if (pb.beats > want) shape_ok = 1'b0;
      if (pb.beats < want && pos + 8 * pb.beats != model_pay_prod + length) shape_ok = 1'b0;
      if (!trunc && pb.beats < want && burst_sum + pb.beats != e.n_words) shape_ok = 1'b0;
      if (pb.beats == to_page && to_page < 16) split_seen[to_page]++;
      if (pb.resp != 0) perr = 1'b1;
      burst_sum += pb.beats;
      pos += 8 * pb.beats;
      pay_bursts.delete(pay_order[0]);
      void'(pay_order.pop_front());
    end
    check(shape_ok && pos == model_pay_prod + length, $sformatf(
          "%s burst sequence does not match length %0d", tag, length));

    // payload bytes, a prefix of the stream
    for (int i = 0; i < length / 8; i++) begin
      longint a = pay_addr(model_pay_prod + 8 * i);
      check(mem.exists(a) && mem[a] == e.words[i], $sformatf(
            "%s payload word %0d at %h: expected %h, seen %h",
            tag,
            i,
            a,
            e.words[i],
            mem.exists(
                a
            ) ? mem[a] : 64'hX
            ));
    end

    // descriptor fields
    ue  = (e.pay_ue_word >= 0) || (e.fv_ue_index >= 0) || e.buffer_upset || e.send_ue ||
        e.stage_ue;
    if (e.stage_kind == 0 && e.stage_done)
      check(!trunc, $sformatf("%s: payload skid flip in a truncated event", tag));
    cls = ue ? 4'hF : e.res_class;
    // a word that was uncorrectable when it was sent carries no checked value
    if (e.send_ue_word == 0) w[0][16+7:16+4] = e.res_flags[7:4];
    if (e.send_ue_word == 3) w[3][47:24] = e.margin;
    begin
      bit [15:0] want_flags;
      want_flags = {e.info[`CRS_SLOT_FLAGS_MSB:`CRS_SLOT_FLAGS_LSB], e.res_flags & 8'hFC};
      want_flags[`CRS_DFLAG_TRUNCATED] = trunc;
      want_flags[`CRS_DFLAG_PAYLOAD_ERR] = perr;
      if (ue) begin
        want_flags[`CRS_DFLAG_WINDOW_UE] = 1'b1;
        want_flags[`CRS_DFLAG_UNCLASSIFIED] = 1'b1;
      end
      check(
          w[0] == {e.info[`CRS_SLOT_EVENT_MSB:`CRS_SLOT_EVENT_LSB], want_flags, 6'd0,
                     instance_id, 8'hC5},
          $sformatf(
          "%s word 0: expected %h, seen %h",
          tag,
          {
            e.info[`CRS_SLOT_EVENT_MSB:`CRS_SLOT_EVENT_LSB], want_flags, 6'd0, instance_id, 8'hC5
          },
          w[0]
          ));
    end
    check(
        w[1] == {8'd0, e.info[`CRS_SLOT_GEN_MSB:`CRS_SLOT_GEN_LSB],
                   e.info[`CRS_SLOT_TIME_MSB:`CRS_SLOT_TIME_LSB]},
        $sformatf("%s word 1: seen %h", tag, w[1]));
    check(
        w[2] == {e.info[`CRS_SLOT_BANK_ID_MSB:`CRS_SLOT_BANK_ID_LSB], 15'd0,
                   e.info[`CRS_SLOT_BANK], 5'd0, e.info[`CRS_SLOT_P_MSB:`CRS_SLOT_P_LSB], 4'd0,
                   e.info[`CRS_SLOT_W_MSB:`CRS_SLOT_W_LSB]},
        $sformatf("%s word 2: seen %h", tag, w[2]));
    check(w[3] == {16'd0, e.margin, 4'd0, cls, e.info[`CRS_SLOT_HIT_MSB:`CRS_SLOT_HIT_LSB]},
          $sformatf("%s word 3: expected class %0d margin %h, seen %h", tag, cls, e.margin, w[3]));
    if (e.send_ue_word != 5)
      check(w[5] == 64'(16 * e.info[`CRS_SLOT_W_MSB:`CRS_SLOT_W_LSB]), $sformatf(
            "%s word 5: seen %h", tag, w[5]));
    for (int i = 0; i < 4; i++) begin
      bit [63:0] want = {
        {8{e.scores[2*i+1][SCORE_W-1]}},
        e.scores[2*i+1],
        {8{e.scores[2*i][SCORE_W-1]}},
        e.scores[2*i]
      };
      if (e.send_ue_word == 6 + i) continue;
      check(w[6+i] == want, $sformatf("%s word %0d: expected %h, seen %h", tag, 6 + i, want, w[6+i]
            ));
    end
    for (int i = 0; i < 16; i++) begin
      bit [63:0] want = {e.features[4*i+3], e.features[4*i+2], e.features[4*i+1], e.features[4*i]};
      if (e.buffer_upset && e.upset_word == 10 + i) continue;
      if (e.send_ue_word == 10 + i) continue;
      check(w[10+i] == want, $sformatf(
            "%s word %0d: expected %h, seen %h", tag, 10 + i, want, w[10+i]));
    end
    for (int i = 26; i < 32; i++)
      if (e.send_ue_word != i)
        check(w[i] == 64'd0, $sformatf("%s word %0d: expected 0, seen %h", tag, i, w[i]));

    // outcome
    model_pay_prod += length;
    held_words -= e.kept_limit - length / 8;
    if (trunc) truncated++;
    model_reserved--;
    if (desc_ok) begin
      records++;
      if ((model_prod & ((1 << desc_count) - 1)) == (1 << desc_count) - 1) desc_wraps_seen++;
      model_prod = (model_prod + 1) & 16'hFFFF;
      if (serial_events) consume_q.push_back(start + length);
      else
        fork
          consume(start + length);
        join_none
    end else begin
      drops_desc_err++;
    end
    slot_busy[e.slot] = 1'b0;
    last_progress = cycle;
  endtask

  // software consumer
  int consume_pending = 0;
  longint consume_q[$];
  int consume_epoch;
  task automatic consume(input longint pay_end);
    int delay = $urandom % (consume_delay_max + 1);
    int my_epoch = epoch;
    consume_pending++;
    repeat (delay) @(posedge clk);
    if (my_epoch == epoch) begin
      desc_cons <= desc_cons + 16'd1;
      pay_cons  <= 32'(pay_end);
    end
    consume_pending--;
  endtask

  // capture model: starts readouts in order, drops when no descriptor is free
  task automatic starter();
    for (int k = 0; k < n_events; k++) begin
      event_c e = events[k];
      int gap = $urandom % (start_gap_max + 1);
      repeat (gap) @(posedge clk);
      while (slot_busy[0] && slot_busy[1]) @(posedge clk);
      if (serial_events) begin
        // software frees space only between events, so every room check of an event sees one
        // consumer value
        while (model_reserved != 0 || consume_pending != 0 || ev_start) @(posedge clk);
        while (consume_q.size() > 0 &&
               (($urandom % 100 < consume_pct) ||
                ((model_prod - desc_cons) & 16'hFFFF) == (1 << desc_count))) begin
          desc_cons <= desc_cons + 16'd1;
          pay_cons  <= 32'(consume_q.pop_front());
          @(posedge clk);
        end
        @(posedge clk);
        e.kept_limit = int'(exact_length(e, model_pay_prod, pay_cons) / 8);
      end
      if (k > 0 && $urandom % 2)
        while (!events[k-1].payload_sent && events[k-1].started) @(posedge clk);
      e.slot = slot_busy[0] ? 1'b1 : 1'b0;
      slot_busy[e.slot] = 1'b1;
      info_reg[e.slot] = e.info;
      @(posedge clk);
      while (cycle - reset_cycle < INIT_GRACE) @(posedge clk);
      @(negedge clk);
      if (desc_avail) begin
        ev_start  = 1'b1;
        ev_slot   = e.slot;
        e.started = 1'b1;
        started_q.push_back(e);
        @(negedge clk);
        ev_start = 1'b0;
      end else begin
        drops_desc++;
        slot_busy[e.slot] = 1'b0;
      end
      last_progress = cycle;
    end
  endtask

  // coder model
  task automatic payload_source();
    forever begin
      event_c e;
      while (next_payload >= started_q.size()) @(posedge clk);
      e = started_q[next_payload];
      repeat ($urandom % 40) @(posedge clk);
      @(negedge clk);
      for (int i = 0; i < e.n_words; i++) begin
        pay_valid = 1'b1;
        pay_data  = e.words[i];
        pay_last  = (i == e.n_words - 1);
        pay_ue    = (i == e.pay_ue_word);
        @(negedge clk);
        pay_valid = 1'b0;
        pay_last  = 1'b0;
        pay_ue    = 1'b0;
        repeat (word_gap_min + ($urandom % (word_gap_max - word_gap_min + 1))) @(negedge clk);
      end
      e.payload_sent = 1'b1;
      next_payload++;
    end
  endtask

  // feature unit model
  task automatic feature_source();
    forever begin
      event_c e;
      while (next_features >= started_q.size()) @(posedge clk);
      e = started_q[next_features];
      repeat ($urandom % (8 * e.n_words + 50)) @(posedge clk);
      @(negedge clk);
      for (int i = 0; i < 64; i++) begin
        fv_valid = 1'b1;
        fv_index = 6'(i);
        fv_data  = e.features[i];
        fv_slot  = e.slot;
        fv_last  = (i == 63);
        fv_ue    = (i == e.fv_ue_index);
        @(negedge clk);
        fv_valid = 1'b0;
        fv_last  = 1'b0;
        fv_ue    = 1'b0;
        // a feature already held for the word being assembled
        if (e.stage_kind == 2 && !e.stage_done && i % 4 != 3 && $urandom % 4 == 0)
          flip_feature(e, i);
        repeat ($urandom % 3) @(negedge clk);
      end
      e.features_sent = 1'b1;
      next_features++;
    end
  endtask

  task automatic stage_flip_done(input event_c e, input int kind, input int address);
    e.stage_done = 1'b1;
    e.stage_ue   = e.stage_double;
    stage_flips[kind][e.stage_double]++;
    expect_stage(e.stage_double, address);
  endtask

  // feature entry: 16 data bits and 6 check bits
  task automatic flip_feature(input event_c e, input int index);
    int entry = $urandom % (index % 4 + 1);
    int flips[2];
    bit [15:0] mask = '0;
    pick_flips(16, 0, 6, e.stage_double, flips[0], flips[1]);
    foreach (flips[n]) begin
      int position = flips[n];
      if (position >= 16) begin
        u_dut.u_desc_buf.fv_check_reg[6*entry+position-16] =
            ~u_dut.u_desc_buf.fv_check_reg[6*entry+position-16];
      end else if (position >= 0) begin
        u_dut.u_desc_buf.fv_word_reg[16*entry+position] =
            ~u_dut.u_desc_buf.fv_word_reg[16*entry+position];
        mask[position] = 1'b1;
      end
    end
    if (e.stage_double) e.features[4*(index/4)+entry] ^= mask;
    stage_flip_done(e, 2, 64 + 10 + index / 4);
  endtask

  // held result field 0 class and flags (12 data, 6 check), 1 margin, 2 to 9 scores (24 and 6)
  task automatic flip_result(input event_c e, input int field, input bit twice);
    int flips[2];
    int data_width = (field == 0) ? 12 : SCORE_W;
    pick_flips(data_width, 0, 6, twice, flips[0], flips[1]);
    foreach (flips[n]) begin
      int position = flips[n];
      if (position < 0) continue;
      if (position >= data_width) begin
        int check_bit = position - data_width;
        if (field < 2)
          u_dut.u_desc_buf.res_hold_check_reg[6*field+check_bit] =
              ~u_dut.u_desc_buf.res_hold_check_reg[6*field+check_bit];
        else
          u_dut.u_desc_buf.res_hold_score_check_reg[6*(field-2)+check_bit] =
              ~u_dut.u_desc_buf.res_hold_score_check_reg[6*(field-2)+check_bit];
      end else if (field == 0 && position < 4) begin
        u_dut.u_desc_buf.res_hold_class_reg[position] =
            ~u_dut.u_desc_buf.res_hold_class_reg[position];
        if (twice) e.res_class[position] = ~e.res_class[position];
      end else if (field == 0) begin
        u_dut.u_desc_buf.res_hold_flags_reg[position-4] =
            ~u_dut.u_desc_buf.res_hold_flags_reg[position-4];
        if (twice) e.res_flags[position-4] = ~e.res_flags[position-4];
      end else if (field == 1) begin
        u_dut.u_desc_buf.res_hold_margin_reg[position] =
            ~u_dut.u_desc_buf.res_hold_margin_reg[position];
        if (twice) e.margin[position] = ~e.margin[position];
      end else begin
        u_dut.u_desc_buf.res_hold_scores_reg[SCORE_W*(field-2)+position] =
            ~u_dut.u_desc_buf.res_hold_scores_reg[SCORE_W*(field-2)+position];
        if (twice) e.scores[field-2][position] = ~e.scores[field-2][position];
      end
    end
  endtask

  // Both fields that one write checks, each flipped once or twice: scores 2p and 2p + 1 right
  // after the result is taken, checked at write p + 3, or class and flags with the margin after
  // the first write, checked at the second. Each field found counts, the uncorrectable one is
  // logged when there is one, and the other sets OVERFLOW.
  task automatic flip_pair(input event_c e);
    int kind = pair_rotation % 2;
    int pattern = (pair_rotation / 2) % 3;
    int score_pair = $urandom % 4;
    int fields[2];
    bit twice[2];
    int address;
    bit [7:0] flags_written;
    pair_rotation++;
    twice[0] = (pattern == 2);
    twice[1] = (pattern >= 1);
    if (pattern == 1 && $urandom % 2 == 1) begin
      twice[0] = 1'b1;
      twice[1] = 1'b0;
    end
    if (kind == 0) begin
      check(u_dut.u_desc_buf.res_hold_valid_reg && u_dut.u_desc_buf.res_hold_step_reg == 3'd0,
            "result pair: held result not taken or already written");
      fields[0] = 2 + 2 * score_pair;
      fields[1] = 3 + 2 * score_pair;
      address   = 96 + 6 + score_pair;
    end else begin
      while (!(u_dut.u_desc_buf.res_hold_valid_reg && u_dut.u_desc_buf.res_hold_step_reg == 3'd1))
      @(negedge clk);
      fields[0] = 0;
      fields[1] = 1;
      address   = 96 + 3;
    end
    check(u_dut.u_desc_buf.res_hold_slot_reg == e.slot, "result pair: held result of another slot");
    flags_written = e.res_flags;
    foreach (fields[n]) begin
      flip_result(e, fields[n], twice[n]);
      expect_stage(twice[n], address);
    end
    // word 0 took the flags at the first write, so flipped flags reach no record
    if (kind == 1) e.res_flags = flags_written;
    e.stage_ue = e.stage_ue | twice[0] | twice[1];
    pair_last_ue = twice[0] | twice[1];
    pair_last_addr = address;
    pair_flips[kind][pattern]++;
  endtask

  // tree engine model
  task automatic result_source();
    forever begin
      event_c e;
      while (next_result >= started_q.size()) @(posedge clk);
      e = started_q[next_result];
      while (!e.features_sent) @(posedge clk);
      repeat (8 + ($urandom % (result_delay_max + 1))) @(posedge clk);
      @(negedge clk);
      res_valid = 1'b1;
      res_slot = e.slot;
      res_class = e.res_class;
      res_margin = e.margin;
      res_scores = {
        e.scores[7],
        e.scores[6],
        e.scores[5],
        e.scores[4],
        e.scores[3],
        e.scores[2],
        e.scores[1],
        e.scores[0]
      };
      res_flags = e.res_flags;
      @(negedge clk);
      res_valid = 1'b0;
      // The held result is written from the next cycle on. Class and flags are checked at the
      // first write, the margin at the second and scores 2p and 2p + 1 at write p + 3.
      if (hold_upset_pct > 0 && $urandom % 100 < hold_upset_pct) begin
        bit twice = $urandom % 2;
        flip_result(e, 0, twice);
        e.stage_ue = e.stage_ue | twice;
        hold_upsets[twice]++;
        expect_stage(twice, 96);
      end
      if (e.stage_kind == 3) begin
        int field = $urandom % 10;
        flip_result(e, field, e.stage_double);
        stage_flip_done(e, 3, (field == 0) ? 96 : (field == 1) ? 96 + 3 : 96 + 6 + (field - 2) / 2);
      end
      if (pair_mode) flip_pair(e);
      if (upset_pct > 0 && $urandom % 100 < upset_pct) begin
        // the stored result is complete six cycles after the pulse, the check pass starts later
        int word = 10 + $urandom % 16;
        int first = $urandom % 72;
        int second = (first + 1 + $urandom % 71) % 72;
        bit twice = $urandom % 2;
        repeat (6) @(negedge clk);
        flip_buffer(e.slot, word, first);
        if (twice) flip_buffer(e.slot, word, second);
        e.buffer_upset = twice;
        e.upset_word   = word;
        if (twice) upsets_double++;
        else upsets_single++;
      end
      e.result_sent = 1'b1;
      next_result++;
    end
  endtask

  // slave handshakes and checks
  function automatic int pick_resp(input bit desc);
    int pct = desc ? desc_err_pct : pay_err_pct;
    if ($urandom % 100 < pct) return ($urandom % 2) ? 2 : 3;
    return 0;
  endfunction

  function automatic int w_room();
    int need = 0;
    foreach (aw_q[i]) need += aw_q[i].beats - aw_q[i].got;
    return need - w_buf.size();
  endfunction

  int report_depth_max = 0;
  int send_ue_late = 0;
  int send_ue_early = 0;
  int send_ue_unused = 0;
  int fix_bursts = 0;
  bit stall_now = 1'b0;

  function automatic int head_desc_bursts();
    event_c e;
    if (next_final >= started_q.size()) return 2;
    e = started_q[next_final];
    // words 0 to 3 are written again when the stream alone found the uncorrectable word
    if (e.send_ue && e.pay_ue_word < 0 && e.fv_ue_index < 0 && !e.buffer_upset) return 3;
    return 2;
  endfunction

  task automatic flip_twice(input bit slot, input int word);
    int first = $urandom % 72;
    int second = (first + 1 + $urandom % 71) % 72;
    @(negedge clk);
    flip_buffer(slot, word, first);
    flip_buffer(slot, word, second);
  endtask

  // word 0, 3 or 4 turns uncorrectable right after the check pass
  always @(posedge clk) begin
    if (rst_n && u_dut.u_desc_buf.scan_done && next_final < started_q.size()) begin
      event_c e;
      int target;
      e = started_q[next_final];
      if (e.send_ue_plan == 2 && !e.send_ue) begin
        case ($urandom % 3)
          0: target = 0;
          1: target = 3;
          default: target = 4;
        endcase
        e.send_ue = 1'b1;
        e.send_ue_word = target;
        send_ue_early++;
        fork
          flip_twice(e.slot, target);
        join_none
      end
    end
  end

  // flips of the skid buffers and of the payload start and length, and the counts
  always @(posedge clk) begin
    if (rst_n) begin
      stage_ce_total <= stage_ce_total + int'(err_ce_count);
      stage_ue_total <= stage_ue_total + int'(err_ue_count);
      stage_lost_total <= stage_lost_total + int'(err_lost);
      // memory words found, counted beside the registers
      memory_ce_found <= memory_ce_found +
          $countones(u_dut.u_pay_fifo.err_valid & ~u_dut.u_pay_fifo.err_ue) +
          $countones(u_dut.u_desc_buf.err_valid & ~u_dut.u_desc_buf.err_ue);
      memory_ue_found <= memory_ue_found +
          $countones(u_dut.u_pay_fifo.err_valid & u_dut.u_pay_fifo.err_ue) +
          $countones(u_dut.u_desc_buf.err_valid & u_dut.u_desc_buf.err_ue);
      if (u_dut.u_plan.info_valid && u_dut.info_ready) next_info <= next_info + 1;
    end
  end

  // the event whose payload holds the word, among those not yet finished
  function automatic int pay_owner(input bit [63:0] word);
    int owner = -1;
    for (int k = next_final; k < started_q.size() && k <= next_payload; k++)
    for (int i = 0; i < started_q[k].n_words; i++)
    if (owner < 0 && started_q[k].words[i] == word) owner = k;
    return owner;
  endfunction

  // payload skid entry: 64 data bits and 8 check bits
  task automatic flip_pay_skid(input event_c e);
    int head = int'(u_dut.u_pay_fifo.skid_head);
    bit [63:0] held_word = u_dut.u_pay_fifo.skid_data[head];
    bit [63:0] mask = '0;
    int flips[2];
    pick_flips(64, 0, 8, e.stage_double, flips[0], flips[1]);
    foreach (flips[n]) begin
      int position = flips[n];
      if (position >= 64) begin
        u_dut.u_pay_fifo.skid_check[8*head+position-64] =
            ~u_dut.u_pay_fifo.skid_check[8*head+position-64];
      end else if (position >= 0) begin
        u_dut.u_pay_fifo.skid_data[head][position] = ~u_dut.u_pay_fifo.skid_data[head][position];
        mask[position] = 1'b1;
      end
    end
    if (e.stage_double && mask != 64'd0)
      foreach (e.words[i]) if (e.words[i] == held_word) e.words[i] ^= mask;
    stage_flip_done(e, 0, 0);
  endtask

  // descriptor skid entry: 64 data bits, 5 index bits and 8 check bits
  task automatic flip_desc_skid(input event_c e);
    int head = int'(u_dut.u_desc_buf.skid_head);
    int index = int'(u_dut.u_desc_buf.skid_index[head]);
    int flips[2];
    pick_flips(64, 5, 8, e.stage_double, flips[0], flips[1]);
    foreach (flips[n]) begin
      int position = flips[n];
      if (position >= 69) begin
        u_dut.u_desc_buf.skid_check[8*head+position-69] =
            ~u_dut.u_desc_buf.skid_check[8*head+position-69];
      end else if (position >= 64) begin
        u_dut.u_desc_buf.skid_index[head][position-64] =
            ~u_dut.u_desc_buf.skid_index[head][position-64];
      end else if (position >= 0) begin
        u_dut.u_desc_buf.skid_data[head][position] = ~u_dut.u_desc_buf.skid_data[head][position];
      end
    end
    // an uncorrectable entry leaves as it is, so its report names the index it holds, and the
    // word it lands on carries no checked value
    if (e.stage_double) begin
      e.send_ue = 1'b1;
      e.send_ue_word = index;
      index = int'(u_dut.u_desc_buf.skid_index[head]);
    end
    stage_flip_done(e, 1, 32 + index);
  endtask

  // payload start, end and length: 32 data bits and 7 check bits each
  task automatic flip_info(input event_c e);
    int flips[2];
    pick_flips(32, 0, 7, e.stage_double, flips[0], flips[1]);
    foreach (flips[n]) begin
      int position = flips[n];
      if (position >= 32) begin
        u_dut.u_plan.info_check_reg[7*e.info_entry+position-32] =
            ~u_dut.u_plan.info_check_reg[7*e.info_entry+position-32];
      end else if (position >= 0) begin
        case (e.info_entry)
          0: u_dut.u_plan.info_start_reg[position] = ~u_dut.u_plan.info_start_reg[position];
          1: u_dut.u_plan.info_end_reg[position] = ~u_dut.u_plan.info_end_reg[position];
          default:
          u_dut.u_plan.info_length_reg[position] = ~u_dut.u_plan.info_length_reg[position];
        endcase
      end
    end
    // the end is no longer read once the length is formed, so that flip is never found
    if (e.info_phase == 1 && e.info_entry == 1) begin
      e.stage_done = 1'b1;
      stage_dead++;
      return;
    end
    stage_flip_done(e, 4, 128 + 4);
  endtask

  // One bit of one length copy, or the same bit of two, in the cycle that encodes them. The copies
  // disagree, so the length is formed again from start and end and one CE is counted.
  task automatic flip_length_copy(input event_c e);
    int position = $urandom % 32;
    int copy = $urandom % 3;
    case (copy)
      0: u_dut.u_plan.g_length_copy[0].u_copy.word_reg[position] = ~u_dut.u_plan.g_length_copy[0].u_copy.word_reg[position];
      1: u_dut.u_plan.g_length_copy[1].u_copy.word_reg[position] = ~u_dut.u_plan.g_length_copy[1].u_copy.word_reg[position];
      default: u_dut.u_plan.g_length_copy[2].u_copy.word_reg[position] = ~u_dut.u_plan.g_length_copy[2].u_copy.word_reg[position];
    endcase
    if (e.stage_double) begin
      case ((copy + 1) % 3)
        0: u_dut.u_plan.g_length_copy[0].u_copy.word_reg[position] = ~u_dut.u_plan.g_length_copy[0].u_copy.word_reg[position];
        1: u_dut.u_plan.g_length_copy[1].u_copy.word_reg[position] = ~u_dut.u_plan.g_length_copy[1].u_copy.word_reg[position];
        default: u_dut.u_plan.g_length_copy[2].u_copy.word_reg[position] = ~u_dut.u_plan.g_length_copy[2].u_copy.word_reg[position];
      endcase
    end
    e.stage_double = 1'b0;
    stage_flip_done(e, 4, 128 + 4);
  endtask

  // One flip of the W data register (word, kind, slot or check bits) while its beat waits for
  // WREADY. WDATA must not change, the record must stay exact, and the beat's check counts one CE
  // logged at 32 * 5 plus 1 for a descriptor word.
  always @(posedge clk) if (m_axi_wvalid && m_axi_wready) wdata_flipped = 1'b0;

  always @(negedge clk) begin
    if (!rst_n) begin
      wdata_flipped = 1'b0;
    end else if (wdata_mode && m_axi_wvalid && !m_axi_wready && !wdata_flipped &&
                 $urandom % 3 == 0) begin
      int position;
      bit desc;
      position = $urandom % 74;
      desc = u_dut.u_axi_writer.wdata_desc_reg;
      if (position < 64)
        u_dut.u_axi_writer.wdata_reg[position] = ~u_dut.u_axi_writer.wdata_reg[position];
      else if (position == 64)
        u_dut.u_axi_writer.wdata_slot_reg = ~u_dut.u_axi_writer.wdata_slot_reg;
      else if (position == 65)
        u_dut.u_axi_writer.wdata_desc_reg = ~u_dut.u_axi_writer.wdata_desc_reg;
      else
        u_dut.u_axi_writer.wdata_check_reg[position-66] =
            ~u_dut.u_axi_writer.wdata_check_reg[position-66];
      expect_stage(1'b0, 32 * 5 + int'(desc));
      wdata_flips++;
      wdata_flipped = 1'b1;
    end
  end

  always @(negedge clk) begin
    if (rst_n && stage_mode) begin
      // payload skid, the entry's event found by the word it holds
      if (u_dut.u_pay_fifo.skid_count != 3'd0 && $urandom % 4 == 0) begin
        int owner;
        owner = pay_owner(u_dut.u_pay_fifo.skid_data[u_dut.u_pay_fifo.skid_head]);
        if (owner >= 0 && started_q[owner].stage_kind == 0 && !started_q[owner].stage_done)
          flip_pay_skid(started_q[owner]);
      end
      // Descriptor skid while the whole descriptor streams. Two flips go to word 4 in every other
      // event, which must then leave with the exact start and length, and otherwise to a later
      // word, and the rewrite of words 0 to 3 then gives the flag.
      if (next_final < started_q.size() && started_q[next_final].stage_kind == 1 &&
          !started_q[next_final].stage_done && u_dut.u_desc_buf.send_state == 2'd2 &&
          u_dut.u_desc_buf.last_word == 5'd31 && u_dut.u_desc_buf.skid_count != 3'd0) begin
        int held = int'(u_dut.u_desc_buf.skid_index[u_dut.u_desc_buf.skid_head]);
        if (!started_q[next_final].stage_double ? $urandom % 8 == 0 :
            started_q[next_final].id % 2 ? held == 4 : held >= 5 && $urandom % 8 == 0)
          flip_desc_skid(started_q[next_final]);
      end
      // start and end while the length is formed, or start, end and length while they wait for
      // the descriptor buffer
      if (next_info < started_q.size() && started_q[next_info].stage_kind == 4 &&
          !started_q[next_info].stage_done &&
          started_q[next_info].info_phase != 2 &&
          u_dut.u_plan.plan_state_reg == (started_q[next_info].info_phase ? 2'd2 : 2'd3))
        flip_info(started_q[next_info]);
      if (next_info < started_q.size() && started_q[next_info].stage_kind == 4 &&
          !started_q[next_info].stage_done && started_q[next_info].info_phase == 2 &&
          u_dut.u_plan.plan_state_reg == 3'd4)
        flip_length_copy(started_q[next_info]);
    end
  end

  // error reports: each one a memory raises must leave the writer once, with its kind
  typedef struct {
    bit ue;
    int addr;
  } report_t;
  report_t report_q[4][$];
  int reports_in = 0;
  int reports_out = 0;
  int report_backlog_max = 0;

  function automatic bit reports_drained();
    for (int m = 0; m < 4; m++) if (report_q[m].size() != 0) return 1'b0;
    return 1'b1;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int m = 0; m < 4; m++) report_q[m].delete();
    end else begin
      int backlog;
      backlog = 0;
      if (err_valid) begin
        int m;
        int found;
        bit addr_known;
        m = int'(err_mem) - `CRS_MEM_PAY_FIFO;
        found = -1;
        addr_known = 1'b0;
        reports_out++;
        if (m >= 0 && m < 4) begin
          foreach (report_q[m][i]) begin
            if (found < 0 && report_q[m][i].ue == err_ue) found = i;
            if (report_q[m][i].addr == int'(err_addr)) addr_known = 1'b1;
          end
          check(found >= 0, $sformatf(
                "error report %s from memory %0d at %0d that no memory raised",
                err_ue ? "UE" : "CE",
                err_mem,
                err_addr
                ));
          check(addr_known, $sformatf(
                "error report from memory %0d names address %0d, none of its waiting reports",
                err_mem,
                err_addr
                ));
          if (found >= 0) report_q[m].delete(found);
        end
      end
      for (int m = 0; m < 4; m++) begin
        bit valid;
        report_t r;
        if (m < 2) begin
          valid  = u_dut.u_pay_fifo.err_valid[m];
          r.ue   = u_dut.u_pay_fifo.err_ue[m];
          r.addr = int'(u_dut.u_pay_fifo.err_addr[5*m+:5]);
        end else begin
          valid  = u_dut.u_desc_buf.err_valid[m-2];
          r.ue   = u_dut.u_desc_buf.err_ue[m-2];
          r.addr = int'(u_dut.u_desc_buf.err_addr[5*(m-2)+:5]);
        end
        if (valid) begin
          report_q[m].push_back(r);
          reports_in++;
        end
        if (report_q[m].size() > 0) backlog++;
      end
      if (backlog > report_backlog_max) report_backlog_max = backlog;
      foreach (report_q[m])
      if (report_q[m].size() > report_depth_max) report_depth_max = report_q[m].size();
    end
  end

  // upsets of the tmr words, one word at a time so that every one gives its own fix pulse
  int tmr_events = 0;
  int tmr_patterns[3] = '{0, 0, 0};
  int dut_tmr_fix = 0;
  int tmr_word_flips[TMR_WORDS];
  int span_flips[SPAN_WORDS];
  task automatic tmr_upsetter();
    forever begin
      int word;
      int width;
      int pattern;
      int copy;
      int bit_index;
      repeat (3 + $urandom % tmr_upset_gap) @(negedge clk);
      word = $urandom % (TMR_WORDS + SPAN_WORDS);
      width = tmr_width(word) + 1;
      pattern = $urandom % 3;
      copy = $urandom % 3;
      bit_index = $urandom % width;
      if (word >= TMR_WORDS) begin
        flip_span(word - TMR_WORDS, bit_index);
        span_flips[word-TMR_WORDS]++;
        tmr_events++;
        continue;
      end
      tmr_word_flips[word]++;
      flip_tmr(word, copy, bit_index);
      if (pattern == 1) flip_tmr(word, (copy + 1 + $urandom % 2) % 3, bit_index);
      if (pattern == 2) flip_tmr(word, copy, (bit_index + 1 + $urandom % (width - 1)) % width);
      tmr_patterns[pattern]++;
      tmr_events++;
    end
  endtask

  // each flip waits for a cycle in which the register steers something: word 4 offered for the span
  // pick check, a descriptor request for the entry check, any cycle for the report flags and pulses
  int check_flips[4] = '{0, 0, 0, 0};
  int check_held = 0;
  task automatic check_upsetter();
    forever begin
      int word;
      int bit_index;
      int waited;
      repeat (3 + $urandom % check_upset_gap) @(negedge clk);
      word = $urandom % 4;
      case (word)
        0: bit_index = $urandom % 3;
        1: bit_index = 0;
        2: bit_index = 8 + $urandom % 12;
        default: bit_index = 0;
      endcase
      waited = 0;
      while (waited < 2000 && ((word == 0 && bit_index == 2 && !(u_dut.ds_payload && u_dut.ds_valid)) ||
                               (word == 1 && !u_dut.desc_req))) begin
        @(negedge clk);
        waited++;
      end
      if (waited == 2000) continue;
      flip_check(word, $urandom % 3, bit_index);
      check_flips[word]++;
      tmr_events++;
    end
  endtask

  // Without span stage or descriptor address flips, neither word 4 nor a descriptor request may wait
  // on a check.
  always @(posedge clk) begin
    if (rst_n && check_upset_gap > 0) begin
      if (u_dut.span_hold || (u_dut.desc_req && u_dut.desc_addr_bad)) check_held++;
    end
  end

  // single flips in runs of words of both descriptor buffers and in the FIFO, so that reports
  // of several memories meet; a word is left alone long enough to be corrected before its next
  // flip
  longint last_flip[4][32];
  task automatic report_burster();
    forever begin
      int start;
      repeat (report_burst_gap / 2 + $urandom % report_burst_gap) @(negedge clk);
      start = $urandom % 29;
      for (int slot = 0; slot < 2; slot++)
      for (int word = start; word < start + 4; word++)
      if (cycle - last_flip[2+slot][word] > 3000 || last_flip[2+slot][word] == 0) begin
        flip_buffer(slot[0], word, $urandom % 72);
        last_flip[2+slot][word] = cycle;
      end
      for (int half = 0; half < 2; half++) begin
        int word = $urandom % 32;
        if (cycle - last_flip[half][word] > 3000 || last_flip[half][word] == 0) begin
          flip_fifo(half[0], word, $urandom % 72);
          last_flip[half][word] = cycle;
        end
      end
    end
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    room_last <= ((((model_prod - desc_cons) & 16'hFFFF) + model_reserved) < (1 << desc_count));
    if (!rst_n) begin
      check(
          !m_axi_awvalid && !m_axi_wvalid && !m_axi_bready, $sformatf(
          "valid or ready during reset: aw %b w %b b %b", m_axi_awvalid, m_axi_wvalid, m_axi_bready
          ));
      m_axi_awready <= 1'b0;
      m_axi_wready  <= 1'b0;
      m_axi_bvalid  <= 1'b0;
    end else begin
      // outputs that follow the model, before this edge's updates
      if (cycle - reset_cycle > INIT_GRACE) begin
        bit want;
        want = ring_en && room_last;
        check(desc_avail == want, $sformatf(
              "desc_avail %b, expected %b (room a cycle ago %b, now prod %0d cons %0d reserved %0d count %0d)",
              desc_avail,
              want,
              room_last,
              model_prod,
              desc_cons,
              model_reserved,
              1 << desc_count
              ));
        check(ring_busy == (model_reserved != 0), "ring_busy");
        check(desc_prod == 16'(model_prod), $sformatf(
              "desc_prod %0d, expected %0d", desc_prod, model_prod));
      end
      dut_records += cnt_record;
      dut_drop_desc_err += cnt_drop_desc_err;
      dut_truncated += cnt_truncated;
      dut_payload_err += cnt_payload_err;
      dut_tmr_fix += tmr_fix;
      if (err_valid) begin
        ce_reports += !err_ue;
        ue_reports += err_ue;
        check((err_mem >= `CRS_MEM_PAY_FIFO && err_mem <= `CRS_MEM_DESC_BUF + 1) ||
              err_mem == `CRS_MEM_STG_RECORD, $sformatf("error report from memory %0d", err_mem));
        if (err_mem == `CRS_MEM_STG_RECORD) begin
          int found;
          found = -1;
          foreach (stage_report_q[i])
          if (found < 0 && stage_report_q[i].ue == err_ue && stage_report_q[i].addr == int'(err_addr))
            found = i;
          check(found >= 0, $sformatf(
                "register report %s at address %0d with none expected", err_ue ? "UE" : "CE",
                err_addr));
          if (found >= 0) stage_report_q.delete(found);
          if (pair_mode) begin
            pair_logged++;
            check(err_ue == pair_last_ue && int'(err_addr) == pair_last_addr, $sformatf(
                  "result pair: logged %s at %0d, expected %s at %0d",
                  err_ue ? "UE" : "CE",
                  err_addr,
                  pair_last_ue ? "UE" : "CE",
                  pair_last_addr
                  ));
          end
        end
      end
      if (ev_start) begin
        check(desc_avail, "ev_start without desc_avail");
        model_reserved++;
      end

      // words waiting in the writer, seen from outside
      if (pay_valid && next_payload < started_q.size()) begin
        if (started_q[next_payload].offered < started_q[next_payload].kept_limit) held_words++;
        started_q[next_payload].offered++;
        if (held_words > started_q[next_payload].max_held)
          started_q[next_payload].max_held = int'(held_words);
      end

      // address
      if (m_axi_awvalid && m_axi_awready) begin
        aw_t aw;
        longint a;
        bit is_desc;
        a = m_axi_awaddr;
        is_desc = (a >= {desc_base[31:8], 8'd0}) &&
            (a < longint'({desc_base[31:8], 8'd0}) + 256 * (1 << desc_count));
        aw.addr = a;
        aw.beats = m_axi_awlen + 1;
        aw.got = 0;
        aw.desc = is_desc;
        aw.count = -1;
        last_progress = cycle;
        check(
            m_axi_awsize == 3 && m_axi_awburst == 1 && m_axi_awcache == 4'b0011 &&
                  m_axi_awprot == 0 && m_axi_awlen < 16,
            $sformatf(
            "AW attributes size %0d burst %0d cache %b prot %b len %0d",
            m_axi_awsize,
            m_axi_awburst,
            m_axi_awcache,
            m_axi_awprot,
            m_axi_awlen
            ));
        check((a >> 12) == ((a + 8 * aw.beats - 1) >> 12), $sformatf(
              "burst at %h of %0d beats crosses 4 KB", a, aw.beats));
        if (is_desc) begin
          longint want;
          int want_beats;
          want = desc_addr(model_prod) + ((desc_aw_seen == 1) ? 128 : 0);
          want_beats = (desc_aw_seen < 2) ? 16 : 4;
          check(a == want && aw.beats == want_beats && desc_aw_seen < head_desc_bursts(), $sformatf(
                "descriptor burst %0d at %h len %0d, expected %h len %0d, %0d bursts due",
                desc_aw_seen,
                a,
                aw.beats,
                want,
                want_beats,
                head_desc_bursts()
                ));
          if (desc_aw_seen == 2) fix_bursts++;
          check(((model_prod - desc_cons) & 16'hFFFF) < (1 << desc_count), $sformatf(
                "descriptor %0d written with consumer at %0d", model_prod, desc_cons));
          desc_aw_seen++;
        end else begin
          pay_burst_t pb;
          longint want;
          want = pay_addr(aw_pay_count);
          check(a == want, $sformatf(
                "payload burst at %h, expected %h (byte count %0d)", a, want, aw_pay_count));
          check(aw_pay_count + 8 * aw.beats - longint'({pay_cons[31:3], 3'd0}) <= ring_bytes(),
                $sformatf(
                "payload burst to byte %0d with consumer at %0d, ring %0d",
                aw_pay_count + 8 * aw.beats,
                pay_cons,
                ring_bytes()
                ));
          if (pay_addr(
                  aw_pay_count + 8 * aw.beats
              ) < pay_addr(
                  aw_pay_count
              ) || pay_addr(
                  aw_pay_count + 8 * aw.beats
              ) == pay_addr(
                  0
              ))
            wraps_seen++;
          pb.count = aw_pay_count;
          pb.beats = aw.beats;
          pb.resp = 0;
          pb.done = 1'b0;
          pay_bursts[aw_pay_count] = pb;
          pay_order.push_back(aw_pay_count);
          aw.count = aw_pay_count;
          aw_pay_count += 8 * aw.beats;
        end
        aw_q.push_back(aw);
      end

      // data
      if (m_axi_wvalid && m_axi_wready) begin
        beat_t bt;
        bt.data = m_axi_wdata;
        bt.last = m_axi_wlast;
        bt.strb = m_axi_wstrb;
        w_buf.push_back(bt);
        last_progress = cycle;
      end
      while (aw_q.size() > 0 && w_buf.size() > 0) begin
        beat_t  bt;
        longint a;
        bt = w_buf.pop_front();
        a  = aw_q[0].addr + 8 * aw_q[0].got;
        check(bt.strb == 8'hFF, $sformatf("WSTRB %h", bt.strb));
        check(
            bt.last == (aw_q[0].got == aw_q[0].beats - 1), $sformatf(
            "WLAST %0d on beat %0d of %0d at %h", bt.last, aw_q[0].got, aw_q[0].beats, aw_q[0].addr
            ));
        mem[a] = bt.data;
        if (!aw_q[0].desc) held_words--;
        if (aw_q[0].desc && next_final < started_q.size()) begin
          event_c e;
          int word;
          int target;
          e = started_q[next_final];
          word = int'((aw_q[0].addr - desc_addr(model_prod)) / 8) + aw_q[0].got;
          e.desc_beats++;
          // the stream reads at most six words ahead of the beat just taken
          if ((e.send_ue_plan == 1 || e.send_ue_plan == 3) && e.send_ue_word < 0 &&
              e.desc_beats <= 32 && word == e.send_ue_beat) begin
            if (e.send_ue_plan == 1) begin
              target = word + 8 + $urandom % (18 - word);
              e.send_ue = 1'b1;
              send_ue_late++;
            end else begin
              target = 26 + $urandom % 6;
              send_ue_unused++;
            end
            e.send_ue_word = target;
            fork
              flip_twice(e.slot, target);
            join_none
          end
        end
        aw_q[0].got++;
        if (aw_q[0].got == aw_q[0].beats) begin
          b_t  b;
          aw_t done;
          done = aw_q.pop_front();
          b.due = cycle + ($urandom % (b_latency_max + 1));
          b.resp = pick_resp(done.desc);
          b.desc = done.desc;
          b.addr = done.addr;
          b.count = done.count;
          b_q.push_back(b);
        end
      end

      // response
      if (m_axi_bvalid && m_axi_bready) begin
        last_progress = cycle;
        check(cnt_payload_err == (!b_cur.desc && b_cur.resp != 0), "cnt_payload_err pulse");
        check(axi_err_valid == (b_cur.resp != 0), "axi_err_valid pulse");
        if (b_cur.resp != 0)
          check(axi_err_addr == b_cur.addr[31:0] && axi_err_info == {b_cur.desc, 2'(b_cur.resp)},
                $sformatf(
                "AXI error log: expected %h/%0d, seen %h/%0d",
                b_cur.addr,
                {
                  b_cur.desc, 2'(b_cur.resp)
                },
                axi_err_addr,
                axi_err_info
                ));
        if (b_cur.desc) begin
          desc_resp_seen++;
          if (b_cur.resp != 0) desc_resp_err++;
          if (desc_resp_seen == head_desc_bursts()) begin
            bit ok;
            bit slot;
            ok   = (desc_resp_err == 0);
            slot = (next_final < started_q.size()) ? started_q[next_final].slot : 1'b0;
            check(slot_free == (2'b01 << slot), $sformatf(
                  "slot_free %b at the descriptor outcome of slot %0d", slot_free, slot));
            check(
                cnt_record == ok && cnt_drop_desc_err == !ok, $sformatf(
                "record %b drop %b for descriptor outcome ok=%0d", cnt_record, cnt_drop_desc_err, ok
                ));
            finish_event(ok);
            desc_resp_seen = 0;
            desc_resp_err  = 0;
            desc_aw_seen   = 0;
          end else begin
            check(slot_free == 2'b00 && !cnt_record && !cnt_drop_desc_err,
                  "outcome pulse after the first descriptor response");
          end
        end else begin
          pay_bursts[b_cur.count].resp = b_cur.resp;
          pay_bursts[b_cur.count].done = 1'b1;
          if (b_cur.resp != 0) payload_errs++;
          check(slot_free == 2'b00 && !cnt_record && !cnt_drop_desc_err,
                "outcome pulse on a payload response");
        end
      end else begin
        check(
            slot_free == 2'b00 && !cnt_record && !cnt_drop_desc_err && !cnt_payload_err &&
                  !axi_err_valid,
            $sformatf(
            "pulse without a response: free %b rec %b drop %b perr %b log %b",
            slot_free,
            cnt_record,
            cnt_drop_desc_err,
            cnt_payload_err,
            axi_err_valid
            ));
      end

      // drive next cycle
      stall_now = stall_during_input && (next_payload < started_q.size());
      m_axi_awready <= !stall_now && ($urandom % 100 < aw_ready_pct);
      m_axi_wready <= !stall_now && ($urandom % 100 < w_ready_pct) &&
          (w_before_aw ? (w_buf.size() < 64) : (w_room() > 0));
      if (m_axi_bvalid && m_axi_bready) b_hold = 1'b0;
      if (!b_hold) begin
        if (b_q.size() > 0 && b_q[0].due <= cycle && ($urandom % 100 < b_ready_pct)) begin
          b_cur  = b_q.pop_front();
          b_hold = 1'b1;
          m_axi_bvalid <= 1'b1;
          m_axi_bresp  <= 2'(b_cur.resp);
        end else begin
          m_axi_bvalid <= 1'b0;
          m_axi_bresp  <= 2'($urandom);
        end
      end
    end
  end

  // watchdog
  always @(posedge clk) begin
    if (cycle - last_progress > WATCHDOG_CYCLES)
      $fatal(
          1,
          "no progress for %0d cycles: %0d events started, %0d finished",
          WATCHDOG_CYCLES,
          started_q.size(),
          next_final
      );
  end

  task automatic set_mode();
    if (mode == "random") begin
      n_events = 60;
      w_before_aw = $urandom % 2;
      aw_ready_pct = 30 + $urandom % 70;
      w_ready_pct = 40 + $urandom % 60;
      b_ready_pct = 30 + $urandom % 70;
      b_latency_max = $urandom % 60;
      words_max = 300;
      desc_count = 3;
      pay_pages = 16;
    end else if (mode == "errors") begin
      n_events = 60;
      pay_err_pct = 25;
      desc_err_pct = 25;
      ue_pct = 20;
      w_before_aw = $urandom % 2;
      desc_count = 2;
      pay_pages = 16;
    end else if (mode == "descfull") begin
      n_events = 60;
      desc_count = 1;
      pay_pages = 16;
      start_gap_max = 300;
      consume_delay_max = 3000;
      words_max = 60;
    end else if (mode == "ringfull") begin
      n_events = 50;
      desc_count = 4;
      pay_pages = 1;
      words_min = 60;
      words_max = 400;
      serial_events = 1'b1;
      consume_pct = 50;
      aw_ready_pct = 90;
      w_ready_pct = 90;
      b_ready_pct = 90;
      b_latency_max = 8;
    end else if (mode == "overflow") begin
      n_events = 24;
      desc_count = 3;
      pay_pages = 16;
      words_min = 40;
      words_max = 200;
      word_gap_min = 0;
      word_gap_max = 0;
      stall_during_input = 1'b1;
      serial_events = 1'b1;
    end else if (mode == "pages") begin
      desc_count = 2;
      pay_pages = 2;
      n_events = 100;
      words_min = 241;
      words_max = 241;
      start_gap_max = 20;
      result_delay_max = 100;
      consume_delay_max = 20;
      aw_ready_pct = 90;
      w_ready_pct = 90;
    end else if (mode == "tmr") begin
      n_events = 60;
      tmr_upset_gap = 40;
      desc_count = 3;
      pay_pages = 2;
      aw_ready_pct = 30 + $urandom % 70;
      w_ready_pct = 40 + $urandom % 60;
    end else if (mode == "checks") begin
      n_events = 60;
      check_upset_gap = 30;
      desc_count = 3;
      pay_pages = 16;
      aw_ready_pct = 30 + $urandom % 70;
      w_ready_pct = 40 + $urandom % 60;
    end else if (mode == "sendue") begin
      n_events = 60;
      send_ue_pct = 70;
      w_before_aw = 1'b0;
      desc_count = 3;
      pay_pages = 16;
    end else if (mode == "errburst") begin
      n_events = 60;
      report_burst_gap = 40;
      desc_count = 3;
      pay_pages = 16;
    end else if (mode == "upset") begin
      n_events   = 60;
      upset_pct  = 60;
      desc_count = 3;
      pay_pages  = 16;
    end else if (mode == "holdue") begin
      n_events = 60;
      hold_upset_pct = 50;
      desc_count = 3;
      pay_pages = 16;
    end else if (mode == "respair") begin
      n_events   = 60;
      pair_mode  = 1;
      desc_count = 3;
      pay_pages  = 16;
    end else if (mode == "stage") begin
      n_events = 160;
      stage_mode = 1;
      desc_count = 3;
      pay_pages = 16;
    end else if (mode == "wdata") begin
      n_events = 60;
      wdata_mode = 1;
      w_ready_pct = 40;
      desc_count = 3;
      pay_pages = 16;
    end else if (mode == "reset") begin
      n_events = 30;
      resets = 4;
      desc_count = 3;
      pay_pages = 4;
      w_before_aw = $urandom % 2;
    end else begin
      $fatal(1, "unknown mode %s", mode);
    end
  endtask

  task automatic clear_model();
    events.delete();
    started_q.delete();
    next_payload = 0;
    next_features = 0;
    next_result = 0;
    next_final = 0;
    model_reserved = 0;
    model_prod = 0;
    model_pay_prod = 0;
    aw_pay_count = 0;
    slot_busy[0] = 1'b0;
    slot_busy[1] = 1'b0;
    pay_bursts.delete();
    pay_order.delete();
    aw_q.delete();
    w_buf.delete();
    b_q.delete();
    b_hold = 1'b0;
    desc_resp_seen = 0;
    desc_resp_err = 0;
    desc_aw_seen = 0;
    held_words = 0;
    consume_pending = 0;
    consume_q.delete();
  endtask

  task automatic idle_inputs();
    ev_start = 1'b0;
    pay_valid = 1'b0;
    pay_last = 1'b0;
    pay_ue = 1'b0;
    fv_valid = 1'b0;
    fv_last = 1'b0;
    fv_ue = 1'b0;
    res_valid = 1'b0;
  endtask

  // one run of events, cut short by a reset when asked
  task automatic run_epoch(input bit cut);
    int made = 0;
    for (int k = 0; k < n_events; k++) events.push_back(make_event(k));
    fork
      begin : workers
        fork
          starter();
          payload_source();
          if (tmr_upset_gap > 0) tmr_upsetter();
          if (check_upset_gap > 0) check_upsetter();
          if (report_burst_gap > 0) report_burster();
          feature_source();
          result_source();
        join_none
        if (cut) begin
          // wait for bursts in flight, then pull reset under them
          repeat (200 + $urandom % 3000) @(posedge clk);
          while (aw_q.size() == 0 && b_q.size() == 0) @(posedge clk);
        end else begin
          while (next_final < started_q.size() || started_q.size() + drops_desc_epoch() < n_events)
          @(posedge clk);
          while (consume_pending != 0) @(posedge clk);
          repeat (50) @(posedge clk);
        end
        disable fork;
      end
    join
  endtask

  int drops_at_epoch_start = 0;
  function automatic int drops_desc_epoch();
    return drops_desc - drops_at_epoch_start;
  endfunction

  task automatic do_reset(input int len);
    @(negedge clk);
    rst_n = 1'b0;
    idle_inputs();
    for (int i = 0; i < len; i++) begin
      // inputs are ignored while reset is low
      @(negedge clk);
      ev_start  = $urandom;
      ev_slot   = $urandom;
      pay_valid = $urandom;
      fv_valid  = $urandom;
      res_valid = $urandom;
    end
    @(negedge clk);
    idle_inputs();
    epoch++;
    clear_model();
    desc_cons <= 16'd0;
    pay_cons  <= 32'd0;
    rst_n = 1'b1;
    reset_cycle = cycle + 1;
    last_progress = cycle;
    @(posedge clk);
    @(negedge clk);
    // first cycle after reset: nothing reserved, nothing offered
    check(!ring_busy && desc_prod == 0 && pay_prod == 0 && !m_axi_awvalid && !m_axi_wvalid,
          "state in the first cycle after reset");
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!$value$plusargs("mode=%s", mode)) mode = "random";
    instance_id = $urandom;
    ring_en = 1'b1;
    desc_base = 32'h8000_0000 + ($urandom & 32'h000F_FF00);
    pay_base = 32'h4000_0000 + ($urandom & 32'h00F0_0000);
    desc_cons = 16'd0;
    pay_cons = 32'd0;
    info_reg[0] = '0;
    info_reg[1] = '0;
    ev_slot = 1'b0;
    pay_data = '0;
    fv_index = '0;
    fv_data = '0;
    fv_slot = 1'b0;
    res_slot = 1'b0;
    res_class = '0;
    res_margin = '0;
    res_scores = '0;
    res_flags = '0;
    m_axi_bresp = 2'd0;
    set_mode();
    idle_inputs();
    clear_model();

    do_reset(5);
    for (int r = 0; r < resets; r++) begin
      drops_at_epoch_start = drops_desc;
      run_epoch(1'b1);
      do_reset(1 + $urandom % 20);
    end
    drops_at_epoch_start = drops_desc;
    // the first event after a reset is offered as soon as the writer takes it
    run_epoch(1'b0);
    repeat (4) @(posedge clk);
    begin
      int waited = 0;
      while (!reports_drained() && waited < 300) begin
        @(posedge clk);
        waited++;
      end
      check(reports_drained(), $sformatf(
            "error reports never forwarded: %0d %0d %0d %0d waiting",
            report_q[0].size(),
            report_q[1].size(),
            report_q[2].size(),
            report_q[3].size()
            ));
    end

    // totals
    check(pay_prod == 32'(model_pay_prod), $sformatf(
          "pay_prod %0d, expected %0d", pay_prod, model_pay_prod));
    check(!ring_busy, "ring_busy at rest");
    if (resets == 0) begin
      check(dut_records == records, $sformatf(
            "RECORDS pulses %0d, expected %0d", dut_records, records));
      check(dut_drop_desc_err == drops_desc_err, $sformatf(
            "DROP_DESC_ERR pulses %0d, expected %0d", dut_drop_desc_err, drops_desc_err));
      check(dut_truncated == truncated, $sformatf(
            "TRUNCATED pulses %0d, expected %0d", dut_truncated, truncated));
      check(dut_payload_err == payload_errs, $sformatf(
            "PAYLOAD_ERR pulses %0d, expected %0d", dut_payload_err, payload_errs));
      check(records + drops_desc_err + drops_desc == n_events, $sformatf(
            "events %0d: records %0d, descriptor errors %0d, no descriptor %0d",
            n_events,
            records,
            drops_desc_err,
            drops_desc
            ));
    end
    if (mode == "pages") begin
      for (int i = 1; i < 16; i++)
      check(split_seen[i] > 0, $sformatf("no burst cut to %0d beats at a 4 KB boundary", i));
      check(wraps_seen > 0, "payload ring never wrapped");
    end
    if (mode == "ringfull") check(truncated_exact > 0, "ring never filled");
    if (mode == "overflow") check(overflow_seen > 0, "FIFO never overflowed");
    if (mode == "descfull") check(drops_desc > 0, "descriptor ring never filled");
    if (mode == "upset")
      check(upsets_single > 0 && upsets_double > 0 && ce_reports > 0 && ue_reports > 0, $sformatf(
            "upsets %0d single %0d double, reports %0d CE %0d UE",
            upsets_single,
            upsets_double,
            ce_reports,
            ue_reports
            ));
    if (mode == "errors") check(drops_desc_err > 0 && payload_errs > 0, "no error responses");
    if (mode == "holdue")
      check(hold_upsets[0] > 0 && hold_upsets[1] > 0, $sformatf(
            "held result flips: %0d single, %0d double", hold_upsets[0], hold_upsets[1]));
    if (mode == "wdata") check(wdata_flips > 20, $sformatf("W data flips: %0d", wdata_flips));
    if (mode == "holdue" || mode == "stage" || mode == "respair" || mode == "wdata") begin
      $display(
          "register flips single/double: payload skid %0d/%0d, descriptor skid %0d/%0d, feature word %0d/%0d, result %0d/%0d, start and length %0d/%0d, end after use %0d, held class and flags %0d/%0d; CE counted %0d expected %0d, UE counted %0d expected %0d",
          stage_flips[0][0], stage_flips[0][1], stage_flips[1][0], stage_flips[1][1],
          stage_flips[2][0], stage_flips[2][1], stage_flips[3][0], stage_flips[3][1],
          stage_flips[4][0], stage_flips[4][1], stage_dead, hold_upsets[0], hold_upsets[1],
          stage_ce_total - memory_ce_found, stage_expected_ce,
          stage_ue_total - memory_ue_found, stage_expected_ue);
      // Checks of two groups that find errors in one cycle log one report and set OVERFLOW for
      // the other, so every report not seen must be matched by a lost pulse.
      check(stage_ce_total - memory_ce_found == stage_expected_ce &&
            stage_ue_total - memory_ue_found == stage_expected_ue &&
            stage_lost_total == stage_report_q.size(), $sformatf(
            "register flips: CE counted %0d, expected %0d, UE counted %0d, expected %0d, lost %0d, %0d reports missing",
            stage_ce_total - memory_ce_found, stage_expected_ce, stage_ue_total - memory_ue_found,
            stage_expected_ue, stage_lost_total, stage_report_q.size()));
      if (mode == "respair") begin
        check(pair_logged == pair_rotation, $sformatf(
              "result pairs: %0d flipped, %0d logged", pair_rotation, pair_logged));
        for (int k = 0; k < 2; k++)
        for (int p = 0; p < 3; p++)
        check(pair_flips[k][p] > 0, $sformatf(
              "result pairs of kind %0d: pattern %0d never flipped", k, p));
      end
      if (mode == "stage")
        for (int k = 0; k < 5; k++)
          check(stage_flips[k][0] > 0 && stage_flips[k][1] > 0, $sformatf(
                "register flips of kind %0d: %0d single, %0d double", k, stage_flips[k][0],
                stage_flips[k][1]));
    end
    if (mode == "tmr") begin
      for (int w = 0; w < TMR_WORDS; w++)
        check(tmr_word_flips[w] > 0, $sformatf("tmr word %0d never flipped", w));
      for (int w = 0; w < SPAN_WORDS; w++)
        check(span_flips[w] > 0, $sformatf("span stage %0d never flipped", w));
      check(tmr_patterns[0] > 0 && tmr_patterns[1] > 0 && tmr_patterns[2] > 0, $sformatf(
            "tmr flips: %0d single, %0d same bit in two copies, %0d two bits in one copy",
            tmr_patterns[0],
            tmr_patterns[1],
            tmr_patterns[2]
            ));
    end
    if (mode == "checks") begin
      $display("check register flips: span and offset results %0d, entry check %0d, stage reports %0d, queue stage word %0d",
               check_flips[0], check_flips[1], check_flips[2], check_flips[3]);
      for (int w = 0; w < 4; w++)
        check(check_flips[w] > 0, $sformatf("check register word %0d never flipped", w));
      check(check_held == 0, $sformatf("%0d cycles held by a check that no flipped data failed", check_held));
      check(stage_ce_total == 0 && stage_ue_total == 0 && stage_lost_total == 0 && reports_out == 0,
            $sformatf("register check flips: CE %0d, UE %0d, lost %0d, reports %0d, expected none",
                      stage_ce_total, stage_ue_total, stage_lost_total, reports_out));
    end
    check(dut_tmr_fix == tmr_events, $sformatf(
          "tmr_fix pulses %0d, expected %0d", dut_tmr_fix, tmr_events));
    if (mode == "sendue")
      check(
          send_ue_late > 0 && send_ue_early > 0 && send_ue_unused > 0 &&
                fix_bursts == send_ue_late + send_ue_early,
          $sformatf(
          "send-time upsets %0d ahead, %0d after the check, %0d in unused words, %0d rewrites",
          send_ue_late,
          send_ue_early,
          send_ue_unused,
          fix_bursts
          ));
    if (mode == "errburst")
      check(report_backlog_max >= 2 && report_depth_max >= 2, $sformatf(
            "error reports never met: %0d memories and %0d reports of one memory waiting at most",
            report_backlog_max,
            report_depth_max
            ));
    check(desc_wraps_seen > 0 || mode == "overflow", "descriptor ring never wrapped");

    $display(
        "tb_record %s: events %0d, records %0d, no descriptor %0d, descriptor errors %0d, truncated %0d (exact %0d, overflow %0d), payload errors %0d, ring wraps %0d, exact lengths %0d, tmr flips %0d, send-time upsets %0d, error reports %0d in %0d out",
        mode, n_events, records, drops_desc, drops_desc_err, truncated, truncated_exact,
        overflow_seen, payload_errs, wraps_seen, exact_checked, tmr_events,
        send_ue_late + send_ue_early, reports_in, reports_out);
    if (errors == 0 && checks > 0) $display("RESULT tb_record PASS checks=%0d", checks);
    else $display("RESULT tb_record FAIL errors=%0d", errors);
    $finish;
  end

endmodule
