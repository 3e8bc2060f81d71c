`timescale 1ns / 1ps
`include "crs_defs.vh"

module tb_dwt53;

  import "DPI-C" function void ref53_begin(
    input int buffer,
    input int w
  );
  import "DPI-C" function void ref53_sample(
    input int buffer,
    input int channel,
    input int frame,
    input int value
  );
  import "DPI-C" function int ref53_run(input int buffer);
  import "DPI-C" function int ref53_range_errors();
  import "DPI-C" function int ref53_get(
    input  int buffer,
    input  int index,
    output int channel,
    output int band
  );
  import "DPI-C" function void ref53_seen(
    input int buffer,
    input int channel,
    input int band,
    input int value
  );
  import "DPI-C" function int ref53_inverse_errors(input int buffer);
  import "DPI-C" function void rice_ref_begin(input int buffer);
  import "DPI-C" function void rice_ref_code(
    input int buffer,
    input int channel,
    input int band,
    input int value
  );
  import "DPI-C" function int rice_ref_end(input int buffer);
  import "DPI-C" function longint rice_ref_word(
    input int buffer,
    input int index
  );
  import "DPI-C" function void rice_seen_word(
    input int buffer,
    input longint word
  );
  import "DPI-C" function int rice_decode_errors(input int buffer);
  import "DPI-C" function int rice_decoded(
    input int buffer,
    input int index
  );
  import "DPI-C" function void ref53_payload_value(
    input int buffer,
    input int index,
    input int value
  );
  import "DPI-C" function int ref53_payload_inverse_errors(input int buffer);

  localparam int CHANNELS = 16;
  localparam int WATCHDOG_CYCLES = 20000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // readout stream driven by the testbench
  logic rd_valid = 1'b0;
  logic [3:0] rd_channel = '0;
  logic [13:0] rd_sample = '0;
  logic [10:0] rd_frame = '0;
  logic rd_first = 1'b0;
  logic rd_last = 1'b0;
  logic rd_slot = 1'b0;
  logic rd_ue = 1'b0;
  logic [2*`CRS_SLOT_W-1:0] slot_info = '0;
  logic pay_hwm = 1'b0;

  // event clear as the record writer gives it, one register after the aborts, and the readout
  // stream cut from the cycle after the clear as the cleared readout would be
  logic event_clear = 1'b0;
  logic clear_test = 1'b0;
  logic readout_cut = 1'b0;
  // from a control upset until its clear the outputs may carry anything
  bit ctl_spoiled = 1'b0;
  int ctl_mode = 0;
  int clears = 0;
  int events_after_clear = 0;
  logic sched_abort;
  logic dwt_abort;
  logic rice_abort;
  logic dwt_fix;

  logic slot_valid;
  logic [3:0] slot_channel;
  logic [2:0] slot_level;
  logic [13:0] slot_sample;
  logic slot_has_sample;
  logic slot_first;
  logic slot_last;
  logic [11:0] slot_w;
  logic slot_ue;
  logic sched_idle;
  logic sched_fix;

  logic init_busy;
  logic coef_valid;
  logic [3:0] coef_channel;
  logic [2:0] coef_band;
  logic [15:0] coef_data;
  logic coef_first;
  logic coef_last;
  logic coef_ue;
  logic err_valid;
  logic err_ue;
  logic [5:0] err_mem;
  logic [15:0] err_addr;
  logic [2:0] err_ce_count;
  logic [2:0] err_ue_count;
  logic err_lost;

  crs_dwt_sched u_sched (
      .clk(clk),
      .rst_n(rst_n),
      .rd_valid(rd_valid && !readout_cut),
      .rd_channel(rd_channel),
      .rd_sample(rd_sample),
      .rd_frame(rd_frame),
      .rd_first(rd_first),
      .rd_last(rd_last),
      .rd_slot(rd_slot),
      .rd_ue(rd_ue),
      .slot_info(slot_info),
      .pay_hwm(pay_hwm),
      .event_clear(event_clear),
      .slot_valid(slot_valid),
      .slot_channel(slot_channel),
      .slot_level(slot_level),
      .slot_sample(slot_sample),
      .slot_has_sample(slot_has_sample),
      .slot_first(slot_first),
      .slot_last(slot_last),
      .slot_w(slot_w),
      .slot_ue(slot_ue),
      .sched_idle(sched_idle),
      .ctl_abort(sched_abort),
      .tmr_fix(sched_fix)
  );

  crs_dwt53 u_dwt53 (
      .clk(clk),
      .rst_n(rst_n),
      .slot_valid(slot_valid),
      .slot_channel(slot_channel),
      .slot_level(slot_level),
      .slot_sample(slot_sample),
      .slot_has_sample(slot_has_sample),
      .slot_first(slot_first),
      .slot_last(slot_last),
      .slot_w(slot_w),
      .slot_ue(slot_ue),
      .scrub_en(1'b1),
      .scrub_tick(1'b1),
      .event_clear(event_clear),
      .sched_abort(sched_abort),
      .init_busy(init_busy),
      .coef_valid(coef_valid),
      .coef_channel(coef_channel),
      .coef_band(coef_band),
      .coef_data(coef_data),
      .coef_first(coef_first),
      .coef_last(coef_last),
      .coef_ue(coef_ue),
      .err_valid(err_valid),
      .err_ue(err_ue),
      .err_mem(err_mem),
      .err_addr(err_addr),
      .err_ce_count(err_ce_count),
      .err_ue_count(err_ue_count),
      .err_lost(err_lost),
      .ctl_abort(dwt_abort),
      .tmr_fix(dwt_fix)
  );

  // the coder on the engine's output, so the payload of a window is checked end to end
  logic rice_init_busy;
  logic pay_valid;
  logic [63:0] pay_data;
  logic pay_last;
  logic pay_ue;
  logic rice_idle;
  logic rice_err_valid;
  logic rice_err_ue;
  logic [5:0] rice_err_mem;
  logic [15:0] rice_err_addr;
  logic [2:0] rice_err_ce_count;
  logic [2:0] rice_err_ue_count;
  logic rice_err_lost;
  logic rice_fix;

  crs_rice u_rice (
      .clk(clk),
      .rst_n(rst_n),
      .coef_valid(coef_valid),
      .coef_channel(coef_channel),
      .coef_band(coef_band),
      .coef_data(coef_data),
      .coef_first(coef_first),
      .coef_last(coef_last),
      .coef_ue(coef_ue),
      .slot_first(slot_first),
      .slot_last(slot_last),
      .scrub_en(1'b1),
      .scrub_tick(1'b1),
      .event_clear(event_clear),
      .init_busy(rice_init_busy),
      .pay_valid(pay_valid),
      .pay_data(pay_data),
      .pay_last(pay_last),
      .pay_ue(pay_ue),
      .rice_idle(rice_idle),
      .err_valid(rice_err_valid),
      .err_ue(rice_err_ue),
      .err_mem(rice_err_mem),
      .err_addr(rice_err_addr),
      .err_ce_count(rice_err_ce_count),
      .err_ue_count(rice_err_ue_count),
      .err_lost(rice_err_lost),
      .ctl_abort(rice_abort),
      .tmr_fix(rice_fix)
  );

  // full-rate events finish within the schedule's own length plus the pipeline
  localparam longint PIPELINE_CYCLES = 40;
  longint cycle = 0;
  longint start_cycle[2];
  bit dense[2];
  int dense_events = 0;
  longint dense_excess = 0;
  always @(posedge clk) cycle <= cycle + 1;

  int seed = 1;
  int payload_done = 0;
  int payload_words[2];
  int pay_buffer = 0;
  int pay_index = 0;
  int pay_mismatches = 0;
  longint payload_bits = 0;
  longint window_bits = 0;
  int errors = 0;
  int checks = 0;
  int events_started = 0;
  int events_done = 0;
  int expected_count[2];
  int expected_w[2];
  bit expected_ue[2];
  // outputs bit-exact with the reference, coefficients and payload, so no upset of the event may
  // change them
  bit exact_coef[2] = '{1'b1, 1'b1};
  bit exact[2] = '{1'b1, 1'b1};
  string event_name[2];
  int check_buffer = 0;
  int check_index = 0;
  int idle_cycles = 0;
  int slot_count = 0;
  int hwm_burst = 0;
  int hwm_percent = 0;

  // upsets: 0 none, 1 single-bit flips, 2 double-bit flips, 3 random register upsets of one or
  // two bits, 4 one register upset per event in the middle of its window
  int upset_mode = 0;
  int upsets = 0;
  int ce_reports = 0;
  int ue_reports = 0;
  int event_mismatches = 0;
  int flagged_events = 0;
  int register_flips = 0;
  int ue_events = 0;
  bit event_ue_seen = 1'b0;
  bit running = 1'b0;

  // window under test, one event at a time
  int window[CHANNELS][2048];

  function automatic int rand_range(int low, int high);
    return low + int'($urandom % (high - low + 1));
  endfunction

  function automatic bit chance(int percent);
    return rand_range(0, 99) < percent;
  endfunction

  function automatic int clamp14(int value);
    if (value > 8191) return 8191;
    if (value < -8192) return -8192;
    return value;
  endfunction

  // stimulus patterns
  localparam int PAT_RANDOM = 0;
  localparam int PAT_IMPULSE = 1;
  localparam int PAT_ALTERNATE = 2;
  localparam int PAT_SMALL = 3;
  localparam int PAT_RAILS = 4;
  localparam int PAT_WALK = 5;
  localparam int PATTERNS = 6;

  function automatic string pattern_name(int pattern);
    case (pattern)
      PAT_RANDOM: return "random";
      PAT_IMPULSE: return "impulse";
      PAT_ALTERNATE: return "alternate";
      PAT_SMALL: return "small";
      PAT_RAILS: return "rails";
      default: return "walk";
    endcase
  endfunction

  task automatic fill_window(int w, int pattern);
    int positions[16];
    int value;
    positions = '{
        0,
        w - 1,
        1,
        w - 2,
        2,
        31,
        32,
        63,
        64,
        w / 2 - 1,
        w / 2,
        w - 32,
        w - 33,
        15,
        16,
        3
    };
    for (int c = 0; c < CHANNELS; c++) begin
      value = 0;
      for (int k = 0; k < w; k++) begin
        case (pattern)
          PAT_RANDOM: window[c][k] = rand_range(-8192, 8191);
          PAT_IMPULSE:
          window[c][k] = (k == positions[c]) ? ((c % 2 != 0) ? -8192 : 8191) :
              ((k == w - 1 - positions[c]) ? 8191 : 0);
          PAT_ALTERNATE: window[c][k] = ((k + c) % 2 != 0) ? -8192 : 8191;
          PAT_SMALL: window[c][k] = rand_range(-4, 4) + ((k >= w / 3) ? 100 : 0);
          PAT_RAILS: window[c][k] = ((k / (c + 1)) % 2 != 0) ? -8192 : 8191;
          default: begin
            value = clamp14(value + rand_range(-700, 700));
            window[c][k] = value;
          end
        endcase
      end
    end
  endtask

  // one event through the readout port, sample-major, with random gaps
  // reset in mid-traffic: the events in flight are abandoned and the bookkeeping restarts
  int reset_sample = -1;
  int reset_drain = -1;
  int resets = 0;
  bit reset_past = 1'b0;

  task automatic block_reset();
    rd_valid <= 1'b0;
    rd_first <= 1'b0;
    rd_last <= 1'b0;
    rd_ue <= 1'b0;
    rst_n <= 1'b0;
    repeat (rand_range(1, 6)) @(posedge clk);
    events_started = 0;
    events_done = 0;
    payload_done = 0;
    check_buffer = 0;
    check_index = 0;
    pay_buffer = 0;
    pay_index = 0;
    event_mismatches = 0;
    pay_mismatches = 0;
    event_ue_seen = 1'b0;
    resets++;
    rst_n <= 1'b1;
    @(posedge clk);
    while (init_busy || rice_init_busy) @(posedge clk);
  endtask

  // every output is quiet from the first cycle of a reset
  always @(posedge clk) begin
    reset_past <= !rst_n;
    if (!rst_n && reset_past) begin
      checks++;
      if (slot_valid || coef_valid || pay_valid || err_valid || rice_err_valid || !sched_idle) begin
        $error("output active in reset: slot %0d coef %0d pay %0d err %0d %0d idle %0d",
               slot_valid, coef_valid, pay_valid, err_valid, rice_err_valid, sched_idle);
        errors++;
      end
    end
  end

  // A readout that ends early sends its last sample at index end_at (frame * 16 + channel) with
  // rd_last and rd_ue. The event is then the window cut to the 32-frame group of that sample, at
  // least 256 frames, with zeros after it.
  task automatic run_event(int w, int pattern, int gap_percent, int hwm_pct, bit inject_ue,
                           int end_at = -1);
    int buffer;
    int count;
    int ue_frame;
    int ue_channel;
    int event_w;
    bit slot;
    buffer = events_started % 2;
    // a buffer is reused only after the event two back has been checked
    while (events_done + 1 < events_started || payload_done + 1 < events_started) @(posedge clk);
    fill_window(w, pattern);
    event_w = w;
    if (end_at >= 0) begin
      event_w = (end_at / CHANNELS / 32 + 1) * 32;
      if (event_w < 256) event_w = 256;
      for (int c = 0; c < CHANNELS; c++)
        for (int k = 0; k < event_w; k++) if (k * CHANNELS + c > end_at) window[c][k] = 0;
      inject_ue = 1'b1;
    end
    ref53_begin(buffer, event_w);
    for (int c = 0; c < CHANNELS; c++)
      for (int k = 0; k < event_w; k++) ref53_sample(buffer, c, k, window[c][k]);
    count = ref53_run(buffer);
    if (ref53_range_errors() != 0) begin
      $error("reference model value outside 16 bits, w=%0d pattern=%s", w, pattern_name(pattern));
      errors++;
    end
    expected_count[buffer] = count;
    rice_ref_begin(buffer);
    for (int i = 0; i < count; i++) begin
      int channel;
      int band;
      int value;
      value = ref53_get(buffer, i, channel, band);
      rice_ref_code(buffer, channel, band, value);
    end
    payload_words[buffer] = rice_ref_end(buffer);
    payload_bits += 64 * payload_words[buffer];
    window_bits += 14 * CHANNELS * w;
    expected_w[buffer] = event_w;
    expected_ue[buffer] = inject_ue;
    stage_kind[buffer] = -1;
    stage_double[buffer] = 1'b0;
    if (upset_mode == 4) begin
      stage_kind[buffer] = stage_target % 5;
      stage_double[buffer] = (stage_target / 5) % 2 == 1;
      stage_target++;
    end
    exact[buffer] = upset_mode < 2 || (upset_mode == 4 && !stage_double[buffer]);
    exact_coef[buffer] = exact[buffer] || (upset_mode == 4 && stage_kind[buffer] >= 3);
    dense[buffer] = (gap_percent == 0 && hwm_pct == 0);
    event_name[buffer] = $sformatf(
        "event %0d w=%0d pattern=%s gaps=%0d%% hwm=%0d%%%s",
        events_started,
        w,
        pattern_name(
            pattern
        ),
        gap_percent,
        hwm_pct,
        end_at >= 0 ? $sformatf(
            " ended at frame %0d channel %0d", end_at / CHANNELS, end_at % CHANNELS) : ""
    );
    events_started++;
    ue_frame = rand_range(0, w - 1);
    ue_channel = rand_range(0, CHANNELS - 1);
    slot = 1'($urandom);
    hwm_percent = hwm_pct;

    // the other slot carries an unrelated length
    slot_info[slot*`CRS_SLOT_W+`CRS_SLOT_W_LSB+:12] = 12'(w);
    slot_info[(1-slot)*`CRS_SLOT_W+`CRS_SLOT_W_LSB+:12] = 12'(rand_range(8, 64) * 32);

    release_readout();
    for (int k = 0; k < w; k++) begin
      for (int c = 0; c < CHANNELS; c++) begin
        if (k * CHANNELS + c == reset_sample) begin
          reset_sample = -1;
          block_reset();
          return;
        end
        // a readout ended early sends nothing after its last sample
        if (end_at >= 0 && k * CHANNELS + c > end_at) break;
        while (chance(
            gap_percent
        )) begin
          rd_valid <= 1'b0;
          rd_first <= 1'($urandom);
          rd_last <= 1'($urandom);
          rd_ue <= 1'($urandom);
          rd_sample <= 14'($urandom);
          @(posedge clk);
          if (rand_range(0, 999) == 0) repeat (rand_range(20, 300)) @(posedge clk);
        end
        // a cleared readout sends nothing more of its window
        if (readout_cut) begin
          rd_valid <= 1'b0;
          rd_first <= 1'b0;
          rd_last  <= 1'b0;
          rd_ue    <= 1'b0;
          return;
        end
        // the other slot may change under a running event
        if (chance(1))
          slot_info[(1-slot)*`CRS_SLOT_W+`CRS_SLOT_W_LSB+:12] <= 12'(rand_range(0, 4095));
        rd_valid   <= 1'b1;
        rd_channel <= 4'(c);
        rd_frame   <= 11'(k);
        rd_sample  <= 14'(window[c][k]);
        rd_first   <= (k == 0 && c == 0);
        if (k == 0 && c == 0) start_cycle[buffer] = cycle + 1;
        rd_last <= (k == w - 1 && c == CHANNELS - 1) || k * CHANNELS + c == end_at;
        rd_slot <= slot;
        rd_ue <= (inject_ue && end_at < 0 && k == ue_frame && c == ue_channel) ||
            k * CHANNELS + c == end_at;
        @(posedge clk);
      end
    end
    rd_valid <= 1'b0;
    rd_first <= 1'b0;
    rd_last  <= 1'b0;
    rd_ue    <= 1'b0;
    @(posedge clk);
  endtask

  // payload high-water mark, random bursts
  always @(posedge clk) begin
    if (hwm_burst > 0) begin
      hwm_burst <= hwm_burst - 1;
      pay_hwm   <= 1'b1;
    end else if (rand_range(0, 999) < hwm_percent * 2) begin
      hwm_burst <= rand_range(1, 120);
      pay_hwm   <= 1'b1;
    end else begin
      pay_hwm <= 1'b0;
    end
  end

  // slot count per event
  always @(posedge clk) begin
    if (rst_n && slot_valid) begin
      if (slot_first) slot_count = 0;
      slot_count++;
      if (slot_last) begin
        checks++;
        if (slot_count != CHANNELS * (int'(slot_w) + 81)) begin
          $error("slot count %0d, expected %0d for w=%0d", slot_count,
                 CHANNELS * (int'(slot_w) + 81), slot_w);
          errors++;
        end
      end
    end
  end

  // coefficient check
  always @(posedge clk) begin
    int exp_channel;
    int exp_band;
    int exp_value;
    int inverse_errors;
    longint elapsed;
    longint budget;
    if (!rst_n) begin
      idle_cycles <= 0;
    end else begin
      idle_cycles <= (coef_valid || rd_valid || pay_valid) ? 0 : idle_cycles + 1;
      if (coef_valid) begin
        if (events_done >= events_started && !ctl_spoiled) begin
          $error("coefficient with no event pending: channel %0d band %0d value %0d", coef_channel,
                 coef_band, $signed(coef_data));
          errors++;
        end else if (events_done < events_started) begin
          exp_value = ref53_get(check_buffer, check_index, exp_channel, exp_band);
          ref53_seen(check_buffer, int'(coef_channel), int'(coef_band), int'($signed(coef_data)));
          checks++;
          if (coef_ue) event_ue_seen = 1'b1;
          if (check_index >= expected_count[check_buffer] || exp_channel != int'(coef_channel) ||
              exp_band != int'(coef_band) || exp_value != int'($signed(
                  coef_data
              )) || coef_first != (check_index == 0) ||
                  coef_last != (check_index == expected_count[check_buffer] - 1)) begin
            event_mismatches++;
            if (exact_coef[check_buffer]) begin
              $error(
                  "%s coefficient %0d: expected channel %0d band %0d value %0d first %0d last %0d, seen %0d %0d %0d %0d %0d",
                  event_name[check_buffer], check_index, exp_channel, exp_band, exp_value,
                  check_index == 0, check_index == expected_count[check_buffer] - 1, coef_channel,
                  coef_band, $signed(coef_data), coef_first, coef_last);
              errors++;
            end
          end
          if (!expected_ue[check_buffer] && coef_ue && exact_coef[check_buffer]) begin
            $error("%s coefficient %0d: coef_ue without an error", event_name[check_buffer],
                   check_index);
            errors++;
          end
          if (coef_last) begin
            checks++;
            if (expected_ue[check_buffer] && !coef_ue) begin
              $error("%s: rd_ue was given but the last coefficient has no coef_ue",
                     event_name[check_buffer]);
              errors++;
            end
            if (stage_kind[check_buffer] >= 0 && stage_kind[check_buffer] <= 2 &&
                stage_double[check_buffer] && !coef_ue) begin
              $error("%s: two bits of a 5/3 flag group were flipped but the last coefficient has no coef_ue",
                     event_name[check_buffer]);
              errors++;
            end
            if (dense[check_buffer]) begin
              elapsed = cycle - start_cycle[check_buffer];
              budget  = longint'(CHANNELS) * (longint'(expected_w[check_buffer]) + 81);
              dense_events++;
              checks++;
              if (elapsed - budget > dense_excess) dense_excess = elapsed - budget;
              if (elapsed > budget + PIPELINE_CYCLES) begin
                $error("%s: last coefficient %0d cycles after the first sample, limit %0d",
                       event_name[check_buffer], elapsed, budget + PIPELINE_CYCLES);
                errors++;
              end
            end
            inverse_errors = ref53_inverse_errors(check_buffer);
            checks++;
            if (inverse_errors != 0 && exact_coef[check_buffer]) begin
              $error("%s: inverse 5/3 of the output differs from the window in %0d samples",
                     event_name[check_buffer], inverse_errors);
              errors++;
            end
            // after a double flip a wrong coefficient must come with coef_ue in its event
            if (upset_mode >= 2 && (event_mismatches != 0 || inverse_errors != 0) &&
                !event_ue_seen) begin
              $error("%s: %0d coefficients differ and no coef_ue was given",
                     event_name[check_buffer], event_mismatches);
              errors++;
            end
            if (event_mismatches != 0 && event_ue_seen) flagged_events++;
            if (event_ue_seen) ue_events++;
            event_mismatches = 0;
            event_ue_seen = 1'b0;
            check_buffer = 1 - check_buffer;
            check_index = 0;
            events_done++;
          end else begin
            check_index++;
          end
        end
      end
      if (err_valid) begin
        checks++;
        if (upset_mode == 0 && ctl_mode == 0) begin
          $error("error report from memory %0d address %0d without an injected upset", err_mem,
                 err_addr);
          errors++;
        end else if (upset_mode >= 3) begin
          stage_report(0, err_mem, err_addr, err_ue);
        end else if (ctl_mode == 0 && (err_mem < `CRS_MEM_DWT53 || err_mem > `CRS_MEM_DWT53 + 3 ||
                     err_addr > 16'd31 || (err_ue && upset_mode == 1))) begin
          $error("error report memory %0d address %0d ue %0d does not fit the upsets", err_mem,
                 err_addr, err_ue);
          errors++;
        end
        if (err_ue) ue_reports++;
        else ce_reports++;
      end
      if (idle_cycles > WATCHDOG_CYCLES) begin
        $fatal(1, "watchdog: no progress for %0d cycles, %0d of %0d events done", idle_cycles,
               events_done, events_started);
      end
    end
  end

  // payload check against the reference coder fed by the reference transform
  always @(posedge clk) begin
    longint expected;
    int decode_errors;
    int rebuild_errors;
    if (rst_n && pay_valid) begin
      if (payload_done >= events_started && !ctl_spoiled) begin
        $error("payload word %h with no event pending", pay_data);
        errors++;
      end else if (payload_done < events_started) begin
        expected = rice_ref_word(pay_buffer, pay_index);
        rice_seen_word(pay_buffer, longint'(pay_data));
        checks++;
        if (pay_index >= payload_words[pay_buffer] || expected != longint'(pay_data) ||
            pay_last != (pay_index == payload_words[pay_buffer] - 1)) begin
          pay_mismatches++;
          if (exact[pay_buffer]) begin
            $error("%s payload word %0d of %0d: expected %h, seen %h last %0d",
                   event_name[pay_buffer], pay_index, payload_words[pay_buffer], expected,
                   pay_data, pay_last);
            errors++;
          end
        end
        if (!expected_ue[pay_buffer] && pay_ue && exact[pay_buffer]) begin
          $error("%s payload word %0d: pay_ue without an error", event_name[pay_buffer], pay_index);
          errors++;
        end
        if (pay_last) begin
          decode_errors = rice_decode_errors(pay_buffer);
          checks += 2;
          if (decode_errors != 0 && exact[pay_buffer]) begin
            $error("%s: decoding the payload gave %0d wrong coefficients", event_name[pay_buffer],
                   decode_errors);
            errors++;
          end
          if (expected_ue[pay_buffer] && !pay_ue) begin
            $error("%s: rd_ue was given but the last payload word has no pay_ue",
                   event_name[pay_buffer]);
            errors++;
          end
          if (stage_kind[pay_buffer] >= 0 && stage_double[pay_buffer] && !pay_ue) begin
            $error("%s: staging upset %0d of two bits but the last payload word has no pay_ue",
                   event_name[pay_buffer], stage_kind[pay_buffer]);
            errors++;
          end
          // the window rebuilt from the payload words alone, the way software decodes it
          for (int i = 0; i < expected_count[pay_buffer]; i++)
          ref53_payload_value(pay_buffer, i, rice_decoded(pay_buffer, i));
          rebuild_errors = ref53_payload_inverse_errors(pay_buffer);
          checks++;
          if (rebuild_errors != 0 && exact[pay_buffer]) begin
            $error("%s: the window rebuilt from the payload differs in %0d samples",
                   event_name[pay_buffer], rebuild_errors);
            errors++;
          end
          if (upset_mode >= 2 && (pay_mismatches != 0 || decode_errors != 0) && !pay_ue) begin
            $error("%s: %0d payload words differ and the last has no pay_ue",
                   event_name[pay_buffer], pay_mismatches);
            errors++;
          end
          pay_mismatches = 0;
          pay_buffer = 1 - pay_buffer;
          pay_index = 0;
          payload_done++;
          if (clears != 0) events_after_clear++;
        end else begin
          pay_index++;
        end
      end
    end
    if (rst_n && rice_err_valid && upset_mode == 0 && ctl_mode == 0) begin
      $error("coder error report at address %0d without an injected upset", rice_err_addr);
      errors++;
    end
    if (rst_n && rice_err_valid && upset_mode >= 3) stage_report(1, rice_err_mem, rice_err_addr, rice_err_ue);
  end

  // a word flipped once is not flipped again until it has been rewritten or written back, so
  // single-bit upsets never add up to a double
  bit [31:0] flipped[4] = '{default: '0};
  always @(posedge clk) begin
    if (u_dwt53.u_level1.ram_wr_en) flipped[0][{1'b0, u_dwt53.u_level1.ram_wr_addr}] <= 1'b0;
    if (u_dwt53.u_level24.ram_wr_en) flipped[1][u_dwt53.u_level24.ram_wr_addr] <= 1'b0;
    if (u_dwt53.u_level35.ram_wr_en) flipped[2][u_dwt53.u_level35.ram_wr_addr] <= 1'b0;
    if (u_dwt53.u_outq.u_ram.ram_wr_en) flipped[3][u_dwt53.u_outq.u_ram.ram_wr_addr] <= 1'b0;
    if (u_dwt53.u_level1.wb_write) flipped[0][{1'b0, u_dwt53.u_level1.wb_addr}] <= 1'b0;
    if (u_dwt53.u_level24.wb_write) flipped[1][u_dwt53.u_level24.wb_addr] <= 1'b0;
    if (u_dwt53.u_level35.wb_write) flipped[2][u_dwt53.u_level35.wb_addr] <= 1'b0;
    if (u_dwt53.u_outq.u_ram.wb_write) flipped[3][u_dwt53.u_outq.u_ram.wb_addr] <= 1'b0;
  end

  // bit flips in the context and output arrays while events run
  task automatic flip(int array, int word, int bit_index);
    case (array)
      0: u_dwt53.u_level1.g_flop.u_ram.u_upset.flip_bit(word, bit_index % 72);
      1: u_dwt53.u_level24.g_flop.u_ram.u_upset.flip_bit(word, bit_index % 88);
      2: u_dwt53.u_level35.g_flop.u_ram.u_upset.flip_bit(word, bit_index % 104);
      default: u_dwt53.u_outq.u_ram.g_flop.u_ram.u_upset.flip_bit(word, bit_index % 47);
    endcase
  endtask

  // Staging upsets. The design description corrects one flipped bit of a flag group or of the
  // packer entry and counts it once in CE, and counts two flipped bits once in UE, the 5/3 and
  // coder flags once per event. Each is logged with the group's identifier, the address of its
  // flag group (5/3: 0 and 1 level 1, 2 to 5 levels 2 and 4, 6 to 9 levels 3 and 5, coder:
  // group of eight, packer: 0) and the UE bit of the case.
  int dwt_ue_total = 0;
  int rice_ue_total = 0;
  int ce_total = 0;
  int lost_total = 0;
  int stage_reports[2];
  int stage_ce_reports = 0;
  int stage_ue_reports = 0;
  int expected_dwt_ue = 0;
  int expected_rice_ue = 0;
  int expected_ce = 0;
  int expected_mem[2][$];
  int expected_addr[2][$];
  bit expected_err_ue[2][$];
  int stage_flips = 0;
  int single_flips = 0;
  int double_flips = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      dwt_ue_total <= dwt_ue_total + int'(err_ue_count);
      rice_ue_total <= rice_ue_total + int'(rice_err_ue_count);
      ce_total <= ce_total + int'(err_ce_count) + int'(rice_err_ce_count);
      lost_total <= lost_total + int'(err_lost) + int'(rice_err_lost);
    end
  end

  function automatic void stage_report(int unit, logic [5:0] memory, logic [15:0] address,
                                       logic ue);
    stage_reports[unit]++;
    if (ue) stage_ue_reports++;
    else stage_ce_reports++;
    checks++;
    if ((unit == 0 && memory != `CRS_MEM_STG_DWT53) ||
        (unit == 1 && memory != `CRS_MEM_STG_RICE_FLAGS && memory != `CRS_MEM_STG_RICE_PACK)) begin
      $error("unit %0d: report memory %0d address %0d ue %0d is not a staging group", unit,
             memory, address, ue);
      errors++;
    end else if (upset_mode == 4) begin
      if (expected_mem[unit].size() == 0) begin
        $error("unit %0d: staging report memory %0d address %0d without a flip", unit, memory,
               address);
        errors++;
      end else begin
        if (int'(memory) != expected_mem[unit][0] || int'(address) != expected_addr[unit][0] ||
            ue != expected_err_ue[unit][0]) begin
          $error("unit %0d: staging report memory %0d address %0d ue %0d, expected %0d address %0d ue %0d",
                 unit, memory, address, ue, expected_mem[unit][0], expected_addr[unit][0],
                 expected_err_ue[unit][0]);
          errors++;
        end
        void'(expected_mem[unit].pop_front());
        void'(expected_addr[unit].pop_front());
        void'(expected_err_ue[unit].pop_front());
      end
    end
  endfunction

  // one bit of a code word: flags (or held bits) first, then check bits
  task automatic flip_code(int target, int group, int position);
    case (target)
      0:
      if (position < 8) u_dwt53.written1_reg[group*8+position] ^= 1'b1;
      else u_dwt53.written1_check_reg[group*5+position-8] ^= 1'b1;
      1:
      if (position < 8) u_dwt53.written24_reg[group*8+position] ^= 1'b1;
      else u_dwt53.written24_check_reg[group*5+position-8] ^= 1'b1;
      2:
      if (position < 8) u_dwt53.written35_reg[group*8+position] ^= 1'b1;
      else u_dwt53.written35_check_reg[group*5+position-8] ^= 1'b1;
      3:
      if (position < 8) u_rice.written_reg[group*8+position] ^= 1'b1;
      else u_rice.written_check_reg[group*5+position-8] ^= 1'b1;
      default:
      if (position < 64) u_rice.u_pack.buffer_reg[position] ^= 1'b1;
      else if (position < 70) u_rice.u_pack.fill_reg[position-64] ^= 1'b1;
      else u_rice.u_pack.held_check_reg[position-70] ^= 1'b1;
    endcase
  endtask

  // one or two flipped bits in one flag group of either unit or in the bits the packer holds
  // a given flag, when there is one, is the first bit flipped
  task automatic flip_register(int target = -1, int two_bits = -1, int flag = -1);
    int group;
    int size;
    int first;
    int second;
    if (target < 0) target = rand_range(0, 4);
    if (two_bits < 0) two_bits = rand_range(0, 1);
    case (target)
      0: group = rand_range(0, 1);
      1, 2: group = rand_range(0, 3);
      3: group = rand_range(0, 15);
      default: group = 0;
    endcase
    size  = (target == 4) ? 78 : 13;
    first = rand_range(0, size - 1);
    if (flag >= 0 && target <= 3) begin
      group = flag / 8;
      first = flag % 8;
    end
    second = (first + rand_range(1, size - 1)) % size;
    flip_code(target, group, first);
    if (two_bits != 0) flip_code(target, group, second);
    case (target)
      0, 1, 2: begin
        expected_mem[0].push_back(`CRS_MEM_STG_DWT53);
        expected_addr[0].push_back((target == 0) ? group : (target == 1) ? 2 + group : 6 + group);
        expected_err_ue[0].push_back(two_bits != 0);
        if (two_bits != 0) expected_dwt_ue++;
      end
      default: begin
        expected_mem[1].push_back((target == 3) ? `CRS_MEM_STG_RICE_FLAGS : `CRS_MEM_STG_RICE_PACK);
        expected_addr[1].push_back(group);
        expected_err_ue[1].push_back(two_bits != 0);
        if (two_bits != 0) expected_rice_ue++;
      end
    endcase
    if (two_bits == 0) expected_ce++;
    if (two_bits != 0) double_flips++;
    else single_flips++;
    register_flips++;
  endtask

  // Mode 4: every event gets one upset when its readout reaches the middle of the window, so
  // the flags are live and coefficients of the event still follow. It is placed just before a
  // cycle that checks the group and looks up a context of its array, so a flag write cannot
  // overwrite it first. One bit is the flag that this cycle's slot or coefficient looks up, and
  // so is the first of two bits in half of the cases. Two bits of a 5/3 group go, where the
  // traffic has a gap within 500 cycles, before a cycle that sets a flag of the group without a
  // check, so that the set must keep the error for the next check.
  int stage_target = 0;
  int stage_kind[2] = '{-1, -1};
  bit stage_double[2] = '{1'b0, 1'b0};
  int unchecked_writes = 0;
  always @(posedge clk) begin
    int buffer;
    int waited;
    int flag;
    int target;
    buffer = (events_started + 1) % 2;
    target = stage_kind[buffer];
    if (upset_mode == 4 && rst_n && rd_valid && rd_channel == 4'd7 &&
        int'(rd_frame) == expected_w[buffer] / 2) begin
      flag = -1;
      if (stage_double[buffer] && target <= 2) begin
        waited = 0;
        do begin
          @(negedge clk);
          waited++;
        end while (waited < 500 && !(!slot_valid && u_dwt53.flag_set_ok &&
                                     u_dwt53.s3_write_reg[target]));
        if (waited < 500) begin
          case (target)
            0: flag = int'(u_dwt53.s3_addr1_reg);
            1: flag = int'(u_dwt53.s3_addr24_reg);
            default: flag = int'(u_dwt53.s3_addr35_reg);
          endcase
          unchecked_writes++;
        end
      end
      if (flag < 0) begin
        waited = 0;
        do begin
          @(negedge clk);
          waited++;
        end while (waited < 1000 && !((target == 0 && slot_valid && !slot_first && u_dwt53.use1) ||
                                      (target == 1 && slot_valid && !slot_first && u_dwt53.use24) ||
                                      (target == 2 && slot_valid && !slot_first && u_dwt53.use35) ||
                                      (target == 3 && coef_valid && !coef_first && coef_band <= 3'd5) ||
                                      target == 4));
        checks++;
        if (waited >= 1000) begin
          $error("%s: no check of staging target %0d within 1000 cycles", event_name[buffer],
                 target);
          errors++;
        end
        case (target)
          0: flag = int'(slot_channel);
          1: flag = 16 * int'(slot_level == 3'd3 || slot_level == 3'd4) + int'(slot_channel);
          2: flag = 16 * int'(slot_level == 3'd4 || slot_level == 3'd5) + int'(slot_channel);
          3: flag = 16 * int'(coef_band) + int'(coef_channel);
          default: flag = -1;
        endcase
        if (stage_double[buffer] && chance(50)) flag = -1;
      end
      flip_register(target, int'(stage_double[buffer]), flag);
      stage_flips++;
    end
  end

  initial begin
    int array;
    int word;
    int first_bit;
    int second_bit;
    wait (rst_n);
    forever begin
      repeat (rand_range(200, 3000)) @(posedge clk);
      if (upset_mode == 4) begin
        continue;
      end else if (upset_mode == 3 && running) begin
        @(negedge clk);
        flip_register();
      end else if (upset_mode != 0 && running) begin
        array = rand_range(0, 3);
        word  = rand_range(0, (array == 0) ? 15 : 31);
        if (flipped[array][word]) continue;
        flipped[array][word] = 1'b1;
        first_bit = rand_range(0, 103);
        flip(array, word, first_bit);
        if (upset_mode == 2) begin
          second_bit = rand_range(0, 103);
          while ((second_bit % 47) == (first_bit % 47) || (second_bit % 72) == (first_bit % 72) ||
                 (second_bit % 88) == (first_bit % 88) || second_bit == first_bit)
          second_bit = rand_range(0, 103);
          flip(array, word, second_bit);
        end
        upsets++;
      end
    end
  end

  // Schedule upsets: with +sched_upset=1 one bit, with +sched_upset=2 two bits, of one TMR word
  // of the drain control are flipped in every event, most of them while the schedule drains. The
  // checks above compare every coefficient and payload word with the reference, the watchdog
  // fails a drain that never ends, and every flip must give exactly one tmr_fix pulse, because
  // the vote corrects any two bits of one word.
  // With +tmr_words the same is done to the voted words of the 5/3 engine and the coder instead:
  // the epoch, the event flags, the output queue control, the error queue count, the coder's
  // epoch and report places, the packer control, the abort flags of the three units, and the UE
  // flags in flight and the report flags of the 5/3 engine and the coder.
  localparam int SCHED_TARGETS = 9;
  localparam int WORD_TARGETS = 27;
  bit tmr_words = 1'b0;
  int sched_upset = 0;
  int sched_events = 0;
  int sched_flips = 0;
  int sched_fixes = 0;
  int sched_target_flips[WORD_TARGETS] = '{default: 0};

  `define CRS_TB_FLIP_COPY(word_path) \
    case (copy) \
      0: word_path.g_copy[0].u_copy.word_reg[bit_index] = ~word_path.g_copy[0].u_copy.word_reg[bit_index]; \
      1: word_path.g_copy[1].u_copy.word_reg[bit_index] = ~word_path.g_copy[1].u_copy.word_reg[bit_index]; \
      default: word_path.g_copy[2].u_copy.word_reg[bit_index] = ~word_path.g_copy[2].u_copy.word_reg[bit_index]; \
    endcase

  // busy, drain, drain channel, the three parts of the drain frame, the window length, the slot
  // output control and the slot level, each with its parity bit
  task automatic sched_flip_copy(int target, int copy, int bit_index);
    case (target)
      0: `CRS_TB_FLIP_COPY(u_sched.u_busy)
      1: `CRS_TB_FLIP_COPY(u_sched.u_drain)
      2: `CRS_TB_FLIP_COPY(u_sched.u_drain_channel)
      3: `CRS_TB_FLIP_COPY(u_sched.g_drain_frame[0].u_word)
      4: `CRS_TB_FLIP_COPY(u_sched.g_drain_frame[1].u_word)
      5: `CRS_TB_FLIP_COPY(u_sched.g_drain_frame[2].u_word)
      6: `CRS_TB_FLIP_COPY(u_sched.u_w)
      7: `CRS_TB_FLIP_COPY(u_sched.u_slot_control)
      8: `CRS_TB_FLIP_COPY(u_sched.u_slot_level)
      9: `CRS_TB_FLIP_COPY(u_dwt53.u_levels.u_epoch)
      10: `CRS_TB_FLIP_COPY(u_dwt53.u_event)
      11: `CRS_TB_FLIP_COPY(u_dwt53.u_outq.u_control)
      12: `CRS_TB_FLIP_COPY(u_dwt53.u_errq.u_count)
      13: `CRS_TB_FLIP_COPY(u_rice.u_state)
      14: `CRS_TB_FLIP_COPY(u_rice.u_pack.u_control)
      15: `CRS_TB_FLIP_COPY(u_sched.u_abort)
      16: `CRS_TB_FLIP_COPY(u_dwt53.u_abort)
      17: `CRS_TB_FLIP_COPY(u_rice.u_abort)
      18: `CRS_TB_FLIP_COPY(u_dwt53.u_ue_stages)
      19: `CRS_TB_FLIP_COPY(u_dwt53.u_stage_report)
      20: `CRS_TB_FLIP_COPY(u_dwt53.u_stage_ce)
      21: `CRS_TB_FLIP_COPY(u_rice.u_ue_stages)
      22: `CRS_TB_FLIP_COPY(u_rice.u_flags_report)
      23: `CRS_TB_FLIP_COPY(u_rice.u_flags_ce)
      24: `CRS_TB_FLIP_COPY(u_rice.u_report)
      25: `CRS_TB_FLIP_COPY(u_rice.u_hold_addr)
      default: `CRS_TB_FLIP_COPY(u_dwt53.u_outq.u_coef_ue)
    endcase
  endtask

  // one or two bits, the second in the same copy, in the same place of another copy or anywhere
  // in another copy
  task automatic sched_flip_word(int target, int bits);
    int width;
    int copy;
    int bit_index;
    int other_copy;
    int other_bit;
    case (target)
      0, 1, 9, 15, 16, 17, 26: width = 2;
      6: width = 13;
      7, 8, 18, 22: width = 4;
      11: width = 39;
      13, 14, 24: width = 7;
      20: width = 11;
      25: width = 6;
      21: width = 5;
      23: width = 17;
      default: width = 5;
    endcase
    copy = rand_range(0, 2);
    bit_index = rand_range(0, width - 1);
    other_copy = (copy + rand_range(1, 2)) % 3;
    other_bit = (bit_index + rand_range(1, width - 1)) % width;
    sched_flip_copy(target, copy, bit_index);
    if (bits == 2) begin
      case (rand_range(0, 2))
        0: sched_flip_copy(target, copy, other_bit);
        1: sched_flip_copy(target, other_copy, bit_index);
        default: sched_flip_copy(target, other_copy, rand_range(0, width - 1));
      endcase
    end
    sched_flips++;
    sched_target_flips[target]++;
  endtask

  always @(posedge clk) begin
    if (rst_n) sched_fixes <= sched_fixes + int'(sched_fix) + int'(dwt_fix) + int'(rice_fix);
  end

  // the voted words of the engine and the coder correct only where they are flipped
  always @(posedge clk) begin
    if (rst_n && (rice_fix || dwt_fix) && !tmr_words) begin
      $error("tmr_fix from the 5/3 engine or the coder without an upset");
      errors++;
    end
  end

  initial begin
    int target;
    int waited;
    wait (rst_n);
    if (!$value$plusargs("sched_upset=%d", sched_upset)) sched_upset = 0;
    tmr_words = $test$plusargs("tmr_words");
    if (sched_upset != 0) begin
      forever begin
        @(posedge clk);
        if (rst_n && rd_valid && rd_first) begin
          @(negedge clk);
          // with +tmr_words two words are flipped per event, so that every word is reached
          target = tmr_words ? SCHED_TARGETS + (2 * sched_events) % (WORD_TARGETS - SCHED_TARGETS) :
              sched_events % SCHED_TARGETS;
          sched_events++;
          if (tmr_words) begin
            repeat (rand_range(1, CHANNELS * (expected_w[(events_started + 1) % 2] + 81) / 2))
            @(negedge clk);
            sched_flip_word(target, sched_upset);
            target = SCHED_TARGETS + (target - SCHED_TARGETS + 1) % (WORD_TARGETS - SCHED_TARGETS);
            repeat (rand_range(1, CHANNELS * (expected_w[(events_started + 1) % 2] + 81) / 2))
            @(negedge clk);
          end else if (target <= 1 && chance(30)) begin
            repeat (rand_range(1, 2000)) @(negedge clk);
          end else begin
            waited = 0;
            while (!u_sched.drain && waited < WATCHDOG_CYCLES) begin
              @(negedge clk);
              waited++;
            end
            repeat (rand_range(0, 1200)) @(negedge clk);
          end
          if (tmr_words || !sched_idle) sched_flip_word(target, sched_upset);
        end
      end
    end
  end

  // Event clear. The record writer registers the OR of the units' aborts and clears every unit in
  // the next cycle, and a test can clear in mid-event. From the cycle after the clear the
  // readout stream is cut, no unit may give an output until the next event starts, and every
  // event in flight has ended.
  longint clear_cycle = -1000;
  int test_clears = 0;
  bit clear_taken = 1'b0;
  bit quiet = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) event_clear <= 1'b0;
    else event_clear <= sched_abort || dwt_abort || rice_abort || clear_test;
    clear_taken <= rst_n && event_clear;
    if (rst_n && event_clear) readout_cut <= 1'b1;
  end

  task automatic set_upset_window(bit value);
    u_sched.u_checker.upset_window = value;
    u_dwt53.u_checker.upset_window = value;
    u_dwt53.u_errq.u_checker.upset_window = value;
    u_dwt53.u_outq.u_checker.upset_window = value;
    u_rice.u_checker.upset_window = value;
    u_rice.u_pack.u_checker.upset_window = value;
  endtask

  always @(negedge clk) begin
    if (clear_taken) begin
      events_done = events_started;
      payload_done = events_started;
      check_buffer = events_started % 2;
      pay_buffer = events_started % 2;
      check_index = 0;
      pay_index = 0;
      event_mismatches = 0;
      pay_mismatches = 0;
      event_ue_seen = 1'b0;
      clear_cycle = cycle;
      clears++;
      quiet = 1'b1;
      ctl_spoiled = 1'b0;
      set_upset_window(1'b0);
    end
  end

  always @(posedge clk) begin
    if (rst_n && quiet && (slot_valid || coef_valid || pay_valid || !sched_idle || !rice_idle)) begin
      $error("output after an event clear: slot %0d coef %0d pay %0d idle %0d %0d", slot_valid,
             coef_valid, pay_valid, sched_idle, rice_idle);
      errors++;
    end
  end

  // the next event starts CLEAR_SETTLE cycles after a clear at the earliest, as from the readout
  task automatic release_readout();
    while (cycle < clear_cycle + 32) @(posedge clk);
    quiet = 1'b0;
    readout_cut = 1'b0;
  endtask

  // Mid-event clears: with +clear_mid every second event is cleared at a random cycle of its
  // readout, its drain or its coder output, and the next event must be exact.
  initial begin
    int limit;
    wait (rst_n);
    if ($test$plusargs("clear_mid")) begin
      forever begin
        @(posedge clk);
        if (rst_n && rd_valid && !readout_cut && rd_first && events_started % 2 == 0) begin
          limit = CHANNELS * (expected_w[(events_started + 1) % 2] + 81) + 200;
          repeat (rand_range(1, limit)) @(posedge clk);
          if (events_done < events_started || payload_done < events_started || !sched_idle) begin
            clear_test <= 1'b1;
            @(posedge clk);
            clear_test <= 1'b0;
            test_clears++;
          end
        end
      end
    end
  end

  // Control upsets: with +ctl_upset one bit of one parity group of the schedule, the 5/3 engine
  // or the coder is flipped in every event at a cycle that checks the group. The flip must be
  // reported once as uncorrectable on the unit's error port with its control memory ID and
  // address, counted in UE, and raise the unit's ctl_abort, and the clear that follows must leave
  // every unit clean for an exact next event.
  localparam int CTL_TARGETS = 13;
  int ctl_flips[CTL_TARGETS] = '{default: 0};
  int ctl_expected_abort[3] = '{0, 0, 0};
  int ctl_aborts[3] = '{0, 0, 0};
  int ctl_reports[2] = '{0, 0};
  int ctl_expected_mem[2][$];
  int ctl_expected_addr[2][$];
  int ctl_missed = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (sched_abort) ctl_aborts[0]++;
      if (dwt_abort) ctl_aborts[1]++;
      if (rice_abort) ctl_aborts[2]++;
      if (ctl_mode == 0 && (sched_abort || dwt_abort || rice_abort)) begin
        $error("ctl_abort without a control upset: schedule %0d engine %0d coder %0d", sched_abort,
               dwt_abort, rice_abort);
        errors++;
      end
    end
  end

  function automatic void ctl_report(int unit, logic [5:0] memory, logic [15:0] address, logic ue);
    ctl_reports[unit]++;
    checks++;
    if (ctl_expected_mem[unit].size() == 0) begin
      $error("unit %0d: report memory %0d address %0d without a control upset", unit, memory,
             address);
      errors++;
    end else begin
      if (int'(memory) != ctl_expected_mem[unit][0] || int'(address) != ctl_expected_addr[unit][0] ||
          !ue) begin
        $error("unit %0d: control report memory %0d address %0d ue %0d, expected %0d address %0d ue 1",
               unit, memory, address, ue, ctl_expected_mem[unit][0], ctl_expected_addr[unit][0]);
        errors++;
      end
      void'(ctl_expected_mem[unit].pop_front());
      void'(ctl_expected_addr[unit].pop_front());
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n && ctl_mode != 0 && err_valid) ctl_report(0, err_mem, err_addr, err_ue);
    if (rst_n && ctl_mode != 0 && rice_err_valid)
      ctl_report(1, rice_err_mem, rice_err_addr, rice_err_ue);
  end

  // whether the target group is checked in this cycle
  function automatic bit ctl_live(int target);
    case (target)
      0: return slot_valid;
      1: return slot_valid && !slot_first;
      2: return 1'b1;
      3: return u_dwt53.s1_valid_reg;
      4: return u_dwt53.s2_valid_reg;
      5: return u_dwt53.s3_valid_reg;
      6: return u_dwt53.u_outq.stage_count != 2'd0;
      7: return 1'b1;
      8: return u_rice.s1_valid_reg;
      9: return u_rice.s2_valid_reg;
      10: return u_rice.s3_valid_reg;
      11: return u_rice.s4_code_valid_reg;
      default: return u_rice.s2_valid_reg;
    endcase
  endfunction

  task automatic ctl_flip(int target);
    int field;
    int index;
    field = rand_range(0, 15);
    index = rand_range(0, 63);
    case (target)
      0:
      case (field % 4)
        0: u_sched.slot_channel_reg[index%4] ^= 1'b1;
        1: u_sched.slot_has_sample_reg ^= 1'b1;
        2: u_sched.slot_w_reg[index%12] ^= 1'b1;
        default: u_sched.slot_ue_reg ^= 1'b1;
      endcase
      1:
      case (field % 3)
        0: u_dwt53.u_levels.avail_reg[index%10] ^= 1'b1;
        1: u_dwt53.u_levels.pairs_reg[index%55] ^= 1'b1;
        default: u_dwt53.u_levels.done_reg[index%5] ^= 1'b1;
      endcase
      2:
      case (field % 4)
        0: u_dwt53.s1_valid_reg ^= 1'b1;
        1: u_dwt53.s2_valid_reg ^= 1'b1;
        2: u_dwt53.s3_valid_reg ^= 1'b1;
        default: u_dwt53.s3_out_reg ^= 1'b1;
      endcase
      3:
      case (field % 9)
        0: u_dwt53.s1_level_reg[index%3] ^= 1'b1;
        1: u_dwt53.s1_channel_reg[index%4] ^= 1'b1;
        2: u_dwt53.s1_finish_reg ^= 1'b1;
        3: u_dwt53.s1_out_reg ^= 1'b1;
        4: u_dwt53.s1_push_pos_reg[index%2] ^= 1'b1;
        5: u_dwt53.s1_write_reg[index%3] ^= 1'b1;
        6: u_dwt53.s1_addr24_reg[index%5] ^= 1'b1;
        7: u_dwt53.s1_read_reg[index%3] ^= 1'b1;
        default: u_dwt53.s1_last_reg ^= 1'b1;
      endcase
      4:
      case (field % 9)
        0: u_dwt53.s2_level1_reg ^= 1'b1;
        1: u_dwt53.s2_step35_reg ^= 1'b1;
        2: u_dwt53.s2_pair1_reg ^= 1'b1;
        3: u_dwt53.s2_out_reg ^= 1'b1;
        4: u_dwt53.s2_first_reg ^= 1'b1;
        5: u_dwt53.s2_epoch_reg ^= 1'b1;
        6: u_dwt53.s2_addr35_reg[index%5] ^= 1'b1;
        7: u_dwt53.s2_read_reg[index%3] ^= 1'b1;
        default: u_dwt53.s2_channel_reg[index%4] ^= 1'b1;
      endcase
      5:
      case (field % 6)
        0: u_dwt53.s3_first_reg ^= 1'b1;
        1: u_dwt53.s3_write_reg[index%3] ^= 1'b1;
        2: u_dwt53.s3_addr1_reg[index%4] ^= 1'b1;
        3: u_dwt53.s3_band_reg[index%3] ^= 1'b1;
        4: u_dwt53.s3_last_reg ^= 1'b1;
        default: u_dwt53.s3_epoch_reg ^= 1'b1;
      endcase
      6:
      case (field % 4)
        0: u_dwt53.u_outq.stage0_reg[4+index%3] ^= 1'b1;
        1: u_dwt53.u_outq.stage0_reg[39] ^= 1'b1;
        2: u_dwt53.u_outq.stage0_reg[40] ^= 1'b1;
        default: u_dwt53.u_outq.stage0_reg[41] ^= 1'b1;
      endcase
      7:
      case (field % 5)
        0: u_rice.s1_valid_reg ^= 1'b1;
        1: u_rice.s2_valid_reg ^= 1'b1;
        2: u_rice.s3_valid_reg ^= 1'b1;
        3: u_rice.s4_valid_reg ^= 1'b1;
        default: u_rice.s4_code_valid_reg ^= 1'b1;
      endcase
      8:
      case (field % 5)
        0: u_rice.s1_addr_reg[index%7] ^= 1'b1;
        1: u_rice.s1_first_reg ^= 1'b1;
        2: u_rice.s1_ok_reg ^= 1'b1;
        3: u_rice.s1_read_reg ^= 1'b1;
        default: u_rice.s1_epoch_reg ^= 1'b1;
      endcase
      9:
      case (field % 4)
        0: u_rice.s2_addr_reg[index%7] ^= 1'b1;
        1: u_rice.s2_last_reg ^= 1'b1;
        2: u_rice.s2_read_reg ^= 1'b1;
        default: u_rice.s2_epoch_reg ^= 1'b1;
      endcase
      10:
      case (field % 3)
        0: u_rice.s3_addr_reg[index%7] ^= 1'b1;
        1: u_rice.s3_ok_reg ^= 1'b1;
        default: u_rice.s3_first_reg ^= 1'b1;
      endcase
      11:
      case (field % 3)
        0: u_rice.s4_addr_reg[index%7] ^= 1'b1;
        1: u_rice.s4_last_reg ^= 1'b1;
        default: u_rice.s4_epoch_reg ^= 1'b1;
      endcase
      default:
      case (field % 3)
        0: u_rice.hit3_reg ^= 1'b1;
        1: u_rice.hit4_reg ^= 1'b1;
        default: u_rice.hit5_reg ^= 1'b1;
      endcase
    endcase
  endtask

  initial begin
    int target;
    int waited;
    int limit;
    int unit;
    wait (rst_n);
    if (!$value$plusargs("ctl_upset=%d", ctl_mode)) ctl_mode = 0;
    if (ctl_mode != 0) begin
      forever begin
        @(posedge clk);
        // every second event, so that the event after each clear runs clean and is checked
        if (rst_n && rd_valid && !readout_cut && rd_first && events_started % 2 == 1) begin
          target = ctl_flips.sum() % CTL_TARGETS;
          limit = CHANNELS * (expected_w[(events_started + 1) % 2] + 40);
          repeat (rand_range(1, limit)) @(negedge clk);
          waited = 0;
          while (!ctl_live(target) && waited < 5000) begin
            @(negedge clk);
            waited++;
          end
          if (waited >= 5000 || event_clear || clear_taken) begin
            ctl_missed++;
            continue;
          end
          set_upset_window(1'b1);
          ctl_spoiled = 1'b1;
          exact = '{1'b0, 1'b0};
          exact_coef = '{1'b0, 1'b0};
          unit = (target == 0) ? 0 : (target <= 6) ? 1 : 2;
          ctl_expected_abort[unit]++;
          if (unit == 2) begin
            ctl_expected_mem[1].push_back(`CRS_MEM_CTL_PAYLOAD);
            ctl_expected_addr[1].push_back(0);
          end else begin
            ctl_expected_mem[0].push_back(`CRS_MEM_CTL_LIFT);
            ctl_expected_addr[0].push_back(unit == 0 ? 0 : 1);
          end
          ctl_flip(target);
          ctl_flips[target]++;
        end
      end
    end
  end

  task automatic wait_idle(int extra);
    int cycles = 0;
    do begin
      @(posedge clk);
      cycles++;
      if (cycles == reset_drain && !sched_idle) begin
        reset_drain = -1;
        block_reset();
      end
    end while (!sched_idle);
    repeat (extra) @(posedge clk);
  endtask

  // test sequence
  int lengths[$];
  initial begin
    int pattern;
    int gaps;
    int hwm;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("upset=%d", upset_mode)) upset_mode = 0;
    void'($urandom(seed));
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    while (init_busy || rice_init_busy) @(posedge clk);
    if (rand_range(0, 1) != 0) repeat (rand_range(1, 40)) @(posedge clk);
    running = 1'b1;

    // directed: both ends of the range at full rate, impulses, alternating rails
    run_event(256, PAT_ALTERNATE, 0, 0, 0);
    wait_idle(0);
    run_event(2048, PAT_RANDOM, 0, 0, 0);
    wait_idle(0);
    run_event(256, PAT_IMPULSE, 0, 0, 0);
    wait_idle(0);
    run_event(2048, PAT_IMPULSE, 10, 20, 0);
    wait_idle(1);
    run_event(288, PAT_RAILS, 5, 30, 1);

    // Readouts ended early, each followed by an ordinary event that must be exact: at the first
    // sample, inside the first 256 frames, at a 32-frame edge, in mid-window and one sample
    // before the end.
    if ($test$plusargs("early_end")) begin
      int ends[$];
      int end_w[$];
      end_w = '{2048, 256, 512, 2048, 1024, 2048, 288, 2048};
      ends = '{1707 * CHANNELS + 4, 0, 100 * CHANNELS + 9, 31 * CHANNELS + 15, 256 * CHANNELS,
               2047 * CHANNELS + 14, 287 * CHANNELS + 3, 0};
      ends[7] = rand_range(0, 2048 * CHANNELS - 2);
      foreach (ends[i]) begin
        gaps = (i % 2 == 0) ? 0 : rand_range(1, 40);
        hwm = (i % 3 == 0) ? 0 : rand_range(1, 50);
        wait_idle(rand_range(0, 3));
        run_event(end_w[i], rand_range(0, PATTERNS - 1), gaps, hwm, 1'b0, ends[i]);
        wait_idle(rand_range(0, 3));
        run_event(rand_range(8, 64) * 32, rand_range(0, PATTERNS - 1), gaps, hwm, 1'b0);
      end

      // window lengths: all of them with +all_lengths, otherwise a random sample
    end else if ($test$plusargs("all_lengths")) begin
      for (int w = 256; w <= 2048; w += 32) lengths.push_back(w);
      lengths.shuffle();
    end else begin
      for (int i = 0; i < 6; i++) lengths.push_back(rand_range(8, 64) * 32);
    end

    foreach (lengths[i]) begin
      if ($test$plusargs("reset_mid")) begin
        if (i % 3 == 1) reset_sample = rand_range(0, lengths[i] * CHANNELS - 1);
        if (i % 3 == 2) reset_drain = rand_range(1, 900);
      end
      pattern = rand_range(0, PATTERNS - 1);
      gaps = (rand_range(0, 2) == 0) ? 0 : rand_range(1, 40);
      hwm = (rand_range(0, 2) == 0) ? 0 : rand_range(1, 50);
      if (rand_range(0, 1) != 0) wait_idle(rand_range(0, 3));
      else wait_idle(rand_range(0, 60));
      run_event(lengths[i], pattern, gaps, hwm, rand_range(0, 9) == 0);
    end

    // wait for the last coefficients
    while (events_done < events_started || payload_done < events_started) @(posedge clk);
    repeat (50) @(posedge clk);
    $display("full-rate events %0d, last coefficient at most %0d cycles after 16 * (W + 81)",
             dense_events, dense_excess);
    checks++;
    if (dense_events == 0 && ctl_mode == 0) begin
      $error("no full-rate event ran");
      errors++;
    end
    $display("payload %0d bits for %0d bits of window, ratio %0.3f", payload_bits, window_bits,
             real'(payload_bits) / real'(window_bits));
    running = 1'b0;
    if ($test$plusargs("reset_mid")) begin
      $display("resets in mid-traffic %0d", resets);
      checks++;
      if (resets == 0) begin
        $error("no reset was applied");
        errors++;
      end
    end
    if (upset_mode == 3) begin
      $display("register upsets %0d (%0d of one bit, %0d of two), events with coef_ue %0d, flagged events with wrong output %0d",
               register_flips, single_flips, double_flips, ue_events, flagged_events);
      $display("staging CE count %0d, UE counts %0d and %0d, reports %0d CE and %0d UE, lost %0d",
               ce_total, dwt_ue_total, rice_ue_total, stage_ce_reports, stage_ue_reports,
               lost_total);
      checks++;
      if (single_flips == 0 || double_flips == 0 || ue_events == 0 || ce_total == 0) begin
        $error("no register upset of one bit was corrected or none of two bits was flagged");
        errors++;
      end
      // an upset that is overwritten before its check is not counted, so random timing gives at
      // most one count per upset, and a second case found in the same cycle is counted but lost
      checks++;
      if (ce_total > single_flips || dwt_ue_total + rice_ue_total > double_flips ||
          dwt_ue_total + rice_ue_total == 0 || stage_ce_reports > ce_total ||
          stage_ue_reports > dwt_ue_total + rice_ue_total ||
          (stage_ce_reports + stage_ue_reports < ce_total + dwt_ue_total + rice_ue_total &&
           lost_total == 0)) begin
        $error("staging counts do not match the reports or the upsets");
        errors++;
      end
    end else if (upset_mode == 4) begin
      $display("staging upsets %0d, CE count %0d, expected %0d, UE counts %0d (5/3) and %0d (coder), expected %0d and %0d",
               stage_flips, ce_total, expected_ce, dwt_ue_total, rice_ue_total, expected_dwt_ue,
               expected_rice_ue);
      $display("events with coef_ue %0d, flagged events with wrong output %0d, two-bit upsets before a flag set without a check %0d",
               ue_events, flagged_events, unchecked_writes);
      checks++;
      if (stage_flips < 10 || dwt_ue_total != expected_dwt_ue || rice_ue_total != expected_rice_ue ||
          ce_total != expected_ce || lost_total != 0 || expected_mem[0].size() != 0 ||
          expected_mem[1].size() != 0) begin
        $error("staging upsets: counts or reports differ from one per upset (%0d and %0d unreported)",
               expected_mem[0].size(), expected_mem[1].size());
        errors++;
      end
    end else if (upset_mode != 0) begin
      $display("upsets %0d, corrected reports %0d, uncorrectable reports %0d, flagged events %0d",
               upsets, ce_reports, ue_reports, flagged_events);
      checks++;
      if (ce_reports + ue_reports == 0 || (upset_mode == 2 && ue_reports == 0)) begin
        $error("no upset was reported");
        errors++;
      end
    end

    if (ctl_mode != 0) begin
      $display("control upsets %0d by group %p, aborts %p expected %p, reports %p, UE counts %0d and %0d, clears %0d, flips not placed %0d, events finished after a clear %0d",
               ctl_flips.sum(), ctl_flips, ctl_aborts, ctl_expected_abort, ctl_reports,
               dwt_ue_total, rice_ue_total, clears, ctl_missed, events_after_clear);
      for (int t = 0; t < CTL_TARGETS; t++) begin
        checks++;
        if (ctl_flips[t] == 0) begin
          $error("control upsets: group %0d never flipped", t);
          errors++;
        end
      end
      checks++;
      if (ctl_aborts != ctl_expected_abort || ctl_expected_mem[0].size() != 0 ||
          ctl_expected_mem[1].size() != 0 ||
          dwt_ue_total != ctl_expected_abort[0] + ctl_expected_abort[1] ||
          rice_ue_total != ctl_expected_abort[2] || clears != ctl_flips.sum() || lost_total != 0 ||
          events_after_clear < ctl_flips.sum() - 1) begin
        $error("control upsets: aborts, reports, UE counts or clears differ from one per flip");
        errors++;
      end
    end
    if ($test$plusargs("clear_mid")) begin
      $display("clears in mid-event %0d, events finished after a clear %0d", test_clears,
               events_after_clear);
      checks++;
      if (test_clears == 0 || clears != test_clears || events_after_clear == 0) begin
        $error("mid-event clears: %0d made, %0d taken", test_clears, clears);
        errors++;
      end
    end

    checks++;
    if (sched_fixes != sched_flips) begin
      $error("schedule upsets: %0d flips gave %0d tmr_fix pulses", sched_flips, sched_fixes);
      errors++;
    end
    if (sched_upset != 0) begin
      $display("schedule flips %0d of %0d bits, tmr_fix pulses %0d, by word %p", sched_flips,
               sched_upset, sched_fixes, sched_target_flips);
      for (int t = tmr_words ? SCHED_TARGETS : 0; t < (tmr_words ? WORD_TARGETS : SCHED_TARGETS);
           t++) begin
        checks++;
        if (sched_target_flips[t] == 0) begin
          $error("schedule upsets: word %0d never flipped", t);
          errors++;
        end
      end
    end

    // bound checker failures count as errors
    errors += u_sched.u_checker.failures + u_dwt53.u_checker.failures +
        u_dwt53.u_errq.u_checker.failures + u_dwt53.u_outq.u_checker.failures +
        u_rice.u_checker.failures + u_rice.u_pack.u_checker.failures;
    if (checks == 0) errors++;
    if (errors == 0) $display("RESULT tb_dwt53 PASS checks=%0d", checks);
    else $display("RESULT tb_dwt53 FAIL errors=%0d", errors);
    $finish;
  end

endmodule
