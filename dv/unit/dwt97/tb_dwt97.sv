`timescale 1ns / 1ps
`include "crs_defs.vh"

module tb_dwt97;

  import "DPI-C" function int dwt97_load(input string path);
  import "DPI-C" function int dwt97_event_w(input int index);
  import "DPI-C" function int dwt97_event_pattern(input int index);
  import "DPI-C" function int dwt97_event_end(input int index);
  import "DPI-C" function int dwt97_event_full_w(input int index);
  import "DPI-C" function int dwt97_sample(
    input int index,
    input int channel,
    input int frame
  );
  import "DPI-C" function void dwt97_begin(
    input int buffer,
    input int index
  );
  import "DPI-C" function int dwt97_check(
    input int buffer,
    input int channel,
    input int band,
    input int data,
    input int fine
  );
  import "DPI-C" function int dwt97_seen(
    input int buffer,
    input int channel,
    input int band
  );
  import "DPI-C" function void dwt97_expected(
    input  int  buffer,
    input  int  channel,
    input  int  band,
    input  int  index,
    output int  data,
    output int  fine,
    output real value
  );
  import "DPI-C" function int dwt97_missing(input int buffer);
  import "DPI-C" function int dwt97_first_missing(input int buffer);
  import "DPI-C" function void dwt97_finish(
    input int buffer,
    input int accept
  );
  import "DPI-C" function real dwt97_worst(
    input int band,
    input int kind
  );
  import "DPI-C" function int dwt97_over_limit();
  import "DPI-C" function int dwt97_largest(input int band);
  import "DPI-C" function int dwt97_process_id();

  localparam int CHANNELS = 16;
  localparam int BANDS = 6;
  localparam int BAND_A5 = 5;
  localparam int WATCHDOG_CYCLES = 20000;
  // the last coefficient of a window is due by schedule frame W + 20, plus this many cycles
  localparam int DRAIN_FRAMES = 20;
  localparam longint PIPELINE_CYCLES = 32;

  // check flags from dwt97_check
  localparam int CHECK_INDEX = 1;
  localparam int CHECK_DATA = 2;
  localparam int CHECK_FINE = 4;
  localparam int CHECK_FLOAT = 8;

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
  logic scrub_tick = 1'b1;
  logic scrub_enable = 1'b1;
  bit scrub_sparse = 1'b0;
  bit upset_burst = 1'b0;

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

  logic init_busy;
  logic c97_valid;
  logic [3:0] c97_channel;
  logic [2:0] c97_band;
  logic [15:0] c97_data;
  logic [22:0] c97_fine;
  logic a5_valid;
  logic [15:0] a5_data;
  logic [22:0] a5_fine;
  logic c97_done;
  logic c97_ue;
  logic err_valid;
  logic err_ue;
  logic [5:0] err_mem;
  logic [15:0] err_addr;
  logic [2:0] err_ce_count;
  logic [2:0] err_ue_count;
  logic err_lost;

  // event clear as crs_top gives it, to the schedule and the engine in the same cycle, and the
  // readout stream cut from the clear as the cleared readout would be
  logic event_clear = 1'b0;
  logic readout_cut = 1'b0;
  longint clear_cycle = -1000;
  logic sched_abort;
  logic sched_tmr_fix;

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
      .tmr_fix(sched_tmr_fix)
  );

  logic ctl_abort;
  logic tmr_fix;
  int   aborts = 0;
  int   sched_aborts = 0;
  int   tmr_fixes = 0;
  int   control_reports = 0;

  always @(posedge clk) begin
    if (rst_n && ctl_abort) aborts++;
    if (rst_n && tmr_fix) tmr_fixes++;
    if (rst_n && (sched_abort || sched_tmr_fix)) sched_aborts++;
  end

  crs_dwt97 u_dwt97 (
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
      .scrub_en(scrub_enable),
      .scrub_tick(scrub_tick),
      .init_busy(init_busy),
      .c97_valid(c97_valid),
      .c97_channel(c97_channel),
      .c97_band(c97_band),
      .c97_data(c97_data),
      .c97_fine(c97_fine),
      .a5_valid(a5_valid),
      .a5_data(a5_data),
      .a5_fine(a5_fine),
      .c97_done(c97_done),
      .c97_ue(c97_ue),
      .err_valid(err_valid),
      .err_ue(err_ue),
      .err_mem(err_mem),
      .err_addr(err_addr),
      .err_ce_count(err_ce_count),
      .err_ue_count(err_ue_count),
      .err_lost(err_lost),
      .event_clear(event_clear),
      .ctl_abort(ctl_abort),
      .tmr_fix(tmr_fix)
  );

  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  int seed = 1;
  int errors = 0;
  int checks = 0;
  int event_total = 0;
  int events_started = 0;
  int events_done = 0;
  int events_completed = 0;
  int check_buffer = 0;
  int idle_cycles = 0;
  int hwm_burst = 0;
  int hwm_percent = 0;
  bit running = 1'b0;

  // per buffer: the event, its length, what was injected and what its output did
  int buffer_event[2];
  int buffer_w[2];
  bit buffer_ue[2];
  string event_name[2];
  longint slots_seen[2];
  longint last_coef_slots[2];
  longint last_coef_cycle[2];
  int mismatches[2];
  bit ue_counted[2];
  longint ue_first_cycle[2];
  int sched_buffer = 0;
  int sched_events = 0;
  longint drain_excess = -1000000;
  longint done_delay = 0;

  // upsets: 0 none, 1 single-bit flips, 2 double-bit flips
  int upset_mode = 0;
  int upsets = 0;
  int ce_total = 0;
  int ue_total = 0;
  int lost_total = 0;
  int count_cycles[8] = '{default: 0};
  int reports = 0;
  int ue_reports = 0;
  int flagged_events = 0;
  int ue_events = 0;
  int unflagged_events = 0;
  int ue_percent = 10;
  bit ue_since_done = 1'b0;
  int largest_depth = 0;
  real run_worst = 0.0;

  // written flag upsets: 0 none, 1 one flipped bit, 2 two flipped bits in one group of eight
  // flags and its five check bits, once per event while its slots run
  localparam int FLAG_GROUPS = 10;
  int flag_mode = 0;
  int flag_flips = 0;
  int flag_reports = 0;
  int flag_at[2];
  bit flag_done[2];
  bit flag_double[2];
  int flag_expected_addr[$];
  bit flag_expected_ue[$];

  // Control pipeline upsets: one bit of one copy of a stage's voted word (valid, step, output and
  // last bits and the parity bit) is flipped per event, in even events in the cycles after the
  // last slot and in odd events while the slots run. The vote must correct each with one tmr_fix
  // pulse, every done must follow the testbench's own copy of the valid and last pipelines, and
  // no coefficient, flag, report or abort may change.
  localparam int OUT_STAGE = 21;
  bit pipe_mode = 1'b0;
  int pipe_wait = -1;
  int pipe_flips = 0;
  int pipe_late_flips = 0;
  int pipe_stage_flips[OUT_STAGE+1] = '{default: 0};
  bit pipe_done[2];
  longint pipe_at[2];
  logic [OUT_STAGE:1] shadow_valid = '0;
  logic [OUT_STAGE:1] shadow_last = '0;
  logic pipe_in_valid = 1'b0;
  logic pipe_in_last = 1'b0;

  // level state upsets: one flipped bit of a queue head or tail per event, after the event's
  // last step and before its last slot, which changes no coefficient but must flag the event at
  // its c97_done and count one uncorrectable report of the level check
  bit level_mode = 1'b0;

  // Data flips: with +data_flip one bit (+data_bit, 20 by default) of the first lifting step's
  // delayed odd input, u_path.u_lift_a.base2_reg, is flipped once per event. The events take in
  // turn a step in mid-window, the event's last step, a drain cycle after the last step with no
  // step in that stage, and the event's first step. Only the event whose step held the flipped
  // value may differ from the reference, and a drain flip may change nothing.
  localparam int DATA_KINDS = 4;
  localparam int DATA_MID = 0;
  localparam int DATA_LAST = 1;
  localparam int DATA_DRAIN = 2;
  localparam int DATA_FIRST = 3;
  // base2_reg holds the operands of the slot whose step bit is at this stage
  localparam int DATA_STAGE = 4;
  bit data_mode = 1'b0;
  int data_bit = 20;
  int data_flips[DATA_KINDS] = '{default: 0};
  int data_changed[DATA_KINDS] = '{default: 0};
  int data_at[2];
  bit data_done[2];
  bit data_owned[2];
  int data_kind[2];

  // Control checks: with +ctl_upset one bit of a register under a check bit is flipped once per
  // event while its slots run. The engine must report it once as an uncorrectable word of memory
  // CRS_MEM_CTL_LIFT address 2 and raise ctl_abort once. The testbench clears the schedule and
  // the engine as the record writer does and cuts the readout, after which nothing may leave until
  // the next event, and checks the next events against the model. With +clear_mid the clear comes
  // without a flip and nothing may be reported.
  localparam int CTL_TARGETS = 10;
  bit ctl_mode = 1'b0;
  bit clear_mode = 1'b0;
  int ctl_flips = 0;
  int ctl_clears = 0;
  int ctl_aborted_events = 0;
  int ctl_target_flips[CTL_TARGETS] = '{default: 0};
  bit aborted[2];
  bit ctl_flipped[2];
  int ctl_at[2];
  int level_flips = 0;
  int level_flagged = 0;
  int level_reports = 0;
  bit level_due[2];
  bit level_flipped[2];
  int level_at[2];

  function automatic int rand_range(int low, int high);
    return low + int'($urandom % (high - low + 1));
  endfunction

  function automatic bit chance(int percent);
    return rand_range(0, 99) < percent;
  endfunction

  function automatic string pattern_name(int pattern);
    case (pattern)
      0: return "random";
      1: return "impulse";
      2: return "alternate";
      3: return "square";
      4: return "rails";
      5: return "worst";
      6: return "small";
      7: return "walk";
      default: return "unknown";
    endcase
  endfunction

  function automatic string band_name(int band);
    return band == BAND_A5 ? "A5" : $sformatf("D%0d", band + 1);
  endfunction

  function automatic void fail(string message);
    $error("%s", message);
    errors++;
  endfunction

  // reset in mid-traffic: the events in flight are abandoned and the bookkeeping restarts
  int reset_sample = -1;
  int reset_drain = -1;
  int resets = 0;
  int init_resets = 0;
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
    check_buffer = 0;
    sched_buffer = 0;
    sched_events = 0;
    resets++;
    ue_since_done = 1'b0;
    rst_n <= 1'b1;
    @(posedge clk);

    // now and then a second reset lands inside the init sweep
    if (chance(30)) begin
      repeat (rand_range(0, 12)) @(posedge clk);
      if (init_busy) begin
        init_resets++;
        rst_n <= 1'b0;
        repeat (rand_range(1, 3)) @(posedge clk);
        rst_n <= 1'b1;
        @(posedge clk);
      end
    end
    while (init_busy) @(posedge clk);
  endtask

  // every output is quiet from the second cycle of a reset
  always @(posedge clk) begin
    reset_past <= !rst_n;
    if (!rst_n && reset_past) begin
      checks++;
      if (slot_valid || c97_valid || a5_valid || c97_done || err_valid || err_ce_count != 0 ||
          err_ue_count != 0 || err_lost || !sched_idle)
        fail($sformatf(
             "output active in reset: slot %0d c97 %0d a5 %0d done %0d err %0d ce %0d ue %0d lost %0d idle %0d",
             slot_valid,
             c97_valid,
             a5_valid,
             c97_done,
             err_valid,
             err_ce_count,
             err_ue_count,
             err_lost,
             sched_idle
             ));
    end
  end

  // One window through the readout port, sample-major, with random gaps. A window of the early
  // plan is read with its full length and ended with rd_last and rd_ue at its last sample, and
  // its reference is the window cut to that sample's 32-frame group, with zeros after it.
  task automatic run_event(int index, int gap_percent, int hwm_pct, bit inject_ue);
    int buffer;
    int w;
    int full_w;
    int end_at;
    int ue_frame;
    int ue_channel;
    bit slot;
    buffer = events_started % 2;
    // a buffer is reused only after the event two back has finished
    while (events_done + 1 < events_started) @(posedge clk);
    // the readout starts nothing in the 32 cycles after a clear
    if (readout_cut) begin
      while (cycle < clear_cycle + 32) @(posedge clk);
      readout_cut = 1'b0;
    end
    w = dwt97_event_w(index);
    full_w = dwt97_event_full_w(index);
    end_at = dwt97_event_end(index);
    if (end_at >= 0) inject_ue = 1'b1;
    dwt97_begin(buffer, index);
    buffer_event[buffer] = index;
    buffer_w[buffer] = w;
    buffer_ue[buffer] = inject_ue;
    mismatches[buffer] = 0;
    ue_counted[buffer] = 1'b0;
    flag_at[buffer] = rand_range(2 * CHANNELS, (w - 2) * CHANNELS);
    flag_done[buffer] = 1'b0;
    flag_double[buffer] = 1'b0;
    pipe_done[buffer] = 1'b0;
    pipe_at[buffer] = rand_range(2 * CHANNELS, (w - 2) * CHANNELS);
    level_due[buffer] = 1'b0;
    level_flipped[buffer] = 1'b0;
    level_at[buffer] = rand_range((w + 30) * CHANNELS, (w + 70) * CHANNELS);
    data_kind[buffer] = index % DATA_KINDS;
    data_at[buffer] = data_kind[buffer] == DATA_DRAIN ? rand_range((w + 30) * CHANNELS, (w + 70) * CHANNELS) :
        rand_range(2 * CHANNELS, (w - 2) * CHANNELS);
    data_done[buffer] = 1'b0;
    data_owned[buffer] = 1'b0;
    aborted[buffer] = 1'b0;
    ctl_flipped[buffer] = 1'b0;
    ctl_at[buffer] = rand_range(2 * CHANNELS, (w + 60) * CHANNELS);
    last_coef_slots[buffer] = -1;
    event_name[buffer] = $sformatf(
        "event %0d w=%0d pattern=%s gaps=%0d%% hwm=%0d%%%s",
        index,
        w,
        pattern_name(
            dwt97_event_pattern(index)
        ),
        gap_percent,
        hwm_pct,
        end_at >= 0 ? $sformatf(
            " of %0d ended at frame %0d channel %0d", full_w, end_at / CHANNELS, end_at % CHANNELS) :
            inject_ue ? " slot_ue" : ""
    );
    events_started++;
    ue_frame = rand_range(0, w - 1);
    ue_channel = rand_range(0, CHANNELS - 1);
    slot = 1'($urandom);
    hwm_percent = hwm_pct;

    // the other slot carries an unrelated length
    slot_info[slot*`CRS_SLOT_W+`CRS_SLOT_W_LSB+:12] = 12'(full_w);
    slot_info[(1-slot)*`CRS_SLOT_W+`CRS_SLOT_W_LSB+:12] = 12'(rand_range(8, 64) * 32);

    for (int k = 0; k < w; k++) begin
      for (int c = 0; c < CHANNELS; c++) begin
        if (k * CHANNELS + c == reset_sample) begin
          reset_sample = -1;
          block_reset();
          return;
        end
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
        if (chance(1))
          slot_info[(1-slot)*`CRS_SLOT_W+`CRS_SLOT_W_LSB+:12] <= 12'(rand_range(0, 4095));
        rd_valid   <= 1'b1;
        rd_channel <= 4'(c);
        rd_frame   <= 11'(k);
        rd_sample  <= 14'(dwt97_sample(index, c, k));
        rd_first   <= (k == 0 && c == 0);
        rd_last    <= (k == w - 1 && c == CHANNELS - 1 && end_at < 0) || k * CHANNELS + c == end_at;
        rd_slot    <= slot;
        rd_ue      <= (inject_ue && end_at < 0 && k == ue_frame && c == ue_channel) ||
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

  // schedule slots per event, counted from the event's first slot
  always @(posedge clk) begin
    if (rst_n && slot_valid) begin
      if (slot_first) begin
        sched_buffer = sched_events % 2;
        sched_events++;
        slots_seen[sched_buffer] = 0;
      end
      slots_seen[sched_buffer]++;
    end
  end

  task automatic report_mismatch(int buffer, int channel, int band, int data, int fine, int flags);
    int  index;
    int  expected_data;
    int  expected_fine;
    real reference;
    index = dwt97_seen(buffer, channel, band) - 1;
    dwt97_expected(buffer, channel, band, index, expected_data, expected_fine, reference);
    if ((flags & CHECK_INDEX) != 0)
      fail($sformatf(
           "%s: channel %0d %s coefficient %0d is beyond the band or before c97_done, value %0d",
           event_name[buffer],
           channel,
           band_name(
               band
           ),
           index,
           data
           ));
    else if (flags == CHECK_FLOAT)
      fail($sformatf(
           "%s: channel %0d %s[%0d] is %0d, more than 2 LSB from the float64 value %0.3f",
           event_name[buffer],
           channel,
           band_name(
               band
           ),
           index,
           data,
           reference
           ));
    else
      fail($sformatf(
           "%s: channel %0d %s[%0d] expected %0d fine %0d (float %0.3f), seen %0d fine %0d",
           event_name[buffer],
           channel,
           band_name(
               band
           ),
           index,
           expected_data,
           expected_fine,
           reference,
           data,
           fine
           ));
  endtask

  task automatic check_coefficient(int channel, int band, int data, int fine);
    int flags;
    int buffer;
    buffer = check_buffer;
    flags  = dwt97_check(buffer, channel, band, data, fine);
    checks++;
    last_coef_slots[buffer] = slots_seen[buffer];
    last_coef_cycle[buffer] = cycle;
    if (flags != 0) begin
      mismatches[buffer]++;
      if ((upset_mode != 2 && !flag_double[buffer] && !data_owned[buffer]) || (flags & CHECK_INDEX) != 0)
        report_mismatch(buffer, channel, band, data, fine, flags);
    end
  endtask

  // end of an event at c97_done
  task automatic close_event();
    int buffer;
    int missing;
    int first;
    longint limit;
    buffer = check_buffer;
    checks += 4;
    missing = dwt97_missing(buffer);
    if (missing != 0) begin
      first = dwt97_first_missing(buffer);
      fail($sformatf(
           "%s: c97_done with %0d coefficients missing, first in channel %0d %s",
           event_name[buffer],
           missing,
           first / 8,
           band_name(
               first % 8
           )
           ));
    end
    if (c97_valid)
      fail($sformatf("%s: c97_done in the cycle of a coefficient", event_name[buffer]));

    // c97_ue: slot_ue always, a double flip whenever it was found or changed the output
    if (buffer_ue[buffer] && !c97_ue)
      fail($sformatf("%s: slot_ue was given and c97_done has no c97_ue", event_name[buffer]));
    if (level_due[buffer]) begin
      if (c97_ue) level_flagged++;
      else fail($sformatf("%s: the level state was flipped and c97_done has no c97_ue", event_name[buffer]));
    end
    if (!buffer_ue[buffer] && !flag_double[buffer] && !level_due[buffer] && upset_mode != 2 && c97_ue)
      fail($sformatf("%s: c97_ue without slot_ue or an uncorrectable word", event_name[buffer]));
    if (flag_double[buffer] && !c97_ue)
      fail($sformatf(
           "%s: a written flag group had two flipped bits and c97_done has no c97_ue",
           event_name[buffer]
           ));
    if (flag_mode != 0 && !flag_done[buffer])
      fail($sformatf("%s: no written flag was flipped in the event", event_name[buffer]));
    if (upset_mode == 2 && mismatches[buffer] != 0 && !c97_ue)
      fail($sformatf(
           "%s: %0d coefficients differ and c97_done has no c97_ue",
           event_name[buffer],
           mismatches[buffer]
           ));
    // with the scrubber off only the engine's own reads find a word, so the event must be flagged
    if (upset_mode == 2 && !scrub_enable && ue_counted[buffer] && !c97_ue)
      fail($sformatf(
           "%s: the engine read an uncorrectable word in cycle %0d and c97_done has no c97_ue",
           event_name[buffer],
           ue_first_cycle[buffer]
           ));

    // the scrubber can find a word after its last use, which need not flag the event
    if (upset_mode == 2 && scrub_enable && ue_counted[buffer] && !c97_ue) begin
      unflagged_events++;
      $display(
          "%s: uncorrectable word counted in cycle %0d, no c97_ue, last coefficient in cycle %0d",
          event_name[buffer], ue_first_cycle[buffer], last_coef_cycle[buffer]);
    end
    if (upset_mode == 2 && c97_ue && !buffer_ue[buffer] && !ue_since_done)
      fail($sformatf(
           "%s: c97_ue without slot_ue and with no uncorrectable word counted since the last c97_done",
           event_name[buffer]
           ));
    ue_since_done = 1'b0;
    if (mismatches[buffer] != 0 && c97_ue) flagged_events++;
    if (c97_ue) ue_events++;

    // drain by schedule frame W + 20
    if (last_coef_slots[buffer] >= 0) begin
      limit = longint'(CHANNELS) * (longint'(buffer_w[buffer]) + longint'(DRAIN_FRAMES) + 1);
      if (last_coef_slots[buffer] - limit > drain_excess)
        drain_excess = last_coef_slots[buffer] - limit;
      if (last_coef_slots[buffer] > limit + PIPELINE_CYCLES)
        fail($sformatf(
             "%s: last coefficient at schedule slot %0d, limit %0d (frame W + %0d plus %0d cycles)",
             event_name[buffer],
             last_coef_slots[buffer],
             limit + PIPELINE_CYCLES,
             DRAIN_FRAMES,
             PIPELINE_CYCLES
             ));
      if (cycle - last_coef_cycle[buffer] > done_delay)
        done_delay = cycle - last_coef_cycle[buffer];
    end

    if (data_mode && data_owned[buffer] && mismatches[buffer] != 0) data_changed[data_kind[buffer]]++;

    dwt97_finish(buffer, int'(mismatches[buffer] == 0));
    check_buffer = 1 - check_buffer;
    events_done++;
    events_completed++;
  endtask

  // output checks
  always @(posedge clk) begin
    int found;
    if (!rst_n) begin
      idle_cycles <= 0;
    end else begin
      idle_cycles <= (c97_valid || c97_done || rd_valid || slot_valid) ? 0 : idle_cycles + 1;
      if (c97_valid || a5_valid || c97_done) begin
        if (events_done >= events_started) begin
          fail($sformatf(
               "output with no event pending: c97 %0d a5 %0d done %0d channel %0d band %0d",
               c97_valid,
               a5_valid,
               c97_done,
               c97_channel,
               c97_band
               ));
        end else if (aborted[check_buffer]) begin
          if (c97_done) close_aborted_event();
        end else begin
          if (a5_valid && !(c97_valid && c97_band == 3'd4))
            fail($sformatf(
                 "%s: a5_valid without a D5 coefficient (c97 %0d band %0d)",
                 event_name[check_buffer],
                 c97_valid,
                 c97_band
                 ));
          if (c97_valid && c97_band == 3'd4 && !a5_valid)
            fail($sformatf(
                 "%s: D5 coefficient of channel %0d without a5_valid",
                 event_name[check_buffer],
                 c97_channel
                 ));
          if (c97_valid && c97_band > 3'd4)
            fail($sformatf("%s: c97_band %0d", event_name[check_buffer], c97_band));
          else if (c97_valid)
            check_coefficient(int'(c97_channel), int'(c97_band), int'($signed(c97_data)),
                              int'($signed(c97_fine)));
          if (a5_valid)
            check_coefficient(int'(c97_channel), BAND_A5, int'($signed(a5_data)), int'($signed(
                              a5_fine)));
          if (c97_done) close_event();
        end
      end

      // error port
      found = int'(err_ce_count) + int'(err_ue_count);
      count_cycles[found>7?7 : found]++;
      ce_total += int'(err_ce_count);
      ue_total += int'(err_ue_count);
      lost_total += int'(err_lost);
      if (err_ue_count != 0 && events_done < events_started && !ue_counted[check_buffer]) begin
        ue_counted[check_buffer] = 1'b1;
        ue_first_cycle[check_buffer] = cycle;
      end
      if (err_ue_count != 0) ue_since_done = 1'b1;
      if (upset_mode == 0 && flag_mode == 0 && !level_mode && !ctl_mode &&
          (err_valid || err_ce_count != 0 || err_ue_count != 0 || err_lost))
        fail($sformatf(
             "error port active without an upset: report %0d ce %0d ue %0d lost %0d",
             err_valid,
             err_ce_count,
             err_ue_count,
             err_lost
             ));
      if (upset_mode == 1 && (err_ue_count != 0 || (err_valid && err_ue)))
        fail($sformatf(
             "uncorrectable error after single flips only: count %0d report %0d mem %0d",
             err_ue_count,
             err_valid && err_ue,
             err_mem
             ));
      if (err_valid && err_ue && upset_mode == 2 && ue_reports < 50)
        $display(
            "cycle %0d: uncorrectable word reported, memory %0d address %0d, %0d of %0d events done",
            cycle,
            err_mem,
            err_addr,
            events_done,
            events_started
        );
      if (err_valid) begin
        reports++;
        if (err_ue) ue_reports++;
        checks++;
        // the address format of a memory ID shared by several arrays is not specified, so only
        // the ID is checked
        if (flag_mode != 0) check_flag_report();
        else if (ctl_mode) begin
          control_reports++;
          if (err_mem != `CRS_MEM_CTL_LIFT || err_addr != 16'd2 || !err_ue)
            fail($sformatf("pipeline check report memory %0d address %0d ue %0d", err_mem,
                           err_addr, err_ue));
        end else if (level_mode) begin
          level_reports++;
          if (err_mem != `CRS_MEM_DWT97_LEVELS || err_addr != 16'd0 || !err_ue)
            fail($sformatf("level check report memory %0d address %0d ue %0d", err_mem, err_addr,
                           err_ue));
        end else if (err_mem < `CRS_MEM_DWT97 || err_mem >= `CRS_MEM_RICE)
          fail($sformatf(
               "error report names memory %0d, outside the engine's %0d to %0d",
               err_mem,
               `CRS_MEM_DWT97,
               `CRS_MEM_RICE - 1
               ));
      end
      if (idle_cycles > WATCHDOG_CYCLES)
        $fatal(
            1,
            "watchdog: no progress for %0d cycles, %0d of %0d events done",
            idle_cycles,
            events_done,
            events_started
        );
    end
  end

  // a flag report names the flags' memory identifier and the flipped group, in flip order
  task automatic check_flag_report();
    flag_reports++;
    if (flag_expected_addr.size() == 0) begin
      fail($sformatf("flag report memory %0d address %0d UE %0d without a flip", err_mem, err_addr,
                     err_ue));
      return;
    end
    if (err_mem != `CRS_MEM_STG_DWT97_FLAGS || int'(err_addr) != flag_expected_addr[0] ||
        err_ue != flag_expected_ue[0])
      fail($sformatf(
           "flag report memory %0d address %0d UE %0d, expected memory %0d address %0d UE %0d",
           err_mem,
           err_addr,
           err_ue,
           `CRS_MEM_STG_DWT97_FLAGS,
           flag_expected_addr[0],
           flag_expected_ue[0]
           ));
    void'(flag_expected_addr.pop_front());
    void'(flag_expected_ue.pop_front());
  endtask

  // a flag bit is 0 to 7 of the group's flags or 8 to 12 of its check bits
  function automatic void flip_flag_bit(int group, int bit_index);
    if (bit_index < 8)
      u_dwt97.u_flags.written_reg[group*8+bit_index] = ~u_dwt97.u_flags.written_reg[group*8+bit_index];
    else
      u_dwt97.u_flags.written_check_reg[group*5+bit_index-8] = ~u_dwt97.u_flags.written_check_reg[group*5+bit_index-8];
  endfunction

  // the flip is made on the falling edge before a slot that is not the event's first, so that
  // the slot checks the flags before a context write can set the flipped flag again. Half the
  // flips take the set flag that the slot reads, so that a flag used before its correction
  // changes a coefficient, and half the other single flips take another set flag.
  always @(negedge clk) begin
    int buffer;
    int group;
    int first_bit;
    int second_bit;
    int set_flags[$];
    bit was_set;
    string note;
    int read_flag;
    buffer = sched_buffer;
    if (flag_mode != 0 && running && rst_n && slot_valid && !slot_first &&
        events_done < events_started && !flag_done[buffer] && slots_seen[buffer] >= flag_at[buffer]) begin
      read_flag = int'(u_dwt97.step_index) * CHANNELS + int'(slot_channel);
      for (int i = 0; i < FLAG_GROUPS * 8; i++) if (u_dwt97.u_flags.written_reg[i]) set_flags.push_back(i);
      if (u_dwt97.step && u_dwt97.u_flags.written_reg[read_flag] && chance(50)) begin
        group = read_flag / 8;
        first_bit = read_flag % 8;
      end else if (flag_mode == 1 && set_flags.size() != 0 && chance(50)) begin
        first_bit = set_flags[rand_range(0, set_flags.size() - 1)];
        group = first_bit / 8;
        first_bit = first_bit % 8;
      end else begin
        group = rand_range(0, FLAG_GROUPS - 1);
        first_bit = rand_range(0, 12);
      end
      was_set = first_bit < 8 && u_dwt97.u_flags.written_reg[group*8+first_bit];
      flip_flag_bit(group, first_bit);
      if (flag_mode == 2) begin
        second_bit = (first_bit + rand_range(1, 12)) % 13;
        flip_flag_bit(group, second_bit);
      end
      flag_expected_addr.push_back(group);
      flag_expected_ue.push_back(flag_mode == 2);
      flag_done[buffer] = 1'b1;
      flag_double[buffer] = (flag_mode == 2);
      flag_flips++;
      note = was_set ? (group * 8 + first_bit == read_flag ? " (the set flag the slot reads)" :
                        " (a set flag)") : "";
      if (flag_mode == 2) note = {note, $sformatf(" and bit %0d", second_bit)};
      $display("cycle %0d: %s: flag group %0d bit %0d%s flipped after %0d slots", cycle,
               event_name[buffer], group, first_bit, note, slots_seen[buffer]);
    end
  end

  function automatic bit levels_finished();
    for (int level = 0; level < 5; level++) if (u_dwt97.finish_reg[level*2+:2] != 2'd2) return 1'b0;
    return 1'b1;
  endfunction

  always @(negedge clk) begin
    int buffer;
    bit held;
    bit due;
    buffer = sched_buffer;
    held = u_dwt97.step_pipe[DATA_STAGE];
    if (data_mode && running && rst_n && events_done < events_started && !data_done[buffer] &&
        slots_seen[buffer] > 0) begin
      case (data_kind[buffer])
        DATA_MID: due = held && slots_seen[buffer] >= data_at[buffer];
        // the level state is final from the last step's frame end, so no later step can follow
        DATA_LAST: due = held && u_dwt97.step_pipe[DATA_STAGE-1:1] == '0 && levels_finished();
        DATA_DRAIN: due = !held && levels_finished() && slots_seen[buffer] >= data_at[buffer];
        default: due = held;
      endcase
      if (due) begin
        u_dwt97.u_path.u_lift_a.base2_reg[data_bit] = ~u_dwt97.u_path.u_lift_a.base2_reg[data_bit];
        data_done[buffer] = 1'b1;
        data_owned[buffer] = held;
        data_flips[data_kind[buffer]]++;
        $display("cycle %0d: %s: base2_reg bit %0d flipped after %0d slots, %s", cycle, event_name[buffer],
                 data_bit, slots_seen[buffer], held ? "holding a step of the event" : "holding no step");
      end
    end
  end

  always @(negedge clk) begin
    int buffer;
    int position;
    buffer = sched_buffer;
    if (level_mode && running && rst_n && slot_valid && !slot_first && !slot_last &&
        events_done < events_started && !level_flipped[buffer] &&
        slots_seen[buffer] >= level_at[buffer]) begin
      position = rand_range(0, 24);
      if (position < 10) u_dwt97.head_reg[position] = ~u_dwt97.head_reg[position];
      else u_dwt97.tail_reg[position-10] = ~u_dwt97.tail_reg[position-10];
      level_flipped[buffer] = 1'b1;
      level_due[buffer] = 1'b1;
      level_flips++;
    end
  end


  // An aborted event ends at its clear, which leaves the schedule without its last slot, or at a
  // c97_done that comes first. Its coefficients are not checked.
  task automatic close_aborted_event();
    dwt97_finish(check_buffer, 1);
    check_buffer = 1 - check_buffer;
    events_done++;
  endtask

  // flips one bit of register target; returns 0 when the register is not under its check now
  function automatic bit flip_control(input int target);
    int stage;
    int idx;
    case (target)
      0: u_dwt97.event_ue_reg ^= 1'b1;
      1: u_dwt97.level_error_reg ^= 1'b1;
      2: begin
        case (rand_range(0, 3))
          0: u_dwt97.flags_check_reg ^= 1'b1;
          1: u_dwt97.s2_check_reg ^= 1'b1;
          2: u_dwt97.s1_check_reg ^= 1'b1;
          default: u_dwt97.u_flags.counted_check_reg ^= 1'b1;
        endcase
      end
      3: begin
        idx = rand_range(0, 7);
        u_dwt97.queue_write_reg[idx] = ~u_dwt97.queue_write_reg[idx];
      end
      4: begin
        case (rand_range(0, 7))
          0: begin
            idx = rand_range(0, 2);
            u_dwt97.s2_index_reg[idx] = ~u_dwt97.s2_index_reg[idx];
          end
          1: begin
            idx = rand_range(0, 3);
            u_dwt97.s2_channel_reg[idx] = ~u_dwt97.s2_channel_reg[idx];
          end
          2: begin
            idx = rand_range(0, 4);
            u_dwt97.s2_mode_reg[idx] = ~u_dwt97.s2_mode_reg[idx];
          end
          3: begin
            idx = rand_range(0, 2);
            u_dwt97.s2_push_reg[idx] = ~u_dwt97.s2_push_reg[idx];
          end
          4: u_dwt97.s2_first_reg ^= 1'b1;
          5: u_dwt97.s2_fetch_reg ^= 1'b1;
          6: u_dwt97.s2_context_reg ^= 1'b1;
          default: u_dwt97.s2_ue_reg ^= 1'b1;
        endcase
      end
      5: begin
        // a stage of the context write fields, checked when its step writes
        for (int k = 0; k < 12; k++) begin
          stage = (k + rand_range(0, 11)) % 12;
          if (u_dwt97.step_pipe[3+stage]) begin
            idx = rand_range(52, 59);
            u_dwt97.u_to_write.stage_reg[stage][idx] = ~u_dwt97.u_to_write.stage_reg[stage][idx];
            return 1'b1;
          end
        end
        return 1'b0;
      end
      6: begin
        // a stage of the output fields, checked when its slot leaves
        for (int k = 0; k < 18; k++) begin
          stage = (k + rand_range(0, 17)) % 18;
          if (u_dwt97.valid_pipe[3+stage]) begin
            idx = rand_range(0, 11);
            u_dwt97.u_to_out.stage_reg[stage][idx] = ~u_dwt97.u_to_out.stage_reg[stage][idx];
            return 1'b1;
          end
        end
        return 1'b0;
      end
      7: begin
        if (!u_dwt97.valid_pipe[OUT_STAGE]) return 1'b0;
        case (rand_range(0, 3))
          0: begin
            idx = rand_range(0, 2);
            u_dwt97.o_index_reg[idx] = ~u_dwt97.o_index_reg[idx];
          end
          1: begin
            idx = rand_range(0, 3);
            u_dwt97.o_channel_reg[idx] = ~u_dwt97.o_channel_reg[idx];
          end
          2: begin
            idx = rand_range(1, 2);
            u_dwt97.o_slot_reg[idx] = ~u_dwt97.o_slot_reg[idx];
          end
          default: u_dwt97.o_event_ue_reg ^= 1'b1;
        endcase
      end
      8: u_dwt97.u_flags.flag_ue_counted_reg ^= 1'b1;
      default: begin
        // a stage 1 field, checked when it reaches stage 2 in the next cycle
        case (rand_range(0, 7))
          0: begin
            idx = rand_range(0, 2);
            u_dwt97.s1_index_reg[idx] = ~u_dwt97.s1_index_reg[idx];
          end
          1: begin
            idx = rand_range(0, 3);
            u_dwt97.s1_channel_reg[idx] = ~u_dwt97.s1_channel_reg[idx];
          end
          2: begin
            idx = rand_range(0, 4);
            u_dwt97.s1_mode_reg[idx] = ~u_dwt97.s1_mode_reg[idx];
          end
          3: begin
            idx = rand_range(0, 2);
            u_dwt97.s1_push_reg[idx] = ~u_dwt97.s1_push_reg[idx];
          end
          4: u_dwt97.s1_first_reg ^= 1'b1;
          5: u_dwt97.s1_fetch_reg ^= 1'b1;
          6: u_dwt97.s1_context_reg ^= 1'b1;
          default: u_dwt97.s1_ue_reg ^= 1'b1;
        endcase
      end
    endcase
    return 1'b1;
  endfunction

  always @(negedge clk) begin
    int buffer;
    int target;
    int aborts_before;
    int waited;
    buffer = sched_buffer;
    if ((ctl_mode || clear_mode) && running && rst_n && slot_valid && !slot_first &&
        events_done < events_started && !ctl_flipped[buffer] && !aborted[check_buffer] &&
        buffer_event[buffer] % 2 == 0 &&
        check_buffer == buffer && slots_seen[buffer] >= ctl_at[buffer]) begin
      ctl_flipped[buffer] = 1'b1;
      u_dwt97.u_checker.control_upset = 1'b1;
      aborts_before = aborts;
      // A flip at the output stage relabels the coefficient leaving in that cycle, and the abort
      // follows a cycle later, so the event's outputs are not compared from the flip on. In
      // crs_top they reach only the event that the clear ends.
      aborted[buffer] = 1'b1;
      if (ctl_mode) begin
        target = ctl_flips % CTL_TARGETS;
        if (flip_control(target)) begin
          ctl_flips++;
          ctl_target_flips[target]++;
        end else begin
          target = 0;
          void'(flip_control(0));
          ctl_flips++;
          ctl_target_flips[0]++;
        end
        // a stage of a pipeline is checked when it leaves, at most 21 cycles on
        waited = 0;
        do begin
          @(posedge clk);
          @(negedge clk);
          waited++;
        end while (!ctl_abort && waited < OUT_STAGE + 2);
        $display("cycle %0d: %s: control register %0d flipped, ctl_abort after %0d cycles", cycle,
                 event_name[buffer], target, waited);
        checks++;
        if (!ctl_abort) fail($sformatf("cycle %0d: flip of control register %0d gave no ctl_abort", cycle, target));
      end
      ctl_aborted_events++;
      event_clear = 1'b1;
      readout_cut = 1'b1;
      clear_cycle = cycle;
      @(negedge clk);
      event_clear = 1'b0;
      ctl_clears++;
      if (events_done < events_started && check_buffer == buffer) close_aborted_event();
    end
    if (slot_valid && slot_first) u_dwt97.u_checker.control_upset = 1'b0;
  end


  // With +tmr_upset=1 one bit, with +tmr_upset=2 two bits, of the copies of one TMR word (the
  // failure word, the level check's report and the written-flag report words, in turn) are
  // flipped every few thousand cycles while events run. The vote must correct each with one
  // tmr_fix pulse, with no report and no abort.
  int tmr_upset = 0;
  int tmr_flips = 0;
  localparam int TMR_TARGETS = 4;

  `define CRS_TB_FLIP_WORD(word_path) \
    case (copy) \
      0: word_path.g_copy[0].u_copy.word_reg[bit_index] = ~word_path.g_copy[0].u_copy.word_reg[bit_index]; \
      1: word_path.g_copy[1].u_copy.word_reg[bit_index] = ~word_path.g_copy[1].u_copy.word_reg[bit_index]; \
      default: word_path.g_copy[2].u_copy.word_reg[bit_index] = ~word_path.g_copy[2].u_copy.word_reg[bit_index]; \
    endcase

  task automatic flip_fail_copy(input int target, input int copy, input int bit_index);
    case (target)
      0: `CRS_TB_FLIP_WORD(u_dwt97.u_fail)
      1: `CRS_TB_FLIP_WORD(u_dwt97.u_level_fail)
      2: `CRS_TB_FLIP_WORD(u_dwt97.u_flags.u_report)
      default: `CRS_TB_FLIP_WORD(u_dwt97.u_flags.u_unlogged)
    endcase
  endtask

  // data and parity bits of each word
  function automatic int tmr_width(input int target);
    case (target)
      0, 1: return 2;
      2: return 3;
      default: return FLAG_GROUPS + 1;
    endcase
  endfunction

  initial begin
    int copy;
    int bit_index;
    int target;
    int width;
    if (!$value$plusargs("tmr_upset=%d", tmr_upset)) tmr_upset = 0;
    if (tmr_upset != 0) begin
      forever begin
        repeat (rand_range(2000, 6000)) @(negedge clk);
        if (running && rst_n) begin
          target = tmr_flips % TMR_TARGETS;
          width = tmr_width(target);
          copy = rand_range(0, 2);
          bit_index = rand_range(0, width - 1);
          flip_fail_copy(target, copy, bit_index);
          if (tmr_upset == 2) begin
            if (rand_range(0, 1) == 0)
              flip_fail_copy(target, copy, (bit_index + rand_range(1, width - 1)) % width);
            else flip_fail_copy(target, (copy + rand_range(1, 2)) % 3, bit_index);
          end
          tmr_flips++;
        end
      end
    end
  end

  // one bit of one copy of a stage's word, the parity bit included
  task automatic flip_pipe_copy(input int stage, input int copy, input int bit_index);
    case (stage)
      1: `CRS_TB_FLIP_WORD(u_dwt97.g_pipe[1].u_stage)
      2: `CRS_TB_FLIP_WORD(u_dwt97.g_pipe[2].u_stage)
      3: `CRS_TB_FLIP_WORD(u_dwt97.g_pipe[3].u_stage)
      4: `CRS_TB_FLIP_WORD(u_dwt97.g_pipe[4].u_stage)
      5: `CRS_TB_FLIP_WORD(u_dwt97.g_pipe[5].u_stage)
      6: `CRS_TB_FLIP_WORD(u_dwt97.g_pipe[6].u_stage)
      7: `CRS_TB_FLIP_WORD(u_dwt97.g_pipe[7].u_stage)
      8: `CRS_TB_FLIP_WORD(u_dwt97.g_pipe[8].u_stage)
      9: `CRS_TB_FLIP_WORD(u_dwt97.g_pipe[9].u_stage)
      10: `CRS_TB_FLIP_WORD(u_dwt97.g_pipe[10].u_stage)
      11: `CRS_TB_FLIP_WORD(u_dwt97.g_pipe[11].u_stage)
      12: `CRS_TB_FLIP_WORD(u_dwt97.g_pipe[12].u_stage)
      13: `CRS_TB_FLIP_WORD(u_dwt97.g_pipe[13].u_stage)
      14: `CRS_TB_FLIP_WORD(u_dwt97.g_pipe[14].u_stage)
      15: `CRS_TB_FLIP_WORD(u_dwt97.g_pipe[15].u_stage)
      16: `CRS_TB_FLIP_WORD(u_dwt97.g_pipe[16].u_stage)
      17: `CRS_TB_FLIP_WORD(u_dwt97.g_pipe[17].u_stage)
      18: `CRS_TB_FLIP_WORD(u_dwt97.g_pipe[18].u_stage)
      19: `CRS_TB_FLIP_WORD(u_dwt97.g_pipe[19].u_stage)
      20: `CRS_TB_FLIP_WORD(u_dwt97.g_pipe[20].u_stage)
      default: `CRS_TB_FLIP_WORD(u_dwt97.g_pipe[21].u_stage)
    endcase
  endtask

  task automatic flip_pipe(input int buffer, input bit late);
    int stage;
    int copy;
    int bit_index;
    stage = rand_range(1, OUT_STAGE);
    copy = rand_range(0, 2);
    bit_index = rand_range(0, 4);
    flip_pipe_copy(stage, copy, bit_index);
    pipe_done[buffer] = 1'b1;
    pipe_flips++;
    pipe_stage_flips[stage]++;
    if (late) pipe_late_flips++;
    $display("cycle %0d: %s: pipeline stage %0d copy %0d bit %0d flipped %s", cycle, event_name[buffer],
             stage, copy, bit_index, late ? "after the last slot" : "while the slots run");
  endtask

  // The copy shifts on the falling edge, so it then matches the engine's registers.
  always @(posedge clk) begin
    pipe_in_valid <= rst_n && slot_valid;
    pipe_in_last  <= rst_n && slot_valid && slot_last;
  end

  always @(negedge clk) begin
    int buffer;
    if (!rst_n || event_clear) begin
      shadow_valid = '0;
      shadow_last  = '0;
    end else begin
      shadow_valid = {shadow_valid[OUT_STAGE-1:1], pipe_in_valid};
      shadow_last  = {shadow_last[OUT_STAGE-1:1], pipe_in_last};
    end
    if (pipe_mode && running && rst_n && events_done < events_started) begin
      buffer = check_buffer;
      if (pipe_in_last && buffer_event[buffer] % 2 == 0 && !pipe_done[buffer])
        pipe_wait = rand_range(0, OUT_STAGE - 2);
      if (pipe_wait == 0) flip_pipe(buffer, 1'b1);
      if (pipe_wait >= 0) pipe_wait--;
      buffer = sched_buffer;
      if (slot_valid && !slot_last && buffer_event[buffer] % 2 == 1 && !pipe_done[buffer] &&
          slots_seen[buffer] >= pipe_at[buffer])
        flip_pipe(buffer, 1'b0);
    end
  end

  // every done must follow the copy
  always @(posedge clk) begin
    if (pipe_mode && rst_n) begin
      checks++;
      if (c97_done != (shadow_valid[OUT_STAGE] && shadow_last[OUT_STAGE]))
        fail($sformatf("cycle %0d: c97_done %0d, the copy of the valid and last pipelines gives %0d",
                       cycle, c97_done, shadow_valid[OUT_STAGE] && shadow_last[OUT_STAGE]));
    end
  end

  // bit flips in the engine's flop arrays while events run
  int engine_rams[$];

  task automatic find_rams();
    string path;
    int wrappers = 0;
    for (int i = 0; i < tb_dwt97_pkg::ram_path.size(); i++) begin
      path = tb_dwt97_pkg::ram_path[i];
      for (int p = 0; p + 8 <= path.len(); p++)
      if (path.substr(p, p + 7) == ".u_dwt97") begin
        engine_rams.push_back(i);
        if (tb_dwt97_pkg::ram_depth[i] > largest_depth) largest_depth = tb_dwt97_pkg::ram_depth[i];
        $display("flop array %0d x %0d at %s", tb_dwt97_pkg::ram_depth[i],
                 tb_dwt97_pkg::ram_width[i], path);
        break;
      end
    end
    // every memory wrapper of the engine must hold a flop array that the upsets reach
    foreach (tb_dwt97_pkg::wrapper_path[i]) begin
      $display("memory wrapper %s", tb_dwt97_pkg::wrapper_path[i]);
      if (tb_dwt97_pkg::wrapper_path[i].substr(0, 15) == "tb_dwt97.u_dwt97") wrappers++;
    end
    checks++;
    if (wrappers != engine_rams.size())
      fail($sformatf(
           "%0d memory wrappers under the engine but %0d flop arrays", wrappers, engine_rams.size()
           ));
    checks++;
    if (engine_rams.size() == 0)
      fail("no flop array found under the engine, so no upset can be made");
  endtask

  task automatic flip_word(int ram, int word);
    int first_bit;
    int second_bit;
    if (tb_dwt97_pkg::flipped.exists(ram * 65536 + word)) return;
    first_bit  = rand_range(0, tb_dwt97_pkg::ram_width[ram] - 1);
    second_bit = first_bit;
    while (second_bit == first_bit) second_bit = rand_range(0, tb_dwt97_pkg::ram_width[ram] - 1);
    tb_dwt97_pkg::request_word = word;
    tb_dwt97_pkg::request_bits[0] = first_bit;
    tb_dwt97_pkg::request_bits[1] = second_bit;
    tb_dwt97_pkg::request_count = upset_mode;
    tb_dwt97_pkg::request_ram = ram;
    while (tb_dwt97_pkg::request_ram != -1) @(posedge clk);
    upsets++;
    if (upset_mode == 2)
      $display(
          "cycle %0d: word %0d of %s, bits %0d and %0d flipped",
          cycle,
          word,
          tb_dwt97_pkg::ram_path[ram],
          first_bit,
          second_bit
      );
  endtask

  // with +upset_burst the same word index is flipped in several arrays on successive cycles, so
  // that errors meet in the unit's report queue
  initial begin
    int word;
    int count;
    int order [$];
    wait (rst_n);
    forever begin
      // double flips come sparser so that some events run clean between them
      if (upset_mode == 2) repeat (rand_range(2000, 30000)) @(posedge clk);
      else repeat (rand_range(200, 3000)) @(posedge clk);
      if (upset_mode != 0 && running && engine_rams.size() != 0) begin
        order = engine_rams;
        order.shuffle();
        count = upset_burst ? rand_range(2, order.size()) : 1;
        while (order.size() > count) void'(order.pop_back());
        word = rand_range(0, 31);
        foreach (order[i]) flip_word(order[i], word % tb_dwt97_pkg::ram_depth[order[i]]);
      end
    end
  end

  // sparse scrub ticks on request, otherwise a tick every cycle
  always @(posedge clk) scrub_tick <= !scrub_sparse || rand_range(0, 15) == 0;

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

  // stimulus from the NumPy generator into a folder of this run
  string folder;

  task automatic load_stimulus();
    string plan;
    string command;
    int part = 0;
    int parts = 1;
    int count = 8;
    if (!$value$plusargs("plan=%s", plan)) plan = "random";
    void'($value$plusargs("part=%d", part));
    void'($value$plusargs("parts=%d", parts));
    void'($value$plusargs("events=%d", count));
    if (!$value$plusargs("work=%s", folder))
      folder = $sformatf(
          "build/unit_dwt97/%s_%0d_%0d_seed%0d_%0d", plan, part, parts, seed, dwt97_process_id()
      );
    command = $sformatf(
        "python3 dv/unit/dwt97/dwt97_stim.py --plan %s --seed %0d --part %0d --parts %0d --events %0d --out %s/events.bin > %s/stim.log 2>&1",
        plan,
        seed,
        part,
        parts,
        count,
        folder,
        folder
    );
    void'($system($sformatf("rm -rf %s && mkdir -p %s", folder, folder)));
    if ($system(command) != 0) $fatal(1, "stimulus generator failed: %s", command);
    void'($system($sformatf("cat %s/stim.log", folder)));
    event_total = dwt97_load({folder, "/events.bin"});
    if (event_total <= 0) $fatal(1, "no usable stimulus and float reference in %s", folder);
    $display("%0d windows from %s/events.bin (plan %s)", event_total, folder, plan);
  endtask

  // test sequence
  initial begin
    int gaps;
    int hwm;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("upset=%d", upset_mode)) upset_mode = 0;
    void'($value$plusargs("flag_upset=%d", flag_mode));
    void'($value$plusargs("ue_percent=%d", ue_percent));
    scrub_sparse = $test$plusargs("scrub_sparse");
    upset_burst  = $test$plusargs("upset_burst");
    pipe_mode    = $test$plusargs("pipe_upset");
    level_mode   = $test$plusargs("level_upset");
    ctl_mode     = $test$plusargs("ctl_upset");
    data_mode    = $test$plusargs("data_flip");
    void'($value$plusargs("data_bit=%d", data_bit));
    clear_mode   = $test$plusargs("clear_mid");
    scrub_enable = !$test$plusargs("scrub_off");
    void'($urandom(seed));
    load_stimulus();
    find_rams();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    while (init_busy) @(posedge clk);
    running = 1'b1;

    // the first window starts in the first cycle after the init sweep
    for (int i = 0; i < event_total; i++) begin
      if ($test$plusargs("reset_mid")) begin
        if (i % 3 == 1) reset_sample = rand_range(0, dwt97_event_w(i) * CHANNELS - 1);
        if (i % 3 == 2) reset_drain = rand_range(1, 900);
      end
      if (i == 0 || $test$plusargs("dense")) begin
        gaps = 0;
        hwm  = 0;
      end else begin
        gaps = (rand_range(0, 2) == 0) ? 0 : rand_range(1, 40);
        hwm  = (rand_range(0, 2) == 0) ? 0 : rand_range(1, 50);
      end
      if (i > 0) begin
        if ($test$plusargs("dense") || rand_range(0, 1) != 0) wait_idle(0);
        else wait_idle(rand_range(1, 60));
      end
      run_event(i, gaps, hwm, i > 0 && (i % 5 == 4 || chance(ue_percent)));
    end

    // wait for the last coefficients and let the error queue empty
    while (events_done < events_started) @(posedge clk);
    reset_drain = -1;
    wait_idle(200);
    running = 1'b0;

    // with the engine idle the scrubber corrects every single flip left in the arrays
    if (upset_mode == 1 && scrub_enable) begin
      while (tb_dwt97_pkg::request_ram != -1) @(posedge clk);
      repeat (40 * largest_depth + 1000) @(posedge clk);
      checks++;
      if (tb_dwt97_pkg::flipped.size() != 0)
        fail($sformatf(
             "%0d flipped words are still in the arrays after %0d idle cycles",
             tb_dwt97_pkg::flipped.size(),
             40 * largest_depth + 1000
             ));
    end

    $display(
        "last coefficient at most %0d schedule slots after frame W + %0d ends, c97_done at most %0d cycles after it",
        drain_excess, DRAIN_FRAMES, done_delay);
    $display("worst error against float64 in LSB, integer output:");
    for (int b = 0; b < BANDS; b++) begin
      $display("  %s %0.4f (fine copy %0.4f, reference model %0.4f), largest magnitude %0d",
               band_name(b), dwt97_worst(b, 0), dwt97_worst(b, 1), dwt97_worst(b, 2),
               dwt97_largest(b));
    end
    for (int b = 0; b < BANDS; b++)
    if (dwt97_worst(b, 0) > run_worst) run_worst = dwt97_worst(b, 0);
    $display("worst error over the run %0.4f LSB, limit 2", run_worst);
    checks++;
    if (run_worst > 2.0 || dwt97_over_limit() != 0)
      fail($sformatf(
           "%0d coefficients beyond 2 LSB of the float64 reference, worst %0.4f",
           dwt97_over_limit(),
           run_worst
           ));

    checks++;
    $display("events completed %0d of %0d windows", events_completed, event_total);
    if (events_completed == 0) fail("no event completed");
    if ($test$plusargs("reset_mid")) begin
      $display("resets in mid-traffic %0d, of them followed by a reset in the init sweep %0d",
               resets, init_resets);
      checks++;
      if (resets == 0) fail("no reset was applied");
    end
    // each flag flip counts once and leaves one report, the event of a double flip flagged
    if (flag_mode != 0) begin
      $display("flag flips %0d, counted corrected %0d, uncorrectable %0d, reports %0d, lost %0d",
               flag_flips, ce_total, ue_total, flag_reports, lost_total);
      checks += 4;
      if (flag_flips == 0) fail("no written flag was flipped");
      if (ce_total != (flag_mode == 1 ? flag_flips : 0) || ue_total != (flag_mode == 2 ? flag_flips : 0))
        fail($sformatf("%0d flag flips of %0d bits counted as %0d corrected and %0d uncorrectable",
                       flag_flips, flag_mode, ce_total, ue_total));
      if (flag_reports != flag_flips || flag_expected_addr.size() != 0)
        fail($sformatf("%0d flag flips and %0d reports, %0d flips not reported", flag_flips,
                       flag_reports, flag_expected_addr.size()));
      if (lost_total != 0) fail($sformatf("err_lost pulsed %0d times", lost_total));
    end

    // every flip of the failure word is corrected once, and nothing else is
    checks++;
    if (tmr_fixes != tmr_flips + pipe_flips || (tmr_upset != 0 && tmr_flips < TMR_TARGETS))
      fail($sformatf("%0d flips of the TMR words gave %0d tmr_fix pulses", tmr_flips + pipe_flips,
                     tmr_fixes));
    if (tmr_upset != 0) $display("TMR word flips %0d of %0d bits, tmr_fix pulses %0d", tmr_flips, tmr_upset, tmr_fixes);

    // only the control checks abort, and nothing here upsets the schedule
    checks++;
    if (!ctl_mode && aborts != 0)
      fail($sformatf("ctl_abort pulsed %0d times without a control flip", aborts));
    if (sched_aborts != 0)
      fail($sformatf("the schedule raised ctl_abort or tmr_fix in %0d cycles without an upset", sched_aborts));

    if (ctl_mode || clear_mode) begin
      $display("control flips %0d, reports %0d, counted uncorrectable %0d, ctl_abort pulses %0d, clears %0d, aborted events %0d, by register %p",
               ctl_flips, control_reports, ue_total, aborts, ctl_clears, ctl_aborted_events,
               ctl_target_flips);
      checks += 2;
      if (ctl_flips != control_reports || ctl_flips != ue_total || ctl_flips != aborts ||
          ce_total != 0 || ctl_clears != ctl_aborted_events || ctl_clears == 0)
        fail($sformatf("%0d control flips: %0d reports, %0d uncorrectable, %0d aborts, %0d clears",
                       ctl_flips, control_reports, ue_total, aborts, ctl_clears));
      if (events_completed == 0) fail("no event completed after a clear");
      if (ctl_mode)
        for (int t = 0; t < CTL_TARGETS; t++)
          if (ctl_target_flips[t] == 0) fail($sformatf("control register %0d never flipped", t));
    end

    // every event takes one flip, and a flip of a step in mid-window must reach its event
    if (data_mode) begin
      $display("data flips of bit %0d (mid-window, last step, drain, first step): %p, events changed %p",
               data_bit, data_flips, data_changed);
      checks += 2;
      if (data_flips.sum() != events_completed)
        fail($sformatf("%0d data flips in %0d events", data_flips.sum(), events_completed));
      if (data_changed[DATA_MID] == 0 || data_changed[DATA_DRAIN] != 0)
        fail("no mid-window flip changed its event, or a drain flip changed one");
    end

    if (level_mode) begin
      $display("level state flips %0d, flagged dones %0d, reports %0d, counted uncorrectable %0d",
               level_flips, level_flagged, level_reports, ue_total);
      checks++;
      if (level_flips == 0 || level_flips != events_completed || level_flagged != level_flips ||
          level_reports != level_flips || ue_total != level_flips || ce_total != 0)
        fail($sformatf(
             "level flips %0d in %0d events: %0d flagged, %0d reports, %0d counted uncorrectable, %0d corrected",
             level_flips, events_completed, level_flagged, level_reports, ue_total, ce_total));
    end

    // every event takes one flip, both kinds are seen, and none leaves a trace but its tmr_fix
    if (pipe_mode) begin
      $display("pipeline flips %0d, after a last slot %0d, by stage %p, tmr_fix pulses %0d",
               pipe_flips, pipe_late_flips, pipe_stage_flips, tmr_fixes);
      $display("pipeline reports %0d, counted corrected %0d, uncorrectable %0d, ctl_abort pulses %0d",
               reports, ce_total, ue_total, aborts);
      checks += 2;
      if (pipe_flips != events_completed)
        fail($sformatf("%0d pipeline flips in %0d events", pipe_flips, events_completed));
      if (pipe_late_flips == 0 || pipe_late_flips == pipe_flips)
        fail("the flips fell only after the last slots or only while the slots ran");
      if (reports != 0 || ce_total != 0 || ue_total != 0 || aborts != 0)
        fail($sformatf("%0d pipeline flips: %0d reports, %0d corrected, %0d uncorrectable, %0d aborts",
                       pipe_flips, reports, ce_total, ue_total, aborts));
    end

    if (upset_mode != 0) begin
      $display(
          "upsets %0d, counted corrected %0d, uncorrectable %0d, reports %0d (%0d uncorrectable), lost %0d, events with c97_ue %0d, of them with changed outputs %0d, events with an uncorrectable word counted and no c97_ue %0d",
          upsets, ce_total, ue_total, reports, ue_reports, lost_total, ue_events, flagged_events,
          unflagged_events);
      checks += 3;
      if (upsets == 0) fail("no upset was injected");
      if (upset_mode == 1 && ce_total == 0) fail("no single flip was counted");
      if (upset_mode == 2 && (ue_total == 0 || flagged_events == 0))
        fail("no double flip was counted and changed an output flagged with c97_ue");
      $display("cycles in which 1 to 7 words were counted: %0d %0d %0d %0d %0d %0d %0d",
               count_cycles[1], count_cycles[2], count_cycles[3], count_cycles[4], count_cycles[5],
               count_cycles[6], count_cycles[7]);
      if (ce_total + ue_total != reports + lost_total)
        fail($sformatf(
             "counted words %0d differ from reports %0d plus lost %0d",
             ce_total + ue_total,
             reports,
             lost_total
             ));
    end

    if (checks == 0) errors++;
    // the stimulus folder is kept only when the run failed
    if (errors == 0) void'($system($sformatf("rm -rf %s", folder)));
    if (errors == 0) $display("RESULT tb_dwt97 PASS checks=%0d", checks);
    else $display("RESULT tb_dwt97 FAIL errors=%0d", errors);
    $finish;
  end

endmodule
