`timescale 1ns / 1ps

module tb_front_end;

  localparam int CHANNELS = 16;
  localparam int RAIL_LOW = -8192;
  localparam int RAIL_HIGH = 8191;
  localparam int FILTER_CODE_W = 70;
  localparam int MS_CODE_W = 40;
  localparam longint CYCLE_LIMIT = 1000000;
  localparam int STALL_LIMIT = 2000;
  // settings are taken when a frame's first word leaves the input line
  localparam int LINE_DELAY = 16;

  logic         clk = 1'b0;
  logic         rst_n = 1'b0;
  logic         s_adc_valid = 1'b0;
  logic [  3:0] s_adc_channel = '0;
  logic [ 13:0] s_adc_data = '0;
  logic [  3:0] cfg_hp_shift = 4'd10;
  logic [  3:0] cfg_ms_shift = 4'd12;
  logic [ 31:0] cfg_ms_min = 32'h100;
  logic [191:0] cfg_gain = {16{12'd1024}};
  logic [ 23:0] cfg_watchdog = 24'h4000;
  logic [ 15:0] freeze_mask = '0;
  logic         settings_hold = 1'b0;
  logic         cfg_apply = 1'b0;
  logic [  4:0] settings_lag = 5'd0;
  logic         shadow_write = 1'b0;
  logic [  3:0] shadow_hp_shift;
  logic [  3:0] shadow_ms_shift;
  logic [ 31:0] shadow_ms_min;
  logic [191:0] shadow_gain;
  logic         scrub_en = 1'b0;
  logic         scrub_tick = 1'b0;

  wire          fe_valid;
  wire  [  3:0] fe_channel;
  wire  [ 13:0] fe_sample;
  wire  [ 13:0] fe_sample_alt;
  wire  [  3:0] fe_take_main;
  wire  [  4:0] fe_take_alt;
  wire          fe_take_alt_now;
  wire          fe_clip;
  wire  [ 31:0] fe_ms;
  wire          fe_frame_start;
  wire  [ 15:0] fe_end_mask;
  wire  [ 31:0] fe_seq;
  wire          fe_ue_valid;
  wire  [  3:0] fe_ue_channel;
  wire          wd_fire;
  wire          fe_ready;
  wire          cnt_frame_error;
  wire          cnt_watchdog;
  wire          err_valid;
  wire          err_ue;
  wire  [  5:0] err_mem;
  wire  [ 15:0] err_addr;
  wire [2:0] err_ce_count;
  wire [2:0] err_ue_count;
  wire err_lost;
  wire tmr_fix;

  crs_front_end u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_adc_valid(s_adc_valid),
      .s_adc_channel(s_adc_channel),
      .s_adc_data(s_adc_data),
      .cfg_hp_shift(cfg_hp_shift),
      .cfg_ms_shift(cfg_ms_shift),
      .cfg_ms_min(cfg_ms_min),
      .cfg_gain(cfg_gain),
      .cfg_apply(cfg_apply),
      .shadow_hp_shift(shadow_hp_shift),
      .shadow_ms_shift(shadow_ms_shift),
      .shadow_ms_min(shadow_ms_min),
      .shadow_gain(shadow_gain),
      .shadow_write(shadow_write),
      .settings_lag(settings_lag),
      .cfg_watchdog(cfg_watchdog),
      .freeze_mask(freeze_mask),
      .settings_hold(settings_hold),
      .scrub_en(scrub_en),
      .scrub_tick(scrub_tick),
      .fe_valid(fe_valid),
      .fe_channel(fe_channel),
      .fe_sample(fe_sample),
      .fe_sample_alt(fe_sample_alt),
      .fe_take_main(fe_take_main),
      .fe_take_alt(fe_take_alt),
      .fe_take_alt_now(fe_take_alt_now),
      .fe_clip(fe_clip),
      .fe_ms(fe_ms),
      .fe_frame_start(fe_frame_start),
      .fe_end_mask(fe_end_mask),
      .fe_seq(fe_seq),
      .fe_ue_valid(fe_ue_valid),
      .fe_ue_channel(fe_ue_channel),
      .wd_fire(wd_fire),
      .fe_ready(fe_ready),
      .cnt_frame_error(cnt_frame_error),
      .cnt_watchdog(cnt_watchdog),
      .tmr_fix(tmr_fix),
      .err_valid(err_valid),
      .err_ue(err_ue),
      .err_mem(err_mem),
      .err_addr(err_addr),
      .err_ce_count(err_ce_count),
      .err_ue_count(err_ue_count),
      .err_lost(err_lost)
  );

  always #5 clk = ~clk;

  // reference model of the specification, word order
  typedef struct {
    bit          is_wd;
    int          channel;
    int sample;
    bit          clip;
    bit          frame_start;
    bit [15:0]   end_mask;
    bit          frame_error;
    int unsigned seq;
    bit          ue;
    int          ms_shift;
    longint      ms_min;
    bit          boundary;
  } event_t;

  event_t             expected       [       $];

  int                 x_prev         [CHANNELS];
  longint             acc            [CHANNELS];
  longint             ms_state       [CHANNELS];
  bit                 ms_live        [CHANNELS];
  bit                 restart_due    [CHANNELS];
  bit                 frame_open;
  bit                 frame_closed;
  int                 frame_hp_shift;
  int                 frame_ms_shift;
  longint             frame_ms_min;
  int                 frame_gain     [CHANNELS];
  int                 last_tag;
  int                 frame_words;
  bit          [15:0] present;
  int unsigned        seq_model;
  int                 gap_count;
  bit                 wd_armed;

  // Settings applied at an event boundary made at the trigger's hit stage. They hold from the
  // first frame that starts after the boundary word, or after a watchdog close marked as the
  // boundary, in stream order.
  bit                 plan_due;
  bit                 plan_at_watchdog;
  int                 plan_hp_shift;
  int                 plan_ms_shift;
  longint             plan_ms_min;
  bit          [191:0] plan_gain;
  longint             apply_cycle = -1;
  bit                 mark_boundary;
  // the shadow set holds the planned settings from the plan to the apply, else the active ones
  bit                 shadow_planned;

  always_comb begin
    shadow_hp_shift = shadow_planned ? 4'(plan_hp_shift) : cfg_hp_shift;
    shadow_ms_shift = shadow_planned ? 4'(plan_ms_shift) : cfg_ms_shift;
    shadow_ms_min   = shadow_planned ? 32'(plan_ms_min) : cfg_ms_min;
    shadow_gain     = shadow_planned ? plan_gain : cfg_gain;
  end

  typedef struct {
    longint     when;
    int         channel;
    longint     ms_before;
    int sample;
    int         ms_shift;
    longint     ms_min;
  } update_t;
  update_t     updates                   [$];

  longint      cycle = 0;
  longint      last_progress = 0;
  int          checks = 0;
  int          errors = 0;
  int          seed = 1;
  int          ce_expected = 0;
  int          ue_expected = 0;
  int          ce_seen = 0;
  int          ue_seen = 0;
  int          words_seen = 0;
  int          frame_errors_seen = 0;
  int          frame_starts_seen = 0;
  int unsigned last_seq_seen = 0;
  int          wd_seen = 0;
  int          wd_expected_count = 0;
  int          hits_at_default = 0;
  bit          count_default_hits = 1'b0;
  bit          settle_check = 1'b0;
  int          settle_channel_max = 0;

  function automatic longint sat(longint value, longint low, longint high);
    if (value > high) return high;
    if (value < low) return low;
    return value;
  endfunction

  typedef struct {
    bit valid;
    int tag;
    int data;
    int watchdog;
    bit dropped;
    bit boundary;
  } input_t;
  input_t line[$];

  task automatic model_reset();
    for (int c = 0; c < CHANNELS; c++) begin
      x_prev[c]      = 0;
      acc[c]         = 0;
      ms_state[c]    = 0;
      ms_live[c]     = 1'b0;
      restart_due[c] = 1'b0;
    end
    frame_open = 1'b0;
    frame_closed = 1'b0;
    last_tag   = 15;
    frame_words = 0;
    present    = '0;
    seq_model  = 0;
    gap_count  = 0;
    wd_armed   = 1'b1;
    plan_due   = 1'b0;
    plan_at_watchdog = 1'b0;
    apply_cycle = -1;
    expected.delete();
    updates.delete();
    line.delete();
    foreach (decide_stage[d]) decide_stage[d].valid = 1'b0;
    leaving.valid = 1'b0;
  endtask

  // one driven input cycle, modelled LINE_DELAY cycles after it was driven, with the settings then
  task automatic model_input(bit valid, int tag, int data, int watchdog, bit dropped, bit boundary);
    event_t item;
    bit new_frame;
    longint step;
    longint sum;
    longint y;
    longint z;
    int x;
    if (!valid) begin
      if (wd_armed) begin
        gap_count++;
        if (watchdog != 0 && gap_count >= watchdog) begin
          item = '{default: 0};
          item.is_wd = 1'b1;
          item.frame_error = frame_open && !frame_closed && present != 16'hFFFF;
          item.boundary = plan_at_watchdog;
          if (plan_at_watchdog) begin
            plan_due = 1'b1;
            plan_at_watchdog = 1'b0;
          end
          expected.push_back(item);
          wd_expected_count++;
          wd_armed = 1'b0;
          frame_closed = frame_open;
          last_tag = 15;
        end
      end
      return;
    end
    gap_count = 0;
    wd_armed = 1'b1;
    // a word whose tag was flipped in the input line is dropped there
    if (dropped) return;
    new_frame = (tag == 0) || (last_tag == 15) || (frame_words == CHANNELS);
    frame_words = new_frame ? 1 : frame_words + 1;
    if (!new_frame && tag <= last_tag) return;
    item = '{default: 0};
    item.channel = tag;
    if (new_frame) begin
      item.frame_start = 1'b1;
      item.end_mask    = (frame_open && !frame_closed) ? present : 16'hFFFF;
      item.frame_error = frame_open && !frame_closed && present != 16'hFFFF;
      seq_model        = frame_open ? seq_model + 1 : 0;
      present          = '0;
      frame_open       = 1'b1;
      frame_closed     = 1'b0;
      if (plan_due) begin
        frame_hp_shift = plan_hp_shift;
        frame_ms_shift = plan_ms_shift;
        frame_ms_min   = plan_ms_min;
        for (int c = 0; c < CHANNELS; c++) frame_gain[c] = int'(plan_gain[c*12+:12]);
      end else if (!settings_hold) begin
        frame_hp_shift = int'(cfg_hp_shift);
        frame_ms_shift = int'(cfg_ms_shift);
        frame_ms_min   = longint'(cfg_ms_min);
        for (int c = 0; c < CHANNELS; c++) frame_gain[c] = int'(cfg_gain[c*12+:12]);
      end
    end
    item.ms_shift = frame_ms_shift;
    item.ms_min = frame_ms_min;
    present[tag] = 1'b1;
    last_tag = tag;
    item.seq = seq_model;
    x = data;
    if (restart_due[tag]) begin
      x_prev[tag]      = x;
      acc[tag]         = 0;
      item.ue          = 1'b1;
      restart_due[tag] = 1'b0;
    end
    step = longint'(x - x_prev[tag]) * 256;
    sum = acc[tag] - (acc[tag] >>> frame_hp_shift) + step;
    acc[tag] = sat(sum, -(64'sd1 <<< 23), (64'sd1 <<< 23) - 1);
    x_prev[tag] = x;
    y = acc[tag] >>> 8;
    z = sat((y * frame_gain[tag] + 512) >>> 10, RAIL_LOW, RAIL_HIGH);
    if (x == RAIL_LOW || x == RAIL_HIGH) begin
      z = x;
      item.clip = 1'b1;
    end
    item.sample = int'(z);
    item.boundary = boundary;
    if (boundary) plan_due = 1'b1;
    expected.push_back(item);
  endtask

  function automatic longint ms_update(longint ms, int z, int ms_shift, longint ms_min);
    longint diff;
    longint next;
    diff = (longint'(z) * z * 16) - ms;
    next = ms + (diff >>> ms_shift);
    if (next < ms_min) next = ms_min;
    return next;
  endfunction

  // A word that leaves undecided carries both versions through the capture's five stages, which
  // take each stage's decision from the front end as the capture does. The sample that leaves the
  // last stage is the one the capture stores.
  localparam int DECIDE_STAGES = 5;

  typedef struct {
    bit     valid;
    longint when;
    int     channel;
    int     expected;
    int     main;
    int     alt;
  } undecided_t;
  undecided_t decide_stage[DECIDE_STAGES];
  undecided_t leaving;

  function automatic bit decide_busy();
    foreach (decide_stage[d]) if (decide_stage[d].valid) return 1'b1;
    return leaving.valid;
  endfunction

  task automatic check_sample(int channel, int expected);
    leaving.valid = 1'b1;
    leaving.when = cycle;
    leaving.channel = channel;
    leaving.expected = expected;
    leaving.main = $signed(fe_sample);
    leaving.alt = $signed(fe_sample_alt);
  endtask

  // after the inputs of the cycle are driven, because the last stage follows the apply itself
  task automatic decide_samples();
    undecided_t word;
    decide_stage[0] = leaving;
    leaving.valid = 1'b0;
    for (int d = 0; d < DECIDE_STAGES; d++) begin
      bit alt = fe_take_alt[d] || (d == DECIDE_STAGES - 1 && fe_take_alt_now);
      bit main = (d < DECIDE_STAGES - 1) ? fe_take_main[d[1:0]] : 1'b0;
      if (alt && main) begin
        $error("cycle %0d: both versions taken at stage %0d", cycle, d);
        errors++;
      end
      if (alt) decide_stage[d].main = decide_stage[d].alt;
      if (main) decide_stage[d].alt = decide_stage[d].main;
    end
    word = decide_stage[DECIDE_STAGES-1];
    for (int d = DECIDE_STAGES - 1; d > 0; d--) decide_stage[d] = decide_stage[d-1];
    decide_stage[0].valid = 1'b0;
    if (word.valid) begin
      checks++;
      if (word.main != word.expected) begin
        $error("cycle %0d: channel %0d sample expected %0d stored %0d", word.when, word.channel,
               word.expected, word.main);
        errors++;
      end
    end
  endtask

  // output side, once per cycle
  task automatic check_outputs();
    event_t  item;
    longint  ms_expect;
    update_t update;
    if (err_valid) begin
      if (err_mem != 6'd16 && err_mem != 6'd17) begin
        $error("error port: memory %0d, expected 16 or 17", err_mem);
        errors++;
      end
      if (err_ue) ue_seen++;
      else ce_seen++;
    end
    if (wd_fire || fe_valid) begin
      last_progress = cycle;
      if (expected.size() == 0) begin
        $error("cycle %0d: output (valid %0b wd %0b) with nothing expected", cycle, fe_valid,
               wd_fire);
        errors++;
        return;
      end
      item = expected.pop_front();
      checks++;
      // the boundary word is at the hit stage four cycles after it leaves, the apply comes in the
      // cycle after that, and the new settings show from the next
      if (item.boundary) apply_cycle = cycle + 6;
      if (wd_fire) begin
        wd_seen++;
        if (!item.is_wd) begin
          $error("cycle %0d: wd_fire, expected word of channel %0d", cycle, item.channel);
          errors++;
        end
        if (fe_valid) begin
          $error("cycle %0d: wd_fire together with a word", cycle);
          errors++;
        end
        if (!cnt_watchdog) begin
          $error("cycle %0d: cnt_watchdog not with wd_fire", cycle);
          errors++;
        end
        if (cnt_frame_error) frame_errors_seen++;
        if (item.is_wd && item.frame_error != cnt_frame_error) begin
          $error("cycle %0d: watchdog close, frame error expected %0b seen %0b", cycle,
                 item.frame_error, cnt_frame_error);
          errors++;
        end
        return;
      end
      words_seen++;
      if (cnt_frame_error) frame_errors_seen++;
      if (fe_frame_start) frame_starts_seen++;
      last_seq_seen = fe_seq;
      if (item.is_wd) begin
        $error("cycle %0d: word of channel %0d, expected wd_fire", cycle, fe_channel);
        errors++;
        return;
      end
      check_sample(item.channel, item.sample);
      if (item.channel != fe_channel || item.clip != fe_clip || item.frame_start != fe_frame_start || item.seq != fe_seq ||
              item.ue != fe_ue_valid || (item.frame_start && item.end_mask != fe_end_mask) ||
              item.frame_error != cnt_frame_error ||
              (fe_ue_valid && fe_ue_channel != fe_channel)) begin
        $error(
            "cycle %0d: expected ch %0d z %0d clip %0b start %0b mask %h ferr %0b seq %0d ue %0b, seen ch %0d z %0d clip %0b start %0b mask %h ferr %0b seq %0d ue %0b",
            cycle, item.channel, item.sample, item.clip, item.frame_start, item.end_mask,
            item.frame_error, item.seq, item.ue, fe_channel, $signed(fe_sample), fe_clip,
            fe_frame_start, fe_end_mask, cnt_frame_error, fe_seq, fe_ue_valid);
        errors++;
      end
      if (item.ue) ms_live[item.channel] = 1'b0;
      ms_expect = ms_live[item.channel] ? ms_state[item.channel] : item.ms_min;
      checks++;
      if (ms_expect != longint'(fe_ms)) begin
        $error("cycle %0d: channel %0d ms expected %0d seen %0d", cycle, fe_channel, ms_expect,
               fe_ms);
        errors++;
      end
      if (count_default_hits && ((longint'(item.sample) * item.sample) <<< 12) > 80 * 80 * ms_expect)
        hits_at_default++;
      if (settle_check) begin
        int magnitude = item.sample < 0 ? -item.sample : item.sample;
        if (magnitude > settle_channel_max) settle_channel_max = magnitude;
      end
      update.when = cycle + 4;
      update.channel = item.channel;
      update.ms_before = ms_expect;
      update.sample = item.sample;
      update.ms_shift = item.ms_shift;
      update.ms_min = item.ms_min;
      updates.push_back(update);
    end
  endtask

  task automatic apply_updates();
    update_t update;
    while (updates.size() > 0 && updates[0].when == cycle - 1) begin
      update = updates.pop_front();
      ms_state[update.channel] = freeze_mask[update.channel] ? update.ms_before :
          ms_update(update.ms_before, update.sample, update.ms_shift, update.ms_min);
      ms_live[update.channel] = 1'b1;
    end
  endtask

  // one clock: model the input taken at the last edge, check its outputs, drive the next input
  bit release_due = 1'b0;
  input_t driven;

  task automatic step_cycle(bit valid, int tag, int data);
    @(negedge clk);
    cycle++;
    if (cycle > CYCLE_LIMIT) $fatal(1, "cycle limit reached");
    if (cycle - last_progress > STALL_LIMIT && expected.size() > 0)
      $fatal(1, "no output for %0d cycles with %0d expected", STALL_LIMIT, expected.size());
    // the watchdog limit is the one the last edge saw
    if (line.size() > 0) line[line.size()-1].watchdog = int'(cfg_watchdog);
    if (rst_n) begin
      apply_updates();
      check_outputs();
      // the apply is decided in the cycle before the active set changes
      cfg_apply = (apply_cycle >= 0 && cycle == apply_cycle - 1);
      if (cycle == apply_cycle) begin
        cfg_hp_shift = 4'(plan_hp_shift);
        cfg_ms_shift = 4'(plan_ms_shift);
        cfg_ms_min   = 32'(plan_ms_min);
        cfg_gain     = plan_gain;
      end
      if (line.size() > LINE_DELAY) begin
        driven = line.pop_front();
        model_input(driven.valid, driven.tag, driven.data, driven.watchdog, driven.dropped,
                    driven.boundary);
      end
    end
    if (release_due) begin
      rst_n = 1'b1;
      release_due = 1'b0;
      model_reset();
      last_progress = cycle;
    end
    s_adc_valid   = valid;
    s_adc_channel = 4'(tag);
    s_adc_data    = 14'(data);
    if (rst_n || release_due)
      line.push_back('{valid, tag, data, int'(cfg_watchdog), 1'b0, valid && mark_boundary});
    if (valid) mark_boundary = 1'b0;
    scrub_tick = scrub_en && (cycle % 4 == 0);
    #1;
    if (rst_n) decide_samples();
  endtask

  task automatic idle(int cycles);
    repeat (cycles) step_cycle(1'b0, 0, 0);
  endtask

  // the next step_cycle releases reset and drives the first word after it
  task automatic do_reset(int low_cycles);
    @(negedge clk);
    cycle++;
    rst_n = 1'b0;
    s_adc_valid = 1'b0;
    line.delete();
    repeat (low_cycles) begin
      @(negedge clk);
      cycle++;
    end
    release_due = 1'b1;
  endtask

  function automatic bit line_busy();
    foreach (line[i]) if (line[i].valid) return 1'b1;
    return 1'b0;
  endfunction

  task automatic drain();
    int waited = 0;
    while (expected.size() > 0 || updates.size() > 0 || decide_busy() || line_busy()) begin
      step_cycle(1'b0, 0, 0);
      if (++waited > 200) begin
        $error("drain: %0d events never came out", expected.size());
        errors++;
        expected.delete();
        updates.delete();
      end
    end
  endtask

  // stimulus helpers
  task automatic frame(int data_of[CHANNELS]);
    for (int c = 0; c < CHANNELS; c++) step_cycle(1'b1, c, data_of[c]);
  endtask

  task automatic frames_const(int count, int value);
    int data_of[CHANNELS];
    for (int c = 0; c < CHANNELS; c++) data_of[c] = value;
    repeat (count) frame(data_of);
  endtask

  task automatic frames_noise(int count, int offset, int amplitude, bit dead15);
    int data_of[CHANNELS];
    repeat (count) begin
      for (int c = 0; c < CHANNELS; c++)
      data_of[c] = offset + $signed($urandom_range(2 * amplitude, 0)) - amplitude;
      if (dead15) data_of[15] = 0;
      frame(data_of);
    end
  endtask

  task automatic flip(bit ms_array, int channel, int bit_a, int bit_b);
    if (!ms_array) begin
      u_dut.u_filter_state.g_flop.u_ram.u_upset.flip_bit(channel, bit_a);
      if (bit_b >= 0) u_dut.u_filter_state.g_flop.u_ram.u_upset.flip_bit(channel, bit_b);
    end else begin
      u_dut.u_ms_state.g_flop.u_ram.u_upset.flip_bit(channel, bit_a);
      if (bit_b >= 0) u_dut.u_ms_state.g_flop.u_ram.u_upset.flip_bit(channel, bit_b);
    end
    if (bit_b >= 0) begin
      ue_expected++;
      restart_due[channel] = 1'b1;
    end else begin
      ce_expected++;
    end
  endtask

  task automatic send_tags(int tags[$], bit gaps);
    foreach (tags[i]) begin
      if (gaps && $urandom_range(3, 0) == 0) idle($urandom_range(20, 1));
      step_cycle(1'b1, tags[i], $signed($urandom_range(2000, 0)) - 1000);
    end
  endtask

  // A complete frame, then the tags under test, then a word tagged 0. The counts are the
  // specification's for each case, so they do not depend on the reference above.
  task automatic frame_case(string name, int tags[$], bit gaps, int starts, int frame_errors);
    int errors_before;
    int starts_before;
    int unsigned seq_before;
    frames_noise(1, 0, 1000, 1'b0);
    drain();
    errors_before = frame_errors_seen;
    starts_before = frame_starts_seen;
    seq_before = last_seq_seen;
    send_tags(tags, gaps);
    step_cycle(1'b1, 0, 0);
    drain();
    expect_true(
        frame_starts_seen - starts_before == starts + 1, $sformatf(
        "%s: %0d frame starts, expected %0d", name, frame_starts_seen - starts_before, starts + 1));
    expect_true(
        last_seq_seen - seq_before == starts + 1, $sformatf(
        "%s: time advanced %0d frames, expected %0d", name, last_seq_seen - seq_before, starts + 1
        ));
    expect_true(
        frame_errors_seen - errors_before == frame_errors, $sformatf(
        "%s: %0d frame errors, expected %0d", name, frame_errors_seen - errors_before, frame_errors
        ));
  endtask

  task automatic expect_true(bit condition, string what);
    checks++;
    if (!condition) begin
      $error("%s", what);
      errors++;
    end
  endtask

  // corrections counted by the TMR words
  int fixes = 0;

  always @(posedge clk) if (rst_n && tmr_fix) fixes <= fixes + 1;

  localparam int TMR_WORDS = 22;
  // copy widths with the parity bit: watchdog port, gap halves and armed bit, input line, frame,
  // stage 1 to 4 flags, output flags, sequence number halves, frame settings and gains,
  // mean-square valid, error queue, apply pick, open frame's pick, words in flight, capture's
  // decisions, state pairs
  localparam int TMR_WIDTH[TMR_WORDS] = '{
      26, 13, 14, 2, 32, 28, 5, 5, 6, 6, 6, 18, 18, 41, 193, 5, 3, 7, 7, 46, 10, 97
  };

`define FLIP_COPY(word) \
    case (copy) \
      0: u_dut.word.g_copy[0].u_copy.word_reg[index] = ~u_dut.word.g_copy[0].u_copy.word_reg[index]; \
      1: u_dut.word.g_copy[1].u_copy.word_reg[index] = ~u_dut.word.g_copy[1].u_copy.word_reg[index]; \
      default: u_dut.word.g_copy[2].u_copy.word_reg[index] = ~u_dut.word.g_copy[2].u_copy.word_reg[index]; \
    endcase

  task automatic flip_copy(int word, int copy, int index);
    case (word)
      0: `FLIP_COPY(u_watch_port)
      1: `FLIP_COPY(u_watch_gap_low)
      2: `FLIP_COPY(u_watch_gap_high)
      3: `FLIP_COPY(u_watch_armed)
      4: `FLIP_COPY(u_line)
      5: `FLIP_COPY(u_frame)
      6: `FLIP_COPY(u_r1_flags)
      7: `FLIP_COPY(u_r2_flags)
      8: `FLIP_COPY(u_r3_flags)
      9: `FLIP_COPY(u_r4_flags)
      10: `FLIP_COPY(u_out_flags)
      11: `FLIP_COPY(u_seq_low)
      12: `FLIP_COPY(u_seq_high)
      13: `FLIP_COPY(u_frame_settings)
      14: `FLIP_COPY(u_frame_gain)
      15: `FLIP_COPY(u_ms_valid)
      16: `FLIP_COPY(u_errq.u_queue_valid)
      17: `FLIP_COPY(u_pick)
      18: `FLIP_COPY(u_frame_pick)
      19: `FLIP_COPY(u_flight)
      20: `FLIP_COPY(u_take)
      default: `FLIP_COPY(u_pair)
    endcase
  endtask

  // One flip, two flips in one copy or one flip in each of two copies of one TMR word, in a
  // stream with gaps, watchdog closes, tag errors and memory errors. The reference above checks
  // every output word, and each case must count exactly one correction.
  task automatic upset_rounds(int rounds);
    for (int r = 0; r < rounds; r++) begin
      int word;
      int width;
      int copy;
      int other;
      int first;
      int second;
      int fixes_before;
      int at;
      word = r % TMR_WORDS;
      width = TMR_WIDTH[word];
      copy = $urandom_range(2, 0);
      other = (copy + 1 + $urandom_range(1, 0)) % 3;
      first = $urandom_range(width - 1, 0);
      second = (first + 1 + $urandom_range(width - 2, 0)) % width;
      at = $urandom_range(CHANNELS - 1, 0);
      fixes_before = fixes;
      for (int c = 0; c < CHANNELS; c++) begin
        if (c == at) begin
          @(posedge clk);
          #1;
          flip_copy(word, copy, first);
          case ((r / TMR_WORDS) % 3)
            1: flip_copy(word, copy, second);
            2: flip_copy(word, other, $urandom_range(width - 1, 0));
            default: ;
          endcase
        end
        if ($urandom_range(19, 0) == 0) idle($urandom_range(45, 1));
        step_cycle(1'b1, ($urandom_range(49, 0) == 0) ? $urandom_range(15, 0) : c,
                   $signed($urandom_range(4000, 0)) - 2000);
      end
      frames_noise(2, 0, 1000, 1'b0);
      drain();
      idle(5);
      expect_true(fixes == fixes_before + 1, $sformatf(
                  "upset round %0d, word %0d, case %0d: %0d corrections, expected one", r, word,
                  (r / TMR_WORDS) % 3, fixes - fixes_before));
    end
  endtask

  // One flipped bit of an input line entry, in its tag, sample or check bits, is corrected. Two
  // flipped bits of one entry drop its word, which is then missing from its frame.
  localparam int LINE_WORD_W = 18;
  localparam int LINE_CHECK_W = 6;

  task automatic flip_line_bit(int entry, int index);
    if (index < LINE_WORD_W)
      u_dut.line_word_reg[entry*LINE_WORD_W+index] = ~u_dut.line_word_reg[entry*LINE_WORD_W+index];
    else
      u_dut.line_check_reg[entry*LINE_CHECK_W+index-LINE_WORD_W] =
          ~u_dut.line_check_reg[entry*LINE_CHECK_W+index-LINE_WORD_W];
  endtask

  task automatic line_flip_rounds(int rounds);
    int entry;
    int first;
    int second;
    int fixes_before;
    for (int r = 0; r < rounds; r++) begin
      frames_noise(2, 0, 1000, 1'b0);
      for (int c = 0; c < 8; c++) step_cycle(1'b1, c, $signed($urandom_range(2000, 0)) - 1000);
      // after the edge, entry 0 holds the word driven last
      entry = $urandom_range(LINE_DELAY - 3, 0);
      first = $urandom_range(LINE_WORD_W + LINE_CHECK_W - 1, 0);
      second = (first + 1 + $urandom_range(LINE_WORD_W + LINE_CHECK_W - 2, 0)) %
          (LINE_WORD_W + LINE_CHECK_W);
      fixes_before = fixes;
      @(posedge clk);
      #1;
      flip_line_bit(entry, first);
      if (r % 2 == 1) begin
        flip_line_bit(entry, second);
        line[line.size()-1-entry].dropped = 1'b1;
      end
      for (int c = 8; c < CHANNELS; c++) step_cycle(1'b1, c, $signed($urandom_range(2000, 0)) - 1000);
      frames_noise(2, 0, 1000, 1'b0);
      drain();
      expect_true(fixes == fixes_before, $sformatf(
                  "line round %0d: %0d TMR corrections for a line flip", r, fixes - fixes_before));
    end
  endtask

  // One flipped bit in a register of one lane is outvoted where the lanes meet. The reference
  // checks every later word, so a flip that reached the state arrays would show there.
  localparam int LANE_REGS = 13;

`define FLIP_LANE(lane, path) \
    begin \
      index = $urandom_range($bits(u_dut.g_lane[lane].u_lane.path.word_reg) - 1, 0); \
      u_dut.g_lane[lane].u_lane.path.word_reg[index] = \
          ~u_dut.g_lane[lane].u_lane.path.word_reg[index]; \
    end

`define FLIP_LANE_REG(lane) \
    case (register) \
      0: `FLIP_LANE(lane, u_s1) \
      1: `FLIP_LANE(lane, u_s2) \
      2: `FLIP_LANE(lane, u_snoop) \
      3: `FLIP_LANE(lane, u_s3) \
      4: `FLIP_LANE(lane, u_s4) \
      5: `FLIP_LANE(lane, u_out) \
      6: `FLIP_LANE(lane, u_mean_square.u_m1) \
      7: `FLIP_LANE(lane, u_mean_square.u_m2) \
      8: `FLIP_LANE(lane, u_mean_square.u_m3) \
      9: `FLIP_LANE(lane, u_mean_square.u_m4) \
      10: `FLIP_LANE(lane, u_marks) \
      11: `FLIP_LANE(lane, u_snoop_alt) \
      default: `FLIP_LANE(lane, u_take) \
    endcase

  task automatic flip_lane(int lane, int register);
    int index;
    case (lane)
      0: `FLIP_LANE_REG(0)
      1: `FLIP_LANE_REG(1)
      default: `FLIP_LANE_REG(2)
    endcase
  endtask

  task automatic lane_flip_rounds(int rounds);
    int at;
    int errors_before;
    for (int r = 0; r < rounds; r++) begin
      at = $urandom_range(CHANNELS - 1, 0);
      errors_before = errors;
      for (int c = 0; c < CHANNELS; c++) begin
        if (c == at) begin
          @(posedge clk);
          #1;
          flip_lane($urandom_range(2, 0), r % LANE_REGS);
        end
        if ($urandom_range(19, 0) == 0) idle($urandom_range(45, 1));
        step_cycle(1'b1, ($urandom_range(49, 0) == 0) ? $urandom_range(15, 0) : c,
                   $signed($urandom_range(4000, 0)) - 2000);
      end
      frames_noise(4, 0, 1000, 1'b0);
      drain();
      expect_true(errors == errors_before, $sformatf(
                  "lane round %0d, register %0d: %0d output mismatches", r, r % LANE_REGS,
                  errors - errors_before));
    end
  endtask

  task automatic plan_settings(bit gain_only = 1'b0);
    plan_hp_shift = gain_only ? int'(cfg_hp_shift) : $urandom_range(12, 6);
    plan_ms_shift = gain_only ? int'(cfg_ms_shift) : $urandom_range(14, 6);
    plan_ms_min   = gain_only ? longint'(cfg_ms_min) : $urandom_range(600, 100);
    for (int c = 0; c < CHANNELS; c++) plan_gain[c*12+:12] = 12'($urandom_range(1600, 600));
  endtask

  // New settings applied at a boundary made at the hit stage by a qualifying word of each
  // channel, and by a watchdog close. Every frame that starts after the boundary must be
  // conditioned with them (interface specification, Events).
  task automatic boundary_rounds();
    int errors_before;
    int failed = 0;
    for (int position = 0; position <= CHANNELS; position++) begin
      // each position from reset, so that no state of an earlier round carries over
      do_reset(3);
      frames_noise(20, 0, 1500, 1'b0);
      drain();
      errors_before = errors;
      plan_settings();
      shadow_planned = 1'b1;
      if (position < CHANNELS) begin
        frames_noise(3, 0, 1500, 1'b0);
        for (int c = 0; c < CHANNELS; c++) begin
          mark_boundary = (c == position);
          step_cycle(1'b1, c, $signed($urandom_range(3000, 0)) - 1500);
        end
        frames_noise(3, 0, 1500, 1'b0);
      end else begin
        cfg_watchdog = 24'd30;
        frames_noise(2, 0, 1500, 1'b0);
        for (int c = 0; c < 9; c++) step_cycle(1'b1, c, $signed($urandom_range(3000, 0)) - 1500);
        plan_at_watchdog = 1'b1;
        idle(31);
        frames_noise(3, 0, 1500, 1'b0);
      end
      drain();
      cfg_watchdog = 24'h4000;
      plan_due = 1'b0;
      shadow_planned = 1'b0;
      expect_true(errors == errors_before, $sformatf(
                  "boundary at %s: %0d output mismatches after the apply",
                  position < CHANNELS ? $sformatf("channel %0d", position) : "a watchdog close",
                  errors - errors_before));
      if (errors != errors_before) failed++;
    end
    $display("boundary rounds: %0d of %0d positions conditioned a frame with the old settings",
             failed, CHANNELS + 1);
  endtask

  // The same with frames of one to sixteen words, cut short by the next word of channel 0, and a
  // boundary at each word of two frames. With gain_only the plan changes GAIN alone.
  task automatic short_frame_rounds(bit gain_only);
    int errors_before;
    int failed = 0;
    int rounds = 0;
    for (int length = 1; length <= CHANNELS; length++) begin
      for (int position = 0; position < 2 * length; position++) begin
        do_reset(3);
        frames_noise(20, 0, 1500, 1'b0);
        drain();
        errors_before = errors;
        plan_settings(gain_only);
        shadow_planned = 1'b1;
        for (int f = 0; f < 2 + 2 + 12; f++) begin
          for (int c = 0; c < length; c++) begin
            mark_boundary = (f >= 2 && (f - 2) * length + c == position);
            step_cycle(1'b1, c, $signed($urandom_range(3000, 0)) - 1500);
          end
        end
        frames_noise(3, 0, 1500, 1'b0);
        drain();
        plan_due = 1'b0;
        shadow_planned = 1'b0;
        rounds++;
        expect_true(errors == errors_before, $sformatf(
                    "%s boundary in frames of %0d words at word %0d: %0d output mismatches",
                    gain_only ? "gain" : "settings", length, position, errors - errors_before));
        if (errors != errors_before) failed++;
      end
    end
    $display("short frame rounds (%s): %0d of %0d boundaries conditioned a frame with the wrong settings",
             gain_only ? "gain" : "all settings", failed, rounds);
  endtask

  initial begin
    int data_of[CHANNELS];
    int tag;
    int code_w;
    int bit_a;
    int bit_b;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    model_reset();

    if ($test$plusargs("boundary_settings")) begin
      short_frame_rounds(1'b0);
      if (errors == 0 && checks > 0) $display("RESULT tb_front_end PASS checks=%0d", checks);
      else $display("RESULT tb_front_end FAIL errors=%0d", errors);
      $finish;
    end

    if ($test$plusargs("boundary")) begin
      boundary_rounds();
      short_frame_rounds(1'b1);
      if (errors == 0 && checks > 0) $display("RESULT tb_front_end PASS checks=%0d", checks);
      else $display("RESULT tb_front_end FAIL errors=%0d", errors);
      $finish;
    end

    // word in the first cycle after reset
    do_reset(4);
    frames_noise(3, 0, 3000, 1'b0);
    frames_noise(20, 0, 3000, 1'b0);
    drain();
    expect_true(fe_ready, "fe_ready low after the init sweep");

    // full-scale steps
    for (int k = 0; k < 12; k++) frames_const(6, (k % 2) ? RAIL_HIGH - 1 : RAIL_LOW + 1);
    frames_const(10, 0);
    drain();

    // both rails with a dc offset, and gain above one saturating
    cfg_gain = '0;
    for (int c = 0; c < CHANNELS; c++) cfg_gain[c*12+:12] = 12'(c < 8 ? 1024 + 300 * c : 4095);
    repeat (8) begin
      for (int c = 0; c < CHANNELS; c++)
      data_of[c] = (c % 3 == 0) ? RAIL_HIGH : (c % 3 == 1) ? RAIL_LOW : 2000 + 300 * c;
      frame(data_of);
      for (int c = 0; c < CHANNELS; c++)
      data_of[c] = 2000 + $signed($urandom_range(4000, 0)) - 2000;
      frame(data_of);
      for (int c = 0; c < CHANNELS; c++) data_of[c] = (c % 2) ? RAIL_LOW : RAIL_HIGH;
      frame(data_of);
    end
    frames_noise(20, 3000, 5000, 1'b0);
    drain();
    cfg_gain = {16{12'd1024}};

    // dc removal settling, the output must fall back near zero
    cfg_hp_shift = 4'd6;
    frames_const(40, 0);
    frames_const(1500, 5000);
    settle_check = 1'b1;
    settle_channel_max = 0;
    frames_const(50, 5000);
    drain();
    settle_check = 1'b0;
    cfg_hp_shift = 4'd10;
    expect_true(settle_channel_max <= 1, $sformatf("dc not removed, residue %0d", settle_channel_max
                ));

    // noise floor right after reset, a dead channel and 3-LSB noise, no hit at the defaults
    do_reset(3);
    count_default_hits = 1'b1;
    hits_at_default = 0;
    frames_noise(600, 0, 3, 1'b1);
    drain();
    count_default_hits = 1'b0;
    expect_true(hits_at_default == 0, $sformatf(
                "%0d hits at the default thresholds", hits_at_default));

    // freeze mask toggling under noise
    for (int k = 0; k < 30; k++) begin
      freeze_mask = 16'($urandom());
      frames_noise(3, 0, 200 + 50 * k, 1'b0);
    end
    freeze_mask = '0;
    drain();

    // settings held at frame starts, as the trigger holds them after an apply
    for (int k = 0; k < 60; k++) begin
      settings_hold = 1'($urandom_range(1, 0));
      cfg_hp_shift = 4'($urandom_range(12, 6));
      cfg_ms_min = 32'($urandom_range(400, 200));
      for (int c = 0; c < CHANNELS; c++) cfg_gain[c*12+:12] = 12'($urandom_range(1400, 700));
      frames_noise(2, 0, 300, 1'b0);
    end
    settings_hold = 1'b0;
    cfg_hp_shift = 4'd10;
    cfg_ms_min = 32'h100;
    cfg_gain = {16{12'd1024}};
    drain();

    // corrupted tags and lost words at full rate
    for (int k = 0; k < 3000; k++) begin
      for (int c = 0; c < CHANNELS; c++) begin
        tag = c;
        if ($urandom_range(99, 0) < 3) tag = $urandom_range(15, 0);
        if ($urandom_range(99, 0) < 3) continue;
        step_cycle(1'b1, tag, $signed($urandom_range(16383, 0)) - 8192);
      end
    end
    drain();

    // frame length, at full rate and with gaps between the words
    for (int pass = 0; pass < 2; pass++) begin
      bit gaps = (pass == 1);
      int tags[$];
      // channel 15 and then channel 0 lost: two frames, each with a frame error
      tags = {};
      for (int c = 0; c < 15; c++) tags.push_back(c);
      for (int c = 1; c < 16; c++) tags.push_back(c);
      frame_case("lost 15 then 0", tags, gaps, 2, 2);
      // a repeated word: channel 15 becomes the seventeenth word and opens a frame
      tags = {};
      for (int c = 0; c < 16; c++) begin
        tags.push_back(c);
        if (c == 5) tags.push_back(c);
      end
      frame_case("repeated word", tags, gaps, 2, 2);
      // a stuck tag: a frame every sixteen words
      tags = {};
      repeat (48) tags.push_back(7);
      frame_case("stuck tag", tags, gaps, 3, 3);
      // sixteen words all kept, the next frame starts at its channel-0 word as usual
      tags = {};
      for (int c = 0; c < 16; c++) tags.push_back(c);
      frame_case("whole frame", tags, gaps, 1, 0);
    end

    // gaps of random length inside frames
    for (int k = 0; k < 1500; k++) begin
      for (int c = 0; c < CHANNELS; c++) begin
        if ($urandom_range(9, 0) == 0) idle($urandom_range(40, 1));
        step_cycle(1'b1, c, $signed($urandom_range(2000, 0)) - 1000);
      end
    end
    drain();

    // settings changed at random cycles of a full-rate stream, each frame uses its own
    for (int k = 0; k < 2500; k++) begin
      for (int c = 0; c < CHANNELS; c++) begin
        if ($urandom_range(29, 0) == 0) begin
          case ($urandom_range(
              3, 0
          ))
            0: cfg_hp_shift = 4'($urandom_range(15, 2));
            1: cfg_ms_shift = 4'($urandom_range(15, 4));
            2: cfg_ms_min = 32'($urandom_range(32'h8000, 0));
            default:
            for (int g = 0; g < CHANNELS; g++)
            if ($urandom_range(1, 0) == 1) cfg_gain[g*12+:12] = 12'($urandom_range(4095, 0));
          endcase
        end
        tag = c;
        if ($urandom_range(199, 0) == 0) tag = $urandom_range(15, 0);
        step_cycle(1'b1, tag, 1500 * (c % 5) + $signed($urandom_range(3000, 0)) - 1500);
      end
    end
    drain();
    cfg_hp_shift = 4'd10;
    cfg_ms_shift = 4'd12;
    cfg_ms_min = 32'h100;
    cfg_gain = {16{12'd1024}};

    // watchdog in mid-frame, the next word opens a new frame whatever its tag
    cfg_watchdog = 24'd40;
    for (int k = 0; k < 40; k++) begin
      for (int c = 0; c < CHANNELS; c++) begin
        step_cycle(1'b1, c, $signed($urandom_range(2000, 0)) - 1000);
        if (c == k % CHANNELS) idle(38 + $urandom_range(4, 0));
      end
    end
    drain();
    cfg_watchdog = 24'h4000;

    // watchdog at its edges, and re-arming
    cfg_watchdog = 24'd30;
    for (int gap = 26; gap <= 34; gap++) begin
      frames_noise(1, 0, 100, 1'b0);
      idle(gap);
    end
    frames_noise(1, 0, 100, 1'b0);
    idle(200);
    frames_noise(2, 0, 100, 1'b0);
    idle(29);
    step_cycle(1'b1, 0, 5);
    idle(31);
    cfg_watchdog = 24'd0;
    frames_noise(1, 0, 100, 1'b0);
    idle(100);
    cfg_watchdog = 24'd1;
    frames_noise(1, 0, 100, 1'b0);
    idle(3);
    frames_noise(1, 0, 100, 1'b0);
    drain();
    cfg_watchdog = 24'h4000;

    // single and double flips in both state arrays
    for (int k = 0; k < 24; k++) begin
      frames_noise(4, 0, 500, 1'b0);
      drain();
      idle(30);
      code_w = (k % 2) ? MS_CODE_W : FILTER_CODE_W;
      bit_a  = $urandom_range(code_w - 1, 0);
      bit_b  = (bit_a + 1 + $urandom_range(code_w - 2, 0)) % code_w;
      flip(k % 2, $urandom_range(15, 0), bit_a, (k % 4 < 2) ? -1 : bit_b);
      frames_noise(3, 0, 500, 1'b0);
    end
    drain();
    idle(20);
    expect_true(ce_seen == ce_expected && ue_seen == ue_expected, $sformatf(
                "error reports: ce %0d/%0d ue %0d/%0d", ce_seen, ce_expected, ue_seen, ue_expected
                ));

    // scrubber finds a single flip during a gap and writes it back
    scrub_en = 1'b1;
    flip(1'b0, 5, 7, -1);
    idle(400);
    frames_noise(3, 0, 500, 1'b0);
    drain();
    idle(20);
    scrub_en = 1'b0;
    expect_true(ce_seen == ce_expected && ue_seen == ue_expected, $sformatf(
                "scrub: ce %0d/%0d ue %0d/%0d", ce_seen, ce_expected, ue_seen, ue_expected));

    // upsets of the TMR words, the input line and the lanes
    upset_rounds(TMR_WORDS * 12);
    line_flip_rounds(40);
    lane_flip_rounds(LANE_REGS * 12);

    // reset in mid-stream, then a word in the first cycle after it
    frames_noise(2, 0, 1000, 1'b0);
    for (int c = 0; c < 7; c++) step_cycle(1'b1, c, 1000 + c);
    do_reset(2);
    for (int c = 7; c < CHANNELS; c++) step_cycle(1'b1, c, -500 - c);
    frames_noise(30, 0, 1000, 1'b0);
    drain();

    idle(10);
    expect_true(wd_seen == wd_expected_count, $sformatf(
                "watchdog: seen %0d expected %0d", wd_seen, wd_expected_count));
    expect_true(words_seen > 100000, $sformatf("only %0d words compared", words_seen));

    $display("words %0d, watchdog %0d, ce %0d, ue %0d, frame errors %0d", words_seen, wd_seen,
             ce_seen, ue_seen, frame_errors_seen);
    if (errors == 0 && checks > 0) $display("RESULT tb_front_end PASS checks=%0d", checks);
    else $display("RESULT tb_front_end FAIL errors=%0d", errors);
    $finish;
  end

endmodule
