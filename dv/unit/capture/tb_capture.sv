`include "crs_defs.vh"

module tb_capture;

  localparam int CHANNELS = 16;
  localparam int SLOT_W = `CRS_SLOT_W;
  localparam int HIST = 8192;
  localparam int RING_FRAMES = `CRS_RING_FRAMES;
  localparam int AGE_LIMIT = `CRS_AGE_LIMIT;
  localparam int DRAIN_MAX = `CRS_DRAIN_MAX;
  // a readout whose next frame reaches this age ends flagged, before the ring overwrites it
  localparam int AGE_RING_MAX = RING_FRAMES - 32;
  localparam int INIT_CYCLES = 2048;
  // capture waits this many cycles after the ring sweep, the front end's latency
  localparam int FE_LATENCY = 21;
  // the pause decision is taken from registered ages, a few frames of slack cover that
  localparam int AGE_SLACK = 3;
  localparam int START_LIMIT = 12;
  localparam int STALL_LIMIT = 20000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic fe_valid = 1'b0;
  logic [3:0] fe_channel = '0;
  logic [13:0] fe_sample = '0;
  logic fe_frame_start = 1'b0;
  logic [15:0] fe_end_mask = '1;
  logic [31:0] fe_seq = '0;
  logic wd_fire = 1'b0;
  logic trig_valid = 1'b0;
  logic trig_slot = 1'b0;
  logic [2*SLOT_W-1:0] slot_info = '0;
  logic pay_hwm = 1'b0;
  logic sched_idle = 1'b1;
  logic feat_ready = 1'b1;
  logic dwt_init_busy = 1'b1;
  logic rice_init_busy = 1'b1;
  logic rice_idle = 1'b1;
  logic desc_avail = 1'b1;
  logic scrub_en = 1'b0;
  logic scrub_tick = 1'b0;
  logic clear_force = 1'b0;
  logic abort_seen = 1'b0;
  logic guard_drop = 1'b0;
  logic guard_drop_slot = 1'b0;
  logic [1:0] slot_held = 2'b00;
  logic slot_oldest = 1'b0;
  logic [1:0] slot_reserved = 2'b00;
  wire event_clear = abort_seen | clear_force;
  wire ctl_abort;

  wire cap_ready;
  wire [31:0] cap_first_seq;
  wire ring_init_busy;
  wire ev_start;
  wire ev_drop;
  wire ev_slot;
  wire [1:0] drop_free;
  wire cnt_drop_desc;
  wire rd_valid;
  wire [3:0] rd_channel;
  wire [13:0] rd_sample;
  wire [10:0] rd_frame;
  wire rd_first;
  wire rd_last;
  wire rd_slot;
  wire rd_ue;
  wire rd_active;
  wire rd_pause;
  wire err_valid;
  wire err_ue;
  wire [5:0] err_mem;
  wire [15:0] err_addr;
  wire [2:0] err_ce_count;
  wire [2:0] err_ue_count;
  wire err_lost;
  wire tmr_fix;

  always #5 clk = ~clk;

  // the record writer's clear follows an abort by one cycle, from one register
  always @(posedge clk) abort_seen <= rst_n && ctl_abort;

  crs_capture u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .fe_valid(fe_valid),
      .fe_channel(fe_channel),
      .fe_sample(fe_sample),
      .fe_sample_alt(fe_sample),
      .fe_take_main(4'd0),
      .fe_take_alt(5'd0),
      .fe_take_alt_now(1'b0),
      .fe_frame_start(fe_frame_start),
      .fe_end_mask(fe_end_mask),
      .fe_seq(fe_seq),
      .wd_fire(wd_fire),
      .trig_valid(trig_valid),
      .trig_slot(trig_slot),
      .slot_info(slot_info),
      .pay_hwm(pay_hwm),
      .sched_idle(sched_idle),
      .feat_ready(feat_ready),
      .dwt_init_busy(dwt_init_busy),
      .rice_init_busy(rice_init_busy),
      .rice_idle(rice_idle),
      .desc_avail(desc_avail),
      .scrub_en(scrub_en),
      .scrub_tick(scrub_tick),
      .event_clear(event_clear),
      .guard_drop(guard_drop),
      .guard_drop_slot(guard_drop_slot),
      .slot_held(slot_held),
      .slot_oldest(slot_oldest),
      .slot_reserved(slot_reserved),
      .ctl_abort(ctl_abort),
      .cap_ready(cap_ready),
      .cap_first_seq(cap_first_seq),
      .ring_init_busy(ring_init_busy),
      .ev_start(ev_start),
      .ev_drop(ev_drop),
      .ev_slot(ev_slot),
      .drop_free(drop_free),
      .cnt_drop_desc(cnt_drop_desc),
      .rd_valid(rd_valid),
      .rd_channel(rd_channel),
      .rd_sample(rd_sample),
      .rd_frame(rd_frame),
      .rd_first(rd_first),
      .rd_last(rd_last),
      .rd_slot(rd_slot),
      .rd_ue(rd_ue),
      .rd_active(rd_active),
      .rd_pause(rd_pause),
      .err_valid(err_valid),
      .err_ue(err_ue),
      .err_mem(err_mem),
      .err_addr(err_addr),
      .err_ce_count(err_ce_count),
      .err_ue_count(err_ue_count),
      .err_lost(err_lost),
      .tmr_fix(tmr_fix)
  );

  int seed = 1;
  int checks = 0;
  int errors = 0;
  longint cycle = 0;

  string phase = "start";

  function automatic void fail(string text);
    errors++;
    $error("%s: %s", phase, text);
  endfunction

  function automatic void expect_equal(string what, longint seen, longint want);
    checks++;
    if (seen != want)
      fail($sformatf("%s: expected %0d (%h), seen %0d (%h)", what, want, want, seen, seen));
  endfunction

  // sequence order under wrap
  function automatic bit seq_less(bit [31:0] a, bit [31:0] b);
    bit [31:0] difference = a - b;
    return difference[31];
  endfunction

  // model of the ring contents
  // every frame holds a sample of every channel, a missing one repeats its previous sample
  logic [13:0] hist[HIST][CHANNELS];
  logic [13:0] last_val[CHANNELS];
  bit frame_open = 0;
  bit [31:0] cur_seq = 0;
  bit [15:0] cur_present = 0;
  // frames below written_seq are in the rings
  bit [31:0] written_seq = 0;
  bit model_cap_ready = 0;
  // cycles with the ring sweep done, counted at each edge
  int since_sweep = 0;
  bit [31:0] model_cap_first = 0;

  // slots and the readout queue in trigger order
  bit [31:0] last_trigger_seq = 0;
  bit any_trigger = 0;
  bit force_trigger = 0;
  bit slot_busy[2];
  bit [31:0] slot_ws[2];
  int slot_w[2];
  bit slot_padded[2];
  bit [31:0] slot_pad_seq[2];
  int queue[$];
  // slots taken but not yet pushed, as while the trigger waits for a threshold snapshot, in
  // trigger order, and the word of the next frame in whose cycle the oldest is pushed
  bit hold_push = 0;
  int unpushed[$];
  int push_word = -1;

  // control checks: reports and aborts due, the clear, guard drops and the flagged span after a
  // failed check of the writer's positions or the poison table
  int ctl_reports[$];
  int ctl_aborts_due = 0;
  bit ctl_armed = 0;
  longint clear_cycle = -1000;
  int clears_seen = 0;
  int cleared_readouts = 0;
  longint suspect_cycle = -1;
  bit [31:0] suspect_seq = 0;
  int suspect_flagged = 0;
  int guard_drop_due = -1;
  int guard_drops_seen = 0;

  function automatic int suspect_phase();
    bit [31:0] frames;
    if (suspect_cycle < 0) return 0;
    if (cycle - suspect_cycle <= 4) return 2;
    frames = cur_seq - suspect_seq;
    if (frames < 4100) return 1;
    if (frames <= 4110) return 2;
    suspect_cycle = -1;
    return 0;
  endfunction

  // the readout being checked
  bit rd_open = 0;
  int rd_slot_m = 0;
  int rd_k = 0;
  int rd_c = 0;
  longint conditions_since = -1;

  // planted upsets, keyed by macro and word address
  int flip_count[int];
  bit [31:0] flip_group_seq[int];
  bit flip_read[int];
  bit flip_reported[int];
  longint flip_retired[int];
  int upsets_read = 0;
  int flips_planted = 0;
  // register upsets: the words they may reach, by key and group sequence number
  bit [29:0] reg_suspect[int];
  int reg_flips = 0;
  int reg_flagged = 0;
  bit [11:0] ring_reports[8][$];
  int reports_ce = 0;
  int reports_ue = 0;

  // statistics
  int events = 0;
  int drops = 0;
  int samples = 0;
  int pauses_held = 0;
  int pads = 0;
  int late_pads = 0;
  int fills = 0;
  int resets = 0;
  int guard_overhead_max = -100000;
  // readouts ended because their next frame aged past the ring, start ages and drain pause checks
  int aged_ends = 0;
  int start_age_max = 0;
  int hold_checks = 0;
  int hold_paused = 0;
  longint turn_cycle = -1000;
  // a flipped copy of the queued slot may decide one pause of the running readout
  longint pause_waived = -1;

  // readouts ended by the guard: 0 responses of one macro held away, 1 position flip, 2 a
  // queued window that aged past the limit behind a held readout
  bit guard_armed = 0;
  int late_young = 0;
  bit late_due = 0;
  bit guard_after = 0;
  int guard_reports[$];
  int guard_aborts[3] = '{0, 0, 0};
  int guard_planted[3] = '{0, 0, 0};
  int guard_followed = 0;
  int tmr_flips = 0;
  int tmr_fixes = 0;

  // knobs
  int p_gap = 5;
  int p_missing = 0;
  int p_short = 0;
  int hwm_mode = 0;
  int p_desc_low = 0;
  int flip_mode = 0;
  int drain_max = 300;
  int p_tick = 6;
  bit storm = 0;
  int silent_channel = -1;
  // forced window fields and a fixed drain, -1 for random ones
  int force_w = -1;
  int force_p = -1;
  int drain_fixed = -1;
  // one-word frames carry only this channel
  int short_channel = -1;

  function automatic int word_key(int channel, bit [31:0] seq);
    return ((channel >> 1) << 11) | ((channel & 1) << 10) | int'(seq[11:2]);
  endfunction

  // A rewritten word is retired but kept for a while, since a report of a read made just before
  // the rewrite can still be queued.
  function automatic void retire_upset(int key);
    if (!flip_retired.exists(key)) flip_retired[key] = cycle;
  endfunction

  // a word read by the readout must have been reported by the time it is forgotten
  function automatic void purge_upset(int key);
    if (flip_read[key]) begin
      upsets_read++;
      checks++;
      if (!flip_reported.exists(key))
        fail($sformatf(
             "upset word %0d of macro %0d was read but never reported", key & 2047, key >> 11));
    end
    flip_count.delete(key);
    flip_group_seq.delete(key);
    flip_read.delete(key);
    if (flip_reported.exists(key)) flip_reported.delete(key);
    if (flip_retired.exists(key)) flip_retired.delete(key);
  endfunction

  // a new upset may reuse a word once its old one is forgotten
  function automatic bit word_free(int key);
    if (!flip_count.exists(key)) return 1;
    if (flip_retired.exists(key) && cycle - flip_retired[key] > 500) begin
      purge_upset(key);
      return 1;
    end
    return 0;
  endfunction

  function automatic void close_frame_model();
    for (int m = 0; m < CHANNELS; m++) begin
      if (!cur_present[m]) begin
        hist[cur_seq%HIST][m] = last_val[m];
        fills++;
      end
    end
    if (model_cap_ready && cur_seq[1:0] == 2'd3) begin
      written_seq = cur_seq + 1;
      // a rewritten word loses its planted upsets
      for (int m = 0; m < CHANNELS; m++) begin
        int key = word_key(m, cur_seq);
        if (flip_count.exists(key)) retire_upset(key);
      end
    end
  endfunction

  function automatic void model_reset();
    for (int m = 0; m < CHANNELS; m++) last_val[m] = 0;
    frame_open = 0;
    cur_present = 0;
    model_cap_ready = 0;
    for (int s = 0; s < 2; s++) begin
      slot_busy[s]   = 0;
      slot_padded[s] = 0;
    end
    queue.delete();
    unpushed.delete();
    push_word = -1;
    any_trigger = 0;
    rd_open = 0;
    conditions_since = -1;
    flip_count.delete();
    flip_group_seq.delete();
    flip_read.delete();
    flip_reported.delete();
    flip_retired.delete();
    for (int k = 0; k < 8; k++) ring_reports[k].delete();
  endfunction

  // front end and trigger stimulus
  task automatic drive_word(int channel, bit start, bit [15:0] end_mask);
    logic [13:0] sample = 14'($urandom);
    if ($urandom_range(99) < 3) sample = $urandom_range(1) ? 14'h2000 : 14'h1fff;
    fe_valid = 1;
    fe_channel = 4'(channel);
    fe_sample = sample;
    fe_frame_start = start;
    fe_end_mask = end_mask;
    fe_seq = cur_seq;
    hist[cur_seq%HIST][channel] = sample;
    last_val[channel] = sample;
    cur_present[channel] = 1;
  endtask

  task automatic idle_cycle();
    @(negedge clk);
    fe_valid = 0;
    fe_frame_start = 0;
    wd_fire = 0;
    trig_valid = 0;
    scrub_tick = ($urandom_range(99) < p_tick);
  endtask

  task automatic set_slot_info(int s);
    slot_info[s*SLOT_W+`CRS_SLOT_VALID] = slot_busy[s];
    slot_info[s*SLOT_W+`CRS_SLOT_CAPTURING] = slot_busy[s];
    slot_info[s*SLOT_W+`CRS_SLOT_WS_LSB+:32] = slot_ws[s];
    slot_info[s*SLOT_W+`CRS_SLOT_W_LSB+:12] = 12'(slot_w[s]);
  endtask

  // window fields that follow their push by a cycle
  bit info_late = 0;
  int info_late_slot = -1;
  longint info_late_cycle = 0;

  always @(negedge clk) begin
    if (info_late_slot >= 0 && cycle > info_late_cycle) begin
      set_slot_info(info_late_slot);
      info_late_slot = -1;
    end
  end

  // the trigger announces a slot once its snapshot is complete
  task automatic push_slot(int s);
    trig_valid = 1;
    trig_slot = s[0];
    queue.push_back(s);
  endtask

  // one frame of the ADC stream, words of the present channels in tag order
  task automatic send_frame(bit first_after_reset, int trigger_gap);
    bit [15:0] end_mask = first_after_reset ? 16'hffff : cur_present;
    bit [15:0] present;
    bit started = 0;
    if (frame_open) close_frame_model();
    cur_seq = first_after_reset ? cur_seq : cur_seq + 1;
    present = 16'hffff;
    if (short_channel >= 0) present = 16'(1 << short_channel);
    else if ($urandom_range(99) < p_short) present = 16'(1 << $urandom_range(15));
    else if (p_missing > 0)
      for (int m = 0; m < CHANNELS; m++) if ($urandom_range(99) < p_missing) present[m] = 0;
    if (silent_channel >= 0) present[silent_channel] = 0;
    present &= ~missing_once;
    missing_once = 0;
    if (present == 0) present[(silent_channel+1)%CHANNELS] = 1;
    cur_present = 0;
    frame_open  = 1;
    for (int m = 0; m < CHANNELS; m++) begin
      if (!present[m]) continue;
      // after reset the first word goes out in the first cycle
      if (!(first_after_reset && !started)) begin
        while ($urandom_range(99) < p_gap) idle_cycle();
        idle_cycle();
      end
      if (!started && !model_cap_ready && since_sweep >= FE_LATENCY) begin
        model_cap_ready = 1;
        model_cap_first = cur_seq;
        written_seq = cur_seq;
      end
      drive_word(m, !started, end_mask);
      // the trigger decision is taken in the word's cycle, as the real trigger would
      if (!started) maybe_trigger(trigger_gap);
      else if (push_word == 0 && unpushed.size() > 0) push_slot(unpushed.pop_front());
      if (push_word >= 0) push_word--;
      started = 1;
    end
  endtask


  task automatic maybe_trigger(int trigger_gap);
    int s;
    int p;
    int w;
    bit [31:0] t0;
    bit [31:0] ws;
    logic [SLOT_W-1:0] info_before;
    if (!model_cap_ready) return;
    if (!force_trigger) begin
      if (any_trigger && int'(cur_seq - last_trigger_seq) < trigger_gap) return;
      if ($urandom_range(99) >= 20) return;
    end
    if (!slot_busy[0]) s = 0;
    else if (!slot_busy[1]) s = 1;
    else return;
    p = 128 + $urandom_range(896);
    w = 256 + 32 * $urandom_range(56);
    if ($urandom_range(3) == 0) w = 2048;
    if (force_w > 0) w = force_w;
    if (force_p > 0) p = force_p;
    t0 = cur_seq - $urandom_range(3);
    ws = t0 - p;
    if (seq_less(ws, model_cap_first)) ws = model_cap_first;
    slot_busy[s] = 1;
    slot_ws[s] = ws;
    slot_w[s] = w;
    slot_padded[s] = 0;
    slot_info[s*SLOT_W+`CRS_SLOT_FLAGS_LSB+`CRS_SFLAG_WATCHDOG] = 1'b0;
    info_before = slot_info[s*SLOT_W+:SLOT_W];
    set_slot_info(s);
    // the fields may follow the push by a cycle, only while a readout runs so that no start
    // can take the old ones
    if (info_late && rd_open && rd_k + 16 < slot_w[rd_slot_m] && !hold_push) begin
      slot_info[s*SLOT_W+:SLOT_W] = info_before;
      info_late_slot = s;
      info_late_cycle = cycle;
    end
    force_trigger = 0;
    if (hold_push) unpushed.push_back(s);
    else push_slot(s);
    last_trigger_seq = t0;
    any_trigger = 1;
  endtask

  // the watchdog closes the open frame and pads every open window, a slot waiting for its push
  // as a queued one, and the trigger flags the waiting slots
  task automatic watchdog_close();
    wd_fire = 1;
    if (frame_open) begin
      close_frame_model();
      if (model_cap_ready) written_seq = cur_seq + 1;
      foreach (queue[i]) begin
        int s = queue[i];
        if (seq_less(cur_seq, slot_ws[s] + slot_w[s] - 1) && !slot_padded[s]) begin
          slot_padded[s]  = 1;
          slot_pad_seq[s] = cur_seq;
          pads++;
        end
      end
      foreach (unpushed[i]) begin
        int s = unpushed[i];
        slot_info[s*SLOT_W+`CRS_SLOT_FLAGS_LSB+`CRS_SFLAG_WATCHDOG] = 1'b1;
        if (seq_less(cur_seq, slot_ws[s] + slot_w[s] - 1)) begin
          slot_padded[s]  = 1;
          slot_pad_seq[s] = cur_seq;
          pads++;
          late_pads++;
        end
      end
      frame_open = 0;
    end
  endtask

  // the ADC stops and the watchdog fires
  task automatic watchdog_gap(int gap);
    repeat (gap) idle_cycle();
    idle_cycle();
    watchdog_close();
    repeat (gap) idle_cycle();
  endtask

  // record writer and downstream units
  int drain_left = 0;

  function automatic int drain_length();
    return (drain_fixed >= 0) ? drain_fixed : $urandom_range(drain_max);
  endfunction
  int free_delay[2] = '{-1, -1};

  always @(negedge clk) begin
    if (!rst_n) begin
      sched_idle = 1;
      feat_ready = 1;
      rice_idle = 1;
      drain_left = 0;
      free_delay[0] = -1;
      free_delay[1] = -1;
    end else begin
      // the lifting schedule's drain pauses under rd_pause
      if (drain_left > 0 && !rd_pause) drain_left--;
      sched_idle = !rd_active && drain_left == 0;
      feat_ready = !rd_active && drain_left < 10;
      rice_idle  = !rd_active && drain_left < 5;
      if (p_desc_low > 0 && $urandom_range(199) == 0)
        desc_avail = ($urandom_range(99) >= p_desc_low);
      else if (p_desc_low == 0) desc_avail = 1;
      case (hwm_mode)
        0: pay_hwm = 0;
        1: if ($urandom_range(15) == 0) pay_hwm = $urandom_range(1);
        2: if ($urandom_range(4999) == 0) pay_hwm = !pay_hwm;
        default: pay_hwm = 1;
      endcase
      for (int s = 0; s < 2; s++) begin
        if (free_delay[s] == 0) begin
          slot_busy[s] = 0;
          set_slot_info(s);
        end
        if (free_delay[s] >= 0) free_delay[s]--;
      end
    end
  end

  // the trigger's held slots in trigger order and the record writer's reservations, for the
  // readout queue's rebuild: a held slot is reserved from its readout's start to its free
  always @(negedge clk) begin
    bit waiting[2];
    waiting[0] = 0;
    waiting[1] = 0;
    foreach (queue[i]) if (!(i == 0 && rd_open)) waiting[queue[i]] = 1;
    foreach (unpushed[i]) waiting[unpushed[i]] = 1;
    for (int s = 0; s < 2; s++) begin
      slot_held[s] = slot_busy[s];
      slot_reserved[s] = slot_busy[s] && !waiting[s] && !(guard_drop_due == s);
    end
    slot_oldest = (queue.size() > 0) ? queue[0][0] : 1'b0;
  end

  // checks of every cycle
  int init_count = 0;
  bit init_seen_low = 0;
  bit expect_cap_ready = 0;
  bit [31:0] expect_cap_first = 0;
  // the cycle in which the trigger's copy of the first frame is flipped on purpose
  bit first_copy_flipped = 0;
  // pause verdict for the sample the design may send in this cycle, checked a cycle later
  bit sent_may_pause = 0;
  bit [31:0] sent_age = 0;
  bit [31:0] sent_queued_age = 0;
  int idle_run = 0;
  bit sent_must_run = 1;

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      init_count = 0;
      init_seen_low = 0;
      since_sweep = 0;
      expect_cap_ready = 0;
      sent_may_pause = 0;
    end else begin
      bit ready;
      bit want_start;
      bit [31:0] f;
      bit [31:0] age;
      bit padded_frame;
      int key;
      int s;

      // init sweep of the rings
      if (!init_seen_low) begin
        if (ring_init_busy) init_count++;
        else begin
          init_seen_low = 1;
          expect_equal("ring init sweep cycles", init_count, INIT_CYCLES);
        end
      end else begin
        checks++;
        if (ring_init_busy) fail("ring_init_busy rose again");
      end

      // capture starts with the first frame that starts FE_LATENCY cycles after the init sweep
      expect_equal("cap_ready", cap_ready, expect_cap_ready);
      if (expect_cap_ready && !first_copy_flipped)
        expect_equal("cap_first_seq", cap_first_seq, expect_cap_first);
      first_copy_flipped = 0;
      if (!expect_cap_ready && fe_valid && fe_frame_start && since_sweep >= FE_LATENCY) begin
        expect_cap_ready = 1;
        expect_cap_first = fe_seq;
      end
      if (!ring_init_busy) since_sweep++;

      expect_equal("rd_active", rd_active, rd_open || rd_valid);

      // readout start and drop
      ready = sched_idle && feat_ready && rice_idle && !dwt_init_busy && !rice_init_busy;
      want_start = !rd_open && queue.size() > 0 && ready && !rd_valid &&
          seq_less(slot_ws[queue[0]], written_seq) && !event_clear && !guard_drop &&
          cycle >= clear_cycle + 33;
      if (suspect_phase() != 0 && !want_start && !rd_open && queue.size() > 0) want_start = ev_start || ev_drop;
      checks++;
      if ((ev_start || ev_drop) && !want_start)
        fail($sformatf(
             "readout start or drop while not allowed (queue %0d ready %0d open %0d)",
             queue.size(),
             ready,
             rd_open
             ));
      if (ev_start && ev_drop) fail("ev_start and ev_drop together");
      if (want_start && !(ev_start || ev_drop)) begin
        if (conditions_since < 0) conditions_since = cycle;
        else if (cycle - conditions_since > START_LIMIT && suspect_phase() == 0)
          fail($sformatf(
               "readout of slot %0d not started %0d cycles after it could",
               queue[0],
               cycle - conditions_since
               ));
      end else conditions_since = -1;
      expect_equal("cnt_drop_desc", cnt_drop_desc, ev_drop || guard_drop_due >= 0);
      expect_equal("drop_free", drop_free, (ev_drop ? (ev_slot ? 2 : 1) : 0) |
                   (guard_drop_due >= 0 ? 1 << guard_drop_due : 0));
      if (guard_drop_due >= 0) begin
        foreach (queue[i]) if (queue[i] == guard_drop_due) begin
          queue.delete(i);
          break;
        end
        free_delay[guard_drop_due] = 0;
        guard_drops_seen++;
        guard_drop_due = -1;
      end
      checks++;
      if (ctl_abort) begin
        if (ctl_aborts_due == 0) fail("ctl_abort without a planted control upset");
        else ctl_aborts_due--;
      end
      if (ev_start || ev_drop) begin
        conditions_since = -1;
        s = queue[0];
        expect_equal("ev_slot", ev_slot, s);
        expect_equal("ev_start follows desc_avail", ev_start, desc_avail);
        if (ev_drop) begin
          void'(queue.pop_front());
          free_delay[s] = 0;
          drops++;
        end else begin
          bit [31:0] start_age;
          start_age = cur_seq - slot_ws[s];
          if (int'(start_age) > start_age_max) start_age_max = int'(start_age);
          checks++;
          if (!late_due && suspect_phase() == 0 && start_age >= AGE_LIMIT - 1 - AGE_SLACK)
            fail($sformatf("readout of slot %0d started with its first frame %0d frames old", s,
                           start_age));
          rd_open = 1;
          rd_slot_m = s;
          rd_k = 0;
          rd_c = 0;
          events++;
          // The window queued behind a held readout ends at its start when it has aged past the
          // limit. The held readout may end on its age while the queued window is still young
          // enough, and then that window is read as usual.
          if (s == copy_slot_due) begin
            ctl_armed = 1;
            copy_slot_due = -1;
          end
          if (late_due && start_age >= AGE_LIMIT - 1) begin
            guard_armed = 1;
            late_due = 0;
          end else if (late_due) begin
            foreach (guard_reports[i]) if (guard_reports[i] == 2) begin
              guard_reports.delete(i);
              break;
            end
            stage_pending_ue--;
            late_young++;
            late_due = 0;
          end
        end
      end

      // the pause rule: under pay_hwm a sample leaves only when pausing would let a frame age
      checks++;
      // the sample that ends a guarded readout leaves at once, paused or not
      if (rd_valid && sent_may_pause && cycle > pause_waived && !guard_armed)
        fail($sformatf(
             "sample sent under pay_hwm with the next frame at age %0d, queued age %0d (dut cur %0d fseq %0d queue %0d ws %0d k %0d slot %0d pad %0d/%0d)",
             sent_age,
             sent_queued_age,
             u_dut.cur_seq_reg,
             u_dut.u_readout.fseq_reg,
             u_dut.u_readout.queue_count,
             slot_ws[rd_slot_m],
             rd_k,
             rd_slot_m,
             slot_padded[rd_slot_m],
             slot_pad_seq[rd_slot_m]
             ));

      // readout stream
      checks++;
      if (rd_valid && !rd_open) fail("rd_valid without a readout");
      else if (rd_valid && ctl_armed) begin
        // samples after a control upset are not checked, the clear ends the readout
      end else if (rd_valid && guard_armed) begin
        // samples of a readout that an upset has misplaced are not checked, only its end
        s = rd_slot_m;
        if (rd_last) begin
          expect_equal("rd_ue of the sample that ends a guarded readout", rd_ue, 1);
          guard_armed = 0;
          guard_after = 1;
          rd_open = 0;
          void'(queue.pop_front());
          free_delay[s] = $urandom_range(400);
          drain_left = drain_length();
        end
      end else if (rd_valid && rd_last && rd_ue && !(rd_k == slot_w[rd_slot_m] - 1 && rd_c == 15) &&
                   int'(cur_seq - (slot_ws[rd_slot_m] + rd_k)) >= AGE_RING_MAX - AGE_SLACK) begin
        // the next frame has aged to the ring's depth, so the readout ends flagged and reports
        // the age
        s = rd_slot_m;
        guard_reports.push_back(2);
        stage_pending_ue++;
        aged_ends++;
        rd_open = 0;
        void'(queue.pop_front());
        free_delay[s] = $urandom_range(400);
        drain_left = drain_length();
      end else if (rd_valid) begin
        s = rd_slot_m;
        f = slot_ws[s] + rd_k;
        expect_equal("rd_slot", rd_slot, s);
        expect_equal("rd_channel", rd_channel, rd_c);
        expect_equal("rd_frame", rd_frame, rd_k);
        expect_equal("rd_first", rd_first, rd_k == 0 && rd_c == 0);
        expect_equal("rd_last", rd_last, rd_k == slot_w[s] - 1 && rd_c == 15);
        // padded frames repeat the sample of the closed frame from the word already held
        padded_frame = slot_padded[s] && seq_less(slot_pad_seq[s], f);
        if (padded_frame) f = slot_pad_seq[s];
        key = word_key(rd_c, f);
        age = cur_seq - f;
        checks++;
        if (suspect_phase() != 0) begin
          if (suspect_phase() == 1) begin
            expect_equal("rd_ue of a sample after a failed writer or table check", rd_ue, 1);
            suspect_flagged++;
          end
        end else if (!seq_less(f, written_seq))
          fail($sformatf(
               "frame %0d of slot %0d read before it was written (written %0d)", f, s, written_seq
               ));
        if (!padded_frame && age >= RING_FRAMES - 16 && suspect_phase() == 0)
          fail($sformatf("frame %0d read at age %0d", f, age));
        if (flag_due.exists(longint'(f) * 16 + rd_c)) begin
          expect_equal($sformatf("rd_ue of a flipped buffer sample, frame %0d channel %0d", f, rd_c),
                       rd_ue, 1);
          flag_due.delete(longint'(f) * 16 + rd_c);
          flags_seen++;
        end
        if (fix_due.exists(longint'(f) * 16 + rd_c)) begin
          expect_equal($sformatf("rd_ue of a corrected buffer sample, frame %0d channel %0d", f, rd_c),
                       rd_ue, 0);
          expect_equal($sformatf("corrected buffer sample, frame %0d channel %0d", f, rd_c),
                       rd_sample, hist[f%HIST][rd_c]);
          fix_due.delete(longint'(f) * 16 + rd_c);
          fixes_seen++;
        end
        if (reg_fixed.exists(key) && reg_fixed[key] == f[31:2]) fixed_reads++;
        if (flip_count.exists(
                key
            ) && !flip_retired.exists(
                key
            ) && flip_group_seq[key][31:2] == f[31:2]) begin
          flip_read[key] = 1;
          expect_equal($sformatf("rd_ue of an upset word, frame %0d channel %0d", f, rd_c), rd_ue,
                       flip_count[key] >= 2);
          if (flip_count[key] < 2)
            expect_equal($sformatf("corrected sample frame %0d channel %0d", f, rd_c), rd_sample,
                         hist[f%HIST][rd_c]);
        end else if (reg_suspect.exists(key) && reg_suspect[key] == f[31:2] && rd_ue) begin
          // a register upset may flag the word, and then the sample is not checked
          reg_flagged++;
        end else if (suspect_phase() == 0) begin
          expect_equal("rd_ue", rd_ue, 0);
          expect_equal($sformatf(
                       "sample of slot %0d frame %0d (seq %0d, pad %0d at %0d, written %0d, cur %0d) channel %0d",
                       s,
                       rd_k,
                       f,
                       slot_padded[s],
                       slot_pad_seq[s],
                       written_seq,
                       cur_seq,
                       rd_c
                       ), rd_sample, hist[f%HIST][rd_c]);
        end
        samples++;
        if (rd_c == 15) begin
          rd_c = 0;
          rd_k++;
        end else rd_c++;
        if (rd_last) begin
          int overhead;
          overhead = int'(u_dut.u_readout.guard_count) - 16 * slot_w[s];
          if (overhead > guard_overhead_max) guard_overhead_max = overhead;
          if (guard_after) guard_followed++;
          guard_after = 0;
          rd_open = 0;
          void'(queue.pop_front());
          free_delay[s] = $urandom_range(400);
          drain_left = drain_length();
        end
      end

      // the clear ends the readout at once, and its slot is freed by the record writer
      if (event_clear) begin
        clears_seen++;
        clear_cycle = cycle;
        if (rd_open) begin
          s = rd_slot_m;
          rd_open = 0;
          ctl_armed = 0;
          cleared_readouts++;
          void'(queue.pop_front());
          free_delay[s] = $urandom_range(400);
          drain_left = drain_length();
        end
      end

      // a readout that may not pause and whose next word was written long ago sends every cycle,
      // apart from the first fill of the buffer
      if (rd_open && !guard_armed && !ctl_armed && suspect_phase() == 0 && !rd_valid && sent_must_run && (rd_k > 0 || rd_c > 0) && seq_less(
              (slot_ws[rd_slot_m] + rd_k) | 3, written_seq - 8
          )) begin
        idle_run++;
        checks++;
        if (idle_run > 6)
          fail($sformatf(
               "readout idle for %0d cycles with frame %0d of slot %0d available",
               idle_run,
               slot_ws[rd_slot_m] + rd_k,
               rd_slot_m
               ));
      end else idle_run = 0;

      // Between readouts rd_pause holds the drain, and it may do so only while the waiting
      // window's first frame stays CRS_DRAIN_MAX frames inside the age limit. The verdict is
      // registered, so cycles near a start or an end are left out.
      if (ev_start || ev_drop || rd_last || event_clear || guard_drop) turn_cycle = cycle;
      if (!rd_open && !rd_valid && !rd_active && cycle - turn_cycle > 3 && suspect_phase() == 0 &&
          !guard_armed && !ctl_armed) begin
        int waiting_age;
        waiting_age = (queue.size() > 0) ? int'(cur_seq - slot_ws[queue[0]]) : 0;
        // the second window waits for the first one's frames as well
        if (queue.size() > 1 && int'(cur_seq - slot_ws[queue[1]]) + slot_w[queue[0]] > waiting_age)
          waiting_age = int'(cur_seq - slot_ws[queue[1]]) + slot_w[queue[0]];
        checks++;
        hold_checks++;
        if (rd_pause) hold_paused++;
        if (queue.size() == 0 || waiting_age + DRAIN_MAX < AGE_LIMIT - AGE_SLACK) begin
          if (rd_pause != pay_hwm)
            fail($sformatf("rd_pause %0d under pay_hwm %0d between readouts, waiting age %0d",
                           rd_pause, pay_hwm, waiting_age));
        end else if (waiting_age + DRAIN_MAX >= AGE_LIMIT + AGE_SLACK && rd_pause)
          fail($sformatf("drain paused with a waiting window due at %0d frames old", waiting_age));
      end

      // pause verdicts for the sample of this cycle
      sent_may_pause = 0;
      sent_must_run  = 1;
      if (rd_open && pay_hwm) begin
        bit [31:0] next_frame;
        bit [31:0] age_now;
        bit [31:0] queued_sum;
        next_frame = slot_ws[rd_slot_m] + rd_k;
        age_now = cur_seq - next_frame;
        queued_sum = 0;
        if (queue.size() > 1)
          queued_sum = (cur_seq - slot_ws[queue[1]]) + (slot_w[rd_slot_m] - rd_k) + DRAIN_MAX;
        sent_may_pause = age_now < AGE_LIMIT - 1 - AGE_SLACK && queued_sum < AGE_LIMIT - AGE_SLACK;
        sent_must_run = age_now >= AGE_LIMIT - 1 + AGE_SLACK || queued_sum >= AGE_LIMIT + AGE_SLACK;
        sent_age = age_now;
        sent_queued_age = queued_sum;
        pauses_held++;
      end

      // every report of a ring wrapper leaves the unit port once, in order per macro
      if (err_valid && (err_mem == `CRS_MEM_STG_RING_WRITE || err_mem == `CRS_MEM_STG_READOUT)) begin
        int group;
        group = int'(err_mem - `CRS_MEM_STG_RING_WRITE);
        checks++;
        if (stage_report_addr[group].size() == 0)
          fail($sformatf("staging report memory %0d address %0d ue %0d with none pending", err_mem,
                         err_addr, err_ue));
        else begin
          // reports of one group leave in the order of their checks, which may differ from the
          // order of the flips, so the first pending report that fits is taken
          int found;
          found = -1;
          foreach (stage_report_addr[group][i]) begin
            int want;
            want = stage_report_addr[group][i];
            if (found < 0 && stage_report_ue[group][i] == err_ue &&
                (stage_report_any_channel[group][i] ? (int'(err_addr) & ~1024) == want : int'(err_addr) == want))
              found = i;
          end
          if (found < 0)
            fail($sformatf("staging report memory %0d address %0d ue %0d, expected address %0d ue %0d%s",
                           err_mem, err_addr, err_ue, stage_report_addr[group][0],
                           stage_report_ue[group][0],
                           stage_report_any_channel[group][0] ? " or the macro's other channel" : ""));
          else begin
            stage_report_addr[group].delete(found);
            stage_report_any_channel[group].delete(found);
            stage_report_ue[group].delete(found);
          end
        end
      end else if (err_valid && err_mem == `CRS_MEM_CTL_CAPTURE) begin
        checks++;
        if (ctl_reports.size() == 0)
          fail($sformatf("control check report address %0d with none pending", err_addr));
        else begin
          expect_equal("control check report address", err_addr, ctl_reports.pop_front());
          expect_equal("control check report ue", err_ue, 1);
        end
      end else if (err_valid && err_mem == `CRS_MEM_READOUT_GUARD) begin
        checks++;
        if (guard_reports.size() == 0)
          fail($sformatf("guard report address %0d with none pending", err_addr));
        else begin
          int want;
          want = guard_reports.pop_front();
          if (want == 4) begin
            checks++;
            if (err_addr != 0 && err_addr != 2)
              fail($sformatf("guard report address %0d of a held readout, 0 or 2 due", err_addr));
          end else expect_equal("guard report address", err_addr, want);
          expect_equal("guard report ue", err_ue, 1);
        end
      end else if (err_valid) begin
        int macro;
        macro = int'(err_mem - `CRS_MEM_RING0);
        checks++;
        if (macro < 0 || macro > 7 || ring_reports[macro].size() == 0)
          fail($sformatf(
               "unit error report for macro %0d word %0d with none pending", err_mem, err_addr));
        else begin
          bit [11:0] pending;
          pending = ring_reports[macro].pop_front();
          if (pending != {err_ue, err_addr[10:0]})
            fail($sformatf(
                 "unit error report macro %0d ue %0d word %0d, expected ue %0d word %0d",
                 macro,
                 err_ue,
                 err_addr,
                 pending[11],
                 pending[10:0]
                 ));
        end
      end
      for (int k = 0; k < 8; k++)
      if (u_dut.ring_err_valid[k])
        ring_reports[k].push_back({u_dut.ring_err_ue[k], u_dut.ring_err_addr[k*11+:11]});

      // error reports
      if (err_valid && err_mem < `CRS_MEM_STG_RING_WRITE && err_mem != `CRS_MEM_CTL_CAPTURE) begin
        key = (int'(err_mem - `CRS_MEM_RING0) << 11) | int'(err_addr);
        checks++;
        if (!flip_count.exists(key))
          fail($sformatf("error report for macro %0d word %0d without an upset", err_mem, err_addr
               ));
        else begin
          expect_equal("err_ue", err_ue, flip_count[key] >= 2);
          flip_reported[key] = 1;
        end
        if (err_ue) reports_ue++;
        else reports_ce++;
      end
    end
  end

  // the unit's counts give every word its macros found, at most seven a cycle and the rest in
  // later cycles, and no report is lost in this testbench; a staging flip adds one CE or one UE,
  // which may come with a ring count or after it
  int count_rest_ce = 0;
  int count_rest_ue = 0;
  int count_due_ce = 0;
  int count_due_ue = 0;
  int words_counted = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      count_rest_ce = 0;
      count_rest_ue = 0;
      count_due_ce  = 0;
      count_due_ue  = 0;
    end else begin
      int found_ce;
      int found_ue;
      checks++;
      if (int'(err_ce_count) < count_due_ce || int'(err_ce_count) > count_due_ce + stage_pending_ce ||
          int'(err_ue_count) < count_due_ue || int'(err_ue_count) > count_due_ue + stage_pending_ue ||
          err_lost)
        fail($sformatf(
             "unit counts ce %0d ue %0d lost %0d, expected ce %0d plus up to %0d staging, ue %0d plus up to %0d staging, lost 0",
             err_ce_count,
             err_ue_count,
             err_lost,
             count_due_ce,
             stage_pending_ce,
             count_due_ue,
             stage_pending_ue
             ));
      else begin
        stage_pending_ce -= int'(err_ce_count) - count_due_ce;
        stage_counted_ce += int'(err_ce_count) - count_due_ce;
        stage_pending_ue -= int'(err_ue_count) - count_due_ue;
        stage_counted_ue += int'(err_ue_count) - count_due_ue;
      end
      words_counted += int'(err_ce_count) + int'(err_ue_count);
      found_ce = 0;
      found_ue = 0;
      for (int k = 0; k < 8; k++) begin
        if (u_dut.ring_err_valid[k] && u_dut.ring_err_ue[k]) found_ue++;
        else if (u_dut.ring_err_valid[k]) found_ce++;
      end
      count_rest_ce += found_ce;
      count_rest_ue += found_ue;
      count_due_ce = (count_rest_ce > 7) ? 7 : count_rest_ce;
      count_due_ue = (count_rest_ue > 7) ? 7 : count_rest_ue;
      count_rest_ce -= count_due_ce;
      count_rest_ue -= count_due_ue;
    end
  end

  // upsets
  task automatic flip_ring(int macro, int addr, int bit_index);
    case (macro)
      0: u_dut.g_ring[0].u_ring.g_macro.u_ram.u_macro.flip_bit(addr, bit_index);
      1: u_dut.g_ring[1].u_ring.g_macro.u_ram.u_macro.flip_bit(addr, bit_index);
      2: u_dut.g_ring[2].u_ring.g_macro.u_ram.u_macro.flip_bit(addr, bit_index);
      3: u_dut.g_ring[3].u_ring.g_macro.u_ram.u_macro.flip_bit(addr, bit_index);
      4: u_dut.g_ring[4].u_ring.g_macro.u_ram.u_macro.flip_bit(addr, bit_index);
      5: u_dut.g_ring[5].u_ring.g_macro.u_ram.u_macro.flip_bit(addr, bit_index);
      6: u_dut.g_ring[6].u_ring.g_macro.u_ram.u_macro.flip_bit(addr, bit_index);
      default: u_dut.g_ring[7].u_ring.g_macro.u_ram.u_macro.flip_bit(addr, bit_index);
    endcase
  endtask

  // upsets go into written words of a queued window that the readout has not reached
  task automatic maybe_flip();
    int s;
    int c;
    int key;
    int first_bit;
    bit [31:0] f;
    if (flip_mode == 0 || flip_mode == 3 || queue.size() == 0 || $urandom_range(99) >= 10) return;
    s = queue[$urandom_range(queue.size()-1)];
    c = $urandom_range(15);
    f = slot_ws[s] + $urandom_range(slot_w[s] - 1);
    // keep clear of words the readout may have in flight
    if (rd_open && int'(f - (slot_ws[rd_slot_m] + rd_k)) < 12 && int'((slot_ws[rd_slot_m] + rd_k) - f) < 12)
      return;
    if (!seq_less(f | 3, written_seq - 8) || (cur_seq - f) > 3000) return;
    if (slot_padded[s]) return;
    key = word_key(c, f);
    if (!word_free(key)) return;
    first_bit = $urandom_range(63);
    flip_ring(key >> 11, key & 2047, first_bit);
    flip_count[key] = 1;
    if (flip_mode == 2 || $urandom_range(2) == 0) begin
      flip_ring(key >> 11, key & 2047, (first_bit + 1 + $urandom_range(62)) % 64);
      flip_count[key] = 2;
    end
    flip_group_seq[key] = f;
    flip_read[key] = 0;
    flips_planted++;
  endtask

  // Staging register flips, each made while its sample is live so that the design description
  // gives exactly one count and one report for it: a ring write with a sample in error logs 48 at
  // 1024 * channel + group, a sample in error leaving the readout buffer logs 49 at
  // 4 * channel + lane. One flipped bit of a sample's code is corrected and counted in CE, two
  // are counted in UE. A poisoned word keeps its macro's entry for a ring's 4,096 frames, and a
  // second one in that macro flags every ring on purpose, so poisoning flips of one macro are
  // spaced further apart.
  localparam int CODE_W = 20;
  int stage_pending_ce = 0;
  int stage_pending_ue = 0;
  int stage_counted_ce = 0;
  int stage_counted_ue = 0;
  int stage_due_ce = 0;
  int stage_due_ue = 0;
  int stage_kind_flips[4][2];
  int two_lane_words_ce = 0;
  int two_lane_words_ue = 0;
  int stage_report_addr[2][$];
  bit stage_report_any_channel[2][$];
  bit stage_report_ue[2][$];
  bit flag_due[longint];
  bit fix_due[longint];
  int flags_seen = 0;
  int fixes_seen = 0;
  // ring words written from a corrected register sample, by key and group sequence number
  bit [29:0] reg_fixed[int];
  int fixed_reads = 0;
  bit [31:0] poison_seq[8];
  bit poisoned[8];
  bit [15:0] missing_once = 0;
  int stage_next = 0;

  function automatic bit macro_free(int macro);
    return !poisoned[macro] || int'(cur_seq - poison_seq[macro]) > 4400;
  endfunction

  function automatic void expect_stage_report(int memory, int address, bit any_channel, bit ue);
    stage_report_addr[memory-`CRS_MEM_STG_RING_WRITE].push_back(address);
    stage_report_any_channel[memory-`CRS_MEM_STG_RING_WRITE].push_back(any_channel);
    stage_report_ue[memory-`CRS_MEM_STG_RING_WRITE].push_back(ue);
    if (ue) begin
      stage_pending_ue++;
      stage_due_ue++;
    end else begin
      stage_pending_ce++;
      stage_due_ce++;
    end
  endfunction

  // bit b of a sample's code: data bits 0 to 13 in the data register, check bits above
  task automatic flip_code_bit(int group, int entry, int b);
    int position;
    position = (b < 14) ? entry * 14 + b : entry * 6 + b - 14;
    case (group)
      0:
      if (b < 14) u_dut.pack_reg[position] = ~u_dut.pack_reg[position];
      else u_dut.pack_check_reg[position] = ~u_dut.pack_check_reg[position];
      1:
      if (b < 14) u_dut.u_readout.buf_data_reg[position] = ~u_dut.u_readout.buf_data_reg[position];
      else u_dut.u_readout.buf_check_reg[position] = ~u_dut.u_readout.buf_check_reg[position];
      2:
      if (b < 14) u_dut.last_reg[position] = ~u_dut.last_reg[position];
      else u_dut.last_check_reg[position] = ~u_dut.last_check_reg[position];
      default:
      if (b < 14) u_dut.stage_word_reg[position] = ~u_dut.stage_word_reg[position];
      else u_dut.stage_check_reg[position] = ~u_dut.stage_check_reg[position];
    endcase
  endtask

  // one bit, or two different bits, of one sample's code
  task automatic flip_sample(int group, int entry, bit two);
    int first_bit;
    first_bit = $urandom_range(CODE_W - 1);
    flip_code_bit(group, entry, first_bit);
    if (two) flip_code_bit(group, entry, (first_bit + 1 + $urandom_range(CODE_W - 2)) % CODE_W);
  endtask

  // the staged word is loaded at the close and written in the next cycle
  task automatic flip_stage_word(int macro, bit two);
    int waited = 0;
    while (!u_dut.stage_valid_reg[macro] && waited < 400) begin
      @(negedge clk);
      waited++;
    end
    if (!u_dut.stage_valid_reg[macro]) begin
      fail($sformatf("macro %0d never staged a word", macro));
      if (two) stage_pending_ue--;
      else stage_pending_ce--;
      return;
    end
    flip_sample(3, macro * 4 + $urandom_range(3), two);
  endtask

  // a ring word written from a register sample is flagged when it was poisoned, and must read
  // back exactly when it was corrected
  function automatic void mark_word(int c, bit [31:0] seq, bit ue);
    if (ue) reg_suspect[word_key(c, seq)] = seq[31:2];
    else reg_fixed[word_key(c, seq)] = seq[31:2];
  endfunction

  // two flips that reach one ring write would count once, so a word takes one flip per group
  function automatic bit word_marked(int c, bit [31:0] seq);
    int key = word_key(c, seq);
    return (reg_suspect.exists(key) && reg_suspect[key] == seq[31:2]) ||
           (reg_fixed.exists(key) && reg_fixed[key] == seq[31:2]);
  endfunction

  task automatic register_flip();
    int kind;
    int c;
    int lane;
    bit two;
    bit ue;
    bit want_ce;
    bit [31:0] next_seq;
    bit [31:0] f_now;
    if (flip_mode != 3 || $urandom_range(99) >= 5 || !model_cap_ready) return;
    // the packer takes the stream five cycles late, so it is let catch up before the flip
    repeat (6) idle_cycle();
    // packer, buffer, last sample, buffer, staging word, buffer, ...
    kind = (stage_next % 2 == 1) ? 1 : (stage_next / 2) % 3 == 0 ? 0 : (stage_next / 2) % 3 == 1 ? 2 : 3;
    next_seq = cur_seq + 1;
    two = $urandom_range(1);
    ue = two;
    case (kind)
      0: begin
        // a lane of the open group that is already in the packer, sometimes with a second lane of
        // the same word, which still counts once for the word
        if (cur_seq[1:0] == 2'd0 || cur_seq[1:0] == 2'd3) return;
        c = $urandom_range(15);
        if (!macro_free(c / 2) || word_marked(c, cur_seq)) return;
        lane = $urandom_range(int'(cur_seq[1:0]) - 1);
        // two-lane words alternate between a correctable and an uncorrectable outcome, so that
        // both are seen in every seed
        want_ce = cur_seq[1:0] == 2'd2 && two_lane_words_ce <= two_lane_words_ue;
        if (want_ce) begin
          two = 0;
          ue = 0;
        end
        flip_sample(0, 4 * c + lane, two);
        if (cur_seq[1:0] == 2'd2) begin
          bit other_two;
          other_two = want_ce ? 1'b0 : $urandom_range(3) == 0;
          flip_sample(0, 4 * c + 1 - lane, other_two);
          ue = two | other_two;
          if (ue) two_lane_words_ue++;
          else two_lane_words_ce++;
        end
        expect_stage_report(`CRS_MEM_STG_RING_WRITE, 1024 * c + int'(cur_seq[11:2]), 0, ue);
        mark_word(c, cur_seq, ue);
      end
      1: begin
        // lane 3 of a buffered word whose group the window reads to the end
        if (!rd_open || slot_padded[rd_slot_m]) return;
        f_now = slot_ws[rd_slot_m] + rd_k;
        if (f_now[1:0] > 2'd1 || int'((f_now | 3) - slot_ws[rd_slot_m]) > slot_w[rd_slot_m] - 1)
          return;
        c = $urandom_range(15);
        if (!u_dut.u_readout.buf_valid_reg[c]) return;
        flip_sample(1, 4 * c + 3, two);
        expect_stage_report(`CRS_MEM_STG_READOUT, 4 * c + 3, 0, ue);
        if (ue) begin
          flag_due[longint'(f_now | 3) * 16 + c] = 1;
          reg_suspect[word_key(c, f_now)] = f_now[31:2];
        end else fix_due[longint'(f_now | 3) * 16 + c] = 1;
      end
      2: begin
        // the last sample, then the channel misses the next frame and is filled from it
        if (next_seq[1:0] == 2'd3) return;
        c = $urandom_range(14);
        if (!macro_free(c / 2) || word_marked(c, next_seq)) return;
        flip_sample(2, c, two);
        missing_once[c] = 1'b1;
        expect_stage_report(`CRS_MEM_STG_RING_WRITE, 1024 * c + int'(next_seq[11:2]), 0, ue);
        mark_word(c, next_seq, ue);
      end
      default: begin
        // both channels of a macro miss the group's last frame, so one word is staged
        if (next_seq[1:0] != 2'd3) return;
        c = 2 * $urandom_range(7);
        if (!macro_free(c / 2) || word_marked(c, next_seq) || word_marked(c + 1, next_seq)) return;
        missing_once[c] = 1'b1;
        missing_once[c+1] = 1'b1;
        expect_stage_report(`CRS_MEM_STG_RING_WRITE, 1024 * c + int'(next_seq[11:2]), 1, ue);
        // either channel may be the staged one
        mark_word(c, next_seq, ue);
        mark_word(c + 1, next_seq, ue);
        fork
          flip_stage_word(c / 2, two);
        join_none
      end
    endcase
    if (kind != 1 && ue) begin
      poisoned[c/2] = 1;
      poison_seq[c/2] = cur_seq;
    end
    stage_kind_flips[kind][ue]++;
    stage_next++;
    reg_flips++;
  endtask

  // One flipped bit in the sample of a padded frame, which the readout sends again in every later
  // frame of the window. It is written back corrected, so it counts once and every copy is exact.
  int pad_flips = 0;
  int pad_flip_event = -1;

  task automatic pad_flip();
    bit [31:0] f_now;
    int c;
    int lane;
    if (!rd_open || !slot_padded[rd_slot_m] || pad_flip_event == events) return;
    f_now = slot_ws[rd_slot_m] + rd_k;
    if (!seq_less(slot_pad_seq[rd_slot_m] + 1, f_now) || rd_k + 2 >= slot_w[rd_slot_m]) return;
    c = $urandom_range(15);
    if (!u_dut.u_readout.buf_valid_reg[c]) return;
    lane = int'(slot_pad_seq[rd_slot_m][1:0]);
    flip_sample(1, 4 * c + lane, 0);
    expect_stage_report(`CRS_MEM_STG_READOUT, 4 * c + lane, 0, 0);
    pad_flip_event = events;
    pad_flips++;
  endtask

  // double upsets in written words outside any window, found by the scrubber again and again
  task automatic storm_flip();
    int c;
    int key;
    int first_bit;
    bit [31:0] f;
    c = $urandom_range(15);
    f = cur_seq - 200 - $urandom_range(2500);
    if (!seq_less(f | 3, written_seq - 8) || seq_less(f, model_cap_first)) return;
    foreach (queue[i])
      if (!seq_less(
              slot_ws[queue[i]] + slot_w[queue[i]] + 4, f
          ) && !seq_less(
              f + 4, slot_ws[queue[i]]
          ))
        return;
    key = word_key(c, f);
    if (!word_free(key)) return;
    first_bit = $urandom_range(63);
    flip_ring(key >> 11, key & 2047, first_bit);
    flip_ring(key >> 11, key & 2047, (first_bit + 1 + $urandom_range(62)) % 64);
    flip_count[key] = 2;
    flip_group_seq[key] = f;
    flip_read[key] = 0;
    flips_planted++;
  endtask

  // phases
  task automatic do_reset(int low_cycles);
    @(negedge clk);
    fe_valid = 0;
    fe_frame_start = 0;
    wd_fire = 0;
    trig_valid = 0;
    rst_n = 0;
    model_reset();
    slot_info = '0;
    repeat (low_cycles) @(negedge clk);
    rst_n = 1;
    resets++;
  endtask

  // frames until every queued event is read, with triggers allowed when asked
  task automatic run_frames(int frames, int trigger_gap, int wd_every, bit first_after_reset);
    for (int n = 0; n < frames; n++) begin
      send_frame(first_after_reset && n == 0, trigger_gap);
      maybe_flip();
      register_flip();
      if (storm) repeat (4) storm_flip();
      if (wd_every > 0 && $urandom_range(wd_every - 1) == 0) watchdog_gap(20 + $urandom_range(200));
      if (!rst_n) break;
    end
  endtask

  task automatic drain_queue();
    int frames = 0;
    while (queue.size() > 0 || rd_open) begin
      send_frame(0, 1 << 30);
      frames++;
      if (frames > 20000) $fatal(1, "queue does not drain: %0d events left", queue.size());
    end
    repeat (600) idle_cycle();
  endtask

  // reset while a readout runs, then traffic from the first cycle after reset
  task automatic reset_in_traffic();
    int waited = 0;
    while (!rd_open && waited < 200000) begin
      send_frame(0, 300);
      waited++;
    end
    repeat ($urandom_range(50)) send_frame(0, 1 << 30);
    do_reset(1 + $urandom_range(3));
    cur_seq = 0;
    // one channel has no word from reset until well after capture starts, so its fill is 0, and
    // a trigger may come before P frames are captured
    silent_channel = $urandom_range(15);
    run_frames(1, 1 << 30, 0, 1);
    force_trigger = 1;
    while (!model_cap_ready) send_frame(0, 1 << 30);
    run_frames(300, 100, 0, 0);
    silent_channel = -1;
  endtask

  // the ADC stops with events queued and stays silent until every padded window is read
  task automatic long_silence();
    int waited = 0;
    while (!(rd_open && queue.size() == 2) && waited < 100000) begin
      send_frame(0, 200);
      waited++;
    end
    repeat ($urandom_range(40)) send_frame(0, 1 << 30);
    watchdog_gap(10);
    waited = 0;
    while ((queue.size() > 0 || rd_open) && waited < 400000) begin
      idle_cycle();
      pad_flip();
      waited++;
    end
    checks++;
    if (queue.size() > 0 || rd_open) fail("padded windows not read while the ADC is silent");
  endtask

  // a readout well inside its window, not about to end, alone in the queue or with a long window
  // and an event queued behind it whose first frame is older than the held readout's next frame,
  // so that it ages past the limit while the readout is held
  task automatic wait_guarded_readout(int queued);
    int waited = 0;
    while (!(rd_open && !guard_armed && rd_k >= 1 && rd_k + 16 < slot_w[rd_slot_m] &&
             u_dut.u_readout.run && queue.size() == queued + 1 &&
             (queued == 0 || (slot_w[rd_slot_m] == 2048 && int'(cur_seq - slot_ws[queue[1]]) >= 400 &&
                              int'(slot_ws[rd_slot_m] + rd_k - slot_ws[queue[1]]) >= 64)))
           && waited < 100000) begin
      send_frame(0, 300);
      waited++;
    end
    if (waited >= 100000) $fatal(1, "no readout to upset");
  endtask

  // Upsets that the readout's guard must end: the ring responses of the macro of channels 14 and
  // 15 held away, so that the readout stops, or one flipped bit of the readout position. The
  // readout must end flagged, the guard report must be counted and logged, and the next event
  // must be exact.
  task automatic guard_upset(int kind);
    int b;
    int waited;
    wait_guarded_readout(kind == 2);
    guard_planted[kind]++;
    // a held readout ends on its bound or, once its next frame nears the ring's depth, on its age
    guard_reports.push_back((kind == 1) ? 1 : 4);
    stage_pending_ue++;
    guard_armed = 1;
    if (kind == 2) begin
      guard_reports.push_back(2);
      stage_pending_ue++;
      late_due = 1;
    end
    if (kind != 1) begin
      force u_dut.u_readout.ring_rsp_valid = u_dut.ring_rsp_valid & 8'h7f;
      waited = 0;
      while (guard_armed && waited < 200000) begin
        if (frame_open || $urandom_range(1) == 0) send_frame(0, 1 << 30);
        else idle_cycle();
        waited++;
      end
      release u_dut.u_readout.ring_rsp_valid;
      if (kind == 2) begin
        waited = 0;
        while ((late_due || guard_armed) && waited < 20000) begin
          send_frame(0, 1 << 30);
          waited++;
        end
      end
    end else begin
      b = (position_pick >= 0) ? position_pick : $urandom_range(9);
      case (b)
        0: u_dut.u_readout.frame_reg = u_dut.u_readout.frame_reg ^ (11'd1 << $urandom_range(10));
        1: u_dut.u_readout.chan_reg = u_dut.u_readout.chan_reg ^ 4'(1 << $urandom_range(3));
        2: u_dut.u_readout.fseq_reg = u_dut.u_readout.fseq_reg ^ (32'd1 << $urandom_range(31));
        3: u_dut.u_readout.remain_reg = u_dut.u_readout.remain_reg ^ (12'd1 << $urandom_range(11));
        4: u_dut.u_readout.req_reg = u_dut.u_readout.req_reg ^ (16'd1 << $urandom_range(15));
        5: u_dut.u_readout.buf_valid_reg = u_dut.u_readout.buf_valid_reg ^ (16'd1 << $urandom_range(15));
        6: u_dut.u_readout.last_frame_reg = u_dut.u_readout.last_frame_reg ^ (11'd1 << $urandom_range(10));
        7: u_dut.u_readout.fseq_after_reg = u_dut.u_readout.fseq_after_reg ^ (32'd1 << $urandom_range(31));
        8: case ($urandom_range(3))
            0: u_dut.u_readout.group_fseq_reg = ~u_dut.u_readout.group_fseq_reg;
            1: u_dut.u_readout.stepped_reg = ~u_dut.u_readout.stepped_reg;
            2: u_dut.u_readout.ready_run_held_reg = ~u_dut.u_readout.ready_run_held_reg;
            default: u_dut.u_readout.position_held_reg = u_dut.u_readout.position_held_reg ^ 2'(1 << $urandom_range(1));
          endcase
        default:
        u_dut.u_readout.fseq_after_step_reg = u_dut.u_readout.fseq_after_step_reg ^ (32'd1 << $urandom_range(31));
      endcase
      waited = 0;
      while (guard_armed && waited < 100) begin
        idle_cycle();
        waited++;
      end
    end
    checks++;
    if (guard_armed || late_due)
      fail($sformatf("readout not ended by its guard after an upset of kind %0d", kind));
    else guard_aborts[kind]++;
  endtask

  // one flipped bit in one copy of a TMR word of the readout, which must change nothing
  task automatic tmr_upset();
    int word;
    int copy;
    wait_guarded_readout(0);
    word = $urandom_range(2);
    copy = $urandom_range(2);
    case (word)
      0: begin
        int b = $urandom_range(2);
        case (copy)
          0: u_dut.u_readout.u_state.g_copy[0].u_copy.word_reg[b] = ~u_dut.u_readout.u_state.g_copy[0].u_copy.word_reg[b];
          1: u_dut.u_readout.u_state.g_copy[1].u_copy.word_reg[b] = ~u_dut.u_readout.u_state.g_copy[1].u_copy.word_reg[b];
          default: u_dut.u_readout.u_state.g_copy[2].u_copy.word_reg[b] = ~u_dut.u_readout.u_state.g_copy[2].u_copy.word_reg[b];
        endcase
      end
      1: begin
        int b = $urandom_range(18);
        case (copy)
          0: u_dut.u_readout.u_guard.g_copy[0].u_copy.word_reg[b] = ~u_dut.u_readout.u_guard.g_copy[0].u_copy.word_reg[b];
          1: u_dut.u_readout.u_guard.g_copy[1].u_copy.word_reg[b] = ~u_dut.u_readout.u_guard.g_copy[1].u_copy.word_reg[b];
          default: u_dut.u_readout.u_guard.g_copy[2].u_copy.word_reg[b] = ~u_dut.u_readout.u_guard.g_copy[2].u_copy.word_reg[b];
        endcase
      end
      default: begin
        int b = $urandom_range(3);
        case (copy)
          0: u_dut.u_readout.u_out.g_copy[0].u_copy.word_reg[b] = ~u_dut.u_readout.u_out.g_copy[0].u_copy.word_reg[b];
          1: u_dut.u_readout.u_out.g_copy[1].u_copy.word_reg[b] = ~u_dut.u_readout.u_out.g_copy[1].u_copy.word_reg[b];
          default: u_dut.u_readout.u_out.g_copy[2].u_copy.word_reg[b] = ~u_dut.u_readout.u_out.g_copy[2].u_copy.word_reg[b];
        endcase
      end
    endcase
    tmr_flips++;
    while (rd_open) send_frame(0, 300);
  endtask


  // One flipped bit in a parity group of the readout: the pad of the running slot, the ring word
  // flags or a response lane. It must be reported once with ID 39 address 1, counted as UE and
  // raise ctl_abort, and the clear that follows must end the readout with no further sample.
  // While its report waits, one bit of one copy, or the same bit of two copies, of the error
  // queue's waits is flipped as well, which must neither lose nor repeat the report.
  int ctl_planted[8] = '{0, 0, 0, 0, 0, 0, 0, 0};
  int ctl_ended[8] = '{0, 0, 0, 0, 0, 0, 0, 0};
  bit wait_flip_armed = 0;
  int wait_flips = 0;

  task automatic flip_wait_copy(input int copy, input int b);
    case (copy)
      0: u_dut.u_errq.u_stage_wait.g_copy[0].u_copy.word_reg[b] = ~u_dut.u_errq.u_stage_wait.g_copy[0].u_copy.word_reg[b];
      1: u_dut.u_errq.u_stage_wait.g_copy[1].u_copy.word_reg[b] = ~u_dut.u_errq.u_stage_wait.g_copy[1].u_copy.word_reg[b];
      default: u_dut.u_errq.u_stage_wait.g_copy[2].u_copy.word_reg[b] = ~u_dut.u_errq.u_stage_wait.g_copy[2].u_copy.word_reg[b];
    endcase
  endtask

  always @(negedge clk) begin
    if (wait_flip_armed && u_dut.u_errq.ctl_hold_valid) begin
      int copy;
      int b;
      copy = $urandom_range(2);
      b = $urandom_range(4);
      flip_wait_copy(copy, b);
      if (wait_flips % 2 == 1) flip_wait_copy((copy + 1 + $urandom_range(1)) % 3, b);
      wait_flip_armed = 0;
      wait_flips++;
      tmr_flips++;
    end
  end

  task automatic ctl_upset(int kind);
    int waited;
    int slot;
    wait_guarded_readout(0);
    slot = rd_slot_m;
    ctl_planted[kind]++;
    ctl_reports.push_back(1);
    stage_pending_ue++;
    ctl_aborts_due++;
    ctl_armed = 1;
    wait_flip_armed = 1;
    case (kind)
      0: u_dut.u_readout.pad_seq_reg[slot] = u_dut.u_readout.pad_seq_reg[slot] ^ (32'd1 << $urandom_range(31));
      1: u_dut.u_readout.pad_valid_reg[slot] = ~u_dut.u_readout.pad_valid_reg[slot];
      2: u_dut.u_readout.buf_ue_reg = u_dut.u_readout.buf_ue_reg ^ (16'd1 << $urandom_range(15));
      3: u_dut.u_readout.lane_s1_reg = u_dut.u_readout.lane_s1_reg ^ (8'd1 << $urandom_range(7));
      4: u_dut.u_readout.lane_s2_reg = u_dut.u_readout.lane_s2_reg ^ (8'd1 << $urandom_range(7));
      default: flip_window_copy(slot, kind - 5);
    endcase
    waited = 0;
    while (ctl_armed && waited < 100) begin
      idle_cycle();
      waited++;
    end
    checks += 2;
    if (ctl_armed) fail($sformatf("readout not ended by the clear after a control upset of kind %0d", kind));
    else ctl_ended[kind]++;
    if (wait_flip_armed) fail($sformatf("report of a control upset of kind %0d never waited", kind));
    wait_flip_armed = 0;
  endtask

  // one flipped bit of one window field copy of a slot: start, start plus one or length
  task automatic flip_window_copy(int slot, int field);
    case (field)
      0: u_dut.u_readout.slot_ws_reg[slot] = u_dut.u_readout.slot_ws_reg[slot] ^ (32'd1 << $urandom_range(31));
      1: u_dut.u_readout.slot_ws_next_reg[slot] = u_dut.u_readout.slot_ws_next_reg[slot] ^ (32'd1 << $urandom_range(31));
      default: u_dut.u_readout.slot_w_reg[slot] = u_dut.u_readout.slot_w_reg[slot] ^ (12'd1 << $urandom_range(11));
    endcase
  endtask

  // A flipped window field copy of the slot queued behind a running readout. The running readout
  // must go on exact, and the queued one must be ended by the clear at its start, reported once
  // with ID 39 address 1 and counted as UE.
  int copy_slot_due = -1;
  // position register picked by guard_upset, -1 for a random one
  int position_pick = -1;
  int copy_planted = 0;
  int copy_ended = 0;

  task automatic queued_copy_upset(int field);
    int waited;
    waited = 0;
    while (!(rd_open && queue.size() == 2 && rd_k + 16 < slot_w[rd_slot_m] && u_dut.u_readout.run)
           && waited < 100000) begin
      send_frame(0, 200);
      waited++;
    end
    if (waited >= 100000) $fatal(1, "no queued window to upset");
    copy_slot_due = queue[1];
    flip_window_copy(queue[1], field);
    pause_waived = cycle + 3;
    copy_planted++;
    ctl_reports.push_back(1);
    stage_pending_ue++;
    ctl_aborts_due++;
    waited = 0;
    while (copy_slot_due >= 0 && waited < 100000) begin
      send_frame(0, 1 << 30);
      waited++;
    end
    waited = 0;
    while (ctl_armed && waited < 100) begin
      idle_cycle();
      waited++;
    end
    checks++;
    if (copy_slot_due >= 0 || ctl_armed)
      fail($sformatf("queued readout not ended after a flip of window field copy %0d", field));
    else copy_ended++;
  endtask

  // one flipped bit of one copy of the pause word, which must be corrected and change nothing
  task automatic pause_tmr_upset();
    int b;
    b = $urandom_range(1);
    case ($urandom_range(2))
      0: u_dut.u_readout.u_pause.g_copy[0].u_copy.word_reg[b] = ~u_dut.u_readout.u_pause.g_copy[0].u_copy.word_reg[b];
      1: u_dut.u_readout.u_pause.g_copy[1].u_copy.word_reg[b] = ~u_dut.u_readout.u_pause.g_copy[1].u_copy.word_reg[b];
      default: u_dut.u_readout.u_pause.g_copy[2].u_copy.word_reg[b] = ~u_dut.u_readout.u_pause.g_copy[2].u_copy.word_reg[b];
    endcase
    tmr_flips++;
    repeat (2) idle_cycle();
  endtask

  // an event clear from the record writer in the middle of a readout
  task automatic clear_upset();
    int cleared_before;
    wait_guarded_readout(0);
    cleared_before = cleared_readouts;
    clear_force = 1;
    @(negedge clk);
    clear_force = 0;
    checks++;
    if (cleared_readouts != cleared_before + 1) fail("event_clear did not end the readout");
  endtask

  // A guard drop of the queue's head in exactly the cycles in which its readout could start. The
  // drop must be ignored and the readout must start and run as usual.
  int races = 0;

  task automatic guard_race_test();
    int events_before;
    int waited = 0;
    drain_queue();
    events_before = events;
    force u_dut.u_readout.guard_drop = u_dut.u_readout.start_ready;
    force u_dut.u_readout.guard_drop_slot = u_dut.u_readout.head;
    while (events == events_before && waited < 100000) begin
      send_frame(0, 100);
      waited++;
    end
    release u_dut.u_readout.guard_drop;
    release u_dut.u_readout.guard_drop_slot;
    checks++;
    if (events == events_before) fail("no readout started under a guard drop of its slot");
    else races++;
    drain_queue();
  endtask

  // The queue's count flipped in all three copies, so that the queued slot is lost, and then a
  // clear that must form the queue again from the slots held and not reserved.
  int rebuilds = 0;

  task automatic rebuild_test();
    int waited = 0;
    while (!(rd_open && u_dut.u_readout.run && queue.size() == 2 && rd_k + 16 < slot_w[rd_slot_m]) &&
           waited < 100000) begin
      send_frame(0, 100);
      waited++;
    end
    if (waited >= 100000) $fatal(1, "no queued slot for the rebuild");
    for (int c = 0; c < 3; c++) begin
      flip_copy(0, c, 0);
      flip_copy(1, c, 0);
    end
    tmr_flips++;
    ctl_armed = 1;
    @(negedge clk);
    clear_force = 1;
    @(negedge clk);
    clear_force = 0;
    rebuilds++;
    drain_queue();
  endtask

  // One flipped bit in the writer's positions (kinds 0 to 4), the poison table (5, 6) or the
  // trigger's copy of the first frame (7). It must be reported once with ID 39, address 0 or 2,
  // counted as UE, raise no ctl_abort, and every sample read in the next 4,100 frames must be
  // flagged.
  int writer_planted = 0;

  task automatic writer_upset(int kind);
    int b;
    suspect_cycle = cycle;
    suspect_seq = cur_seq;
    ctl_reports.push_back((kind == 5 || kind == 6) ? 2 : 0);
    stage_pending_ue++;
    writer_planted++;
    case (kind)
      0: u_dut.cur_seq_reg = u_dut.cur_seq_reg ^ (32'd1 << $urandom_range(3));
      1: u_dut.closed_seq_reg = u_dut.closed_seq_reg ^ (32'd1 << $urandom_range(31));
      2: u_dut.pend_group_reg = u_dut.pend_group_reg ^ (10'd1 << $urandom_range(9));
      3: u_dut.present_reg = u_dut.present_reg ^ (16'd1 << $urandom_range(15));
      4: u_dut.stage_addr_reg = u_dut.stage_addr_reg ^ (88'd1 << $urandom_range(87));
      5: u_dut.u_poison.entry_addr_reg = u_dut.u_poison.entry_addr_reg ^ (88'd1 << $urandom_range(87));
      6: u_dut.u_poison.overflow_seq_reg = u_dut.u_poison.overflow_seq_reg ^ (32'd1 << $urandom_range(31));
      default: begin
        u_dut.cap_first_seq_reg = u_dut.cap_first_seq_reg ^ (32'd1 << $urandom_range(31));
        first_copy_flipped = 1;
      end
    endcase
    run_frames(4200, 500, 0, 0);
    drain_queue();
  endtask

  // The progress guard drops a queued slot (kind 0), asks for the slot being read, which is kept
  // (kind 1), or drops a held slot that the queue does not hold (kind 2).
  task automatic guard_drop_test(int kind);
    int waited = 0;
    int slot;
    if (kind == 0) begin
      while (!(rd_open && u_dut.u_readout.run && queue.size() == 2 && rd_k + 16 < slot_w[rd_slot_m]) &&
             waited < 100000) begin
        send_frame(0, 100);
        waited++;
      end
      slot = queue[1];
    end else if (kind == 1) begin
      wait_guarded_readout(0);
      slot = rd_slot_m;
    end else begin
      drain_queue();
      slot = $urandom_range(1);
      slot_busy[slot] = 1;
      slot_ws[slot] = cur_seq - 300;
      slot_w[slot] = 256;
      set_slot_info(slot);
    end
    if (waited >= 100000) $fatal(1, "no queued slot to drop");
    guard_drop = 1;
    guard_drop_slot = slot[0];
    guard_drop_due = (kind == 1) ? -1 : slot;
    @(negedge clk);
    guard_drop = 0;
    checks++;
    if (guard_drop_due >= 0) fail($sformatf("guard drop of kind %0d not seen", kind));
    drain_queue();
  endtask

  // One or two copies of a TMR word of the capture flipped in the same bit, which must change
  // nothing and count once in TMR_FIX.
  task automatic flip_copy(int word, int copy, int b);
    case (word)
      0: case (copy)
          0: u_dut.u_readout.g_queue[0].u_word.g_copy[0].u_copy.word_reg[0] = ~u_dut.u_readout.g_queue[0].u_word.g_copy[0].u_copy.word_reg[0];
          1: u_dut.u_readout.g_queue[0].u_word.g_copy[1].u_copy.word_reg[0] = ~u_dut.u_readout.g_queue[0].u_word.g_copy[1].u_copy.word_reg[0];
          default: u_dut.u_readout.g_queue[0].u_word.g_copy[2].u_copy.word_reg[0] = ~u_dut.u_readout.g_queue[0].u_word.g_copy[2].u_copy.word_reg[0];
        endcase
      1: case (copy)
          0: u_dut.u_readout.g_queue[1].u_word.g_copy[0].u_copy.word_reg[0] = ~u_dut.u_readout.g_queue[1].u_word.g_copy[0].u_copy.word_reg[0];
          1: u_dut.u_readout.g_queue[1].u_word.g_copy[1].u_copy.word_reg[0] = ~u_dut.u_readout.g_queue[1].u_word.g_copy[1].u_copy.word_reg[0];
          default: u_dut.u_readout.g_queue[1].u_word.g_copy[2].u_copy.word_reg[0] = ~u_dut.u_readout.g_queue[1].u_word.g_copy[2].u_copy.word_reg[0];
        endcase
      2: case (copy)
          0: u_dut.u_readout.g_queue[2].u_word.g_copy[0].u_copy.word_reg[0] = ~u_dut.u_readout.g_queue[2].u_word.g_copy[0].u_copy.word_reg[0];
          1: u_dut.u_readout.g_queue[2].u_word.g_copy[1].u_copy.word_reg[0] = ~u_dut.u_readout.g_queue[2].u_word.g_copy[1].u_copy.word_reg[0];
          default: u_dut.u_readout.g_queue[2].u_word.g_copy[2].u_copy.word_reg[0] = ~u_dut.u_readout.g_queue[2].u_word.g_copy[2].u_copy.word_reg[0];
        endcase
      3: case (copy)
          0: u_dut.u_readout.g_queue[3].u_word.g_copy[0].u_copy.word_reg[0] = ~u_dut.u_readout.g_queue[3].u_word.g_copy[0].u_copy.word_reg[0];
          1: u_dut.u_readout.g_queue[3].u_word.g_copy[1].u_copy.word_reg[0] = ~u_dut.u_readout.g_queue[3].u_word.g_copy[1].u_copy.word_reg[0];
          default: u_dut.u_readout.g_queue[3].u_word.g_copy[2].u_copy.word_reg[0] = ~u_dut.u_readout.g_queue[3].u_word.g_copy[2].u_copy.word_reg[0];
        endcase
      4: case (copy)
          0: u_dut.u_readout.u_settle.g_copy[0].u_copy.word_reg[b%6] = ~u_dut.u_readout.u_settle.g_copy[0].u_copy.word_reg[b%6];
          1: u_dut.u_readout.u_settle.g_copy[1].u_copy.word_reg[b%6] = ~u_dut.u_readout.u_settle.g_copy[1].u_copy.word_reg[b%6];
          default: u_dut.u_readout.u_settle.g_copy[2].u_copy.word_reg[b%6] = ~u_dut.u_readout.u_settle.g_copy[2].u_copy.word_reg[b%6];
        endcase
      5: case (copy)
          0: u_dut.u_cap_ready.g_copy[0].u_copy.word_reg[0] = ~u_dut.u_cap_ready.g_copy[0].u_copy.word_reg[0];
          1: u_dut.u_cap_ready.g_copy[1].u_copy.word_reg[0] = ~u_dut.u_cap_ready.g_copy[1].u_copy.word_reg[0];
          default: u_dut.u_cap_ready.g_copy[2].u_copy.word_reg[0] = ~u_dut.u_cap_ready.g_copy[2].u_copy.word_reg[0];
        endcase
      6: case (copy)
          0: u_dut.u_ready_wait.g_copy[0].u_copy.word_reg[b%5] = ~u_dut.u_ready_wait.g_copy[0].u_copy.word_reg[b%5];
          1: u_dut.u_ready_wait.g_copy[1].u_copy.word_reg[b%5] = ~u_dut.u_ready_wait.g_copy[1].u_copy.word_reg[b%5];
          default: u_dut.u_ready_wait.g_copy[2].u_copy.word_reg[b%5] = ~u_dut.u_ready_wait.g_copy[2].u_copy.word_reg[b%5];
        endcase
      7: case (copy)
          0: u_dut.u_cap_first_seq.g_copy[0].u_copy.word_reg[b%32] = ~u_dut.u_cap_first_seq.g_copy[0].u_copy.word_reg[b%32];
          1: u_dut.u_cap_first_seq.g_copy[1].u_copy.word_reg[b%32] = ~u_dut.u_cap_first_seq.g_copy[1].u_copy.word_reg[b%32];
          default: u_dut.u_cap_first_seq.g_copy[2].u_copy.word_reg[b%32] = ~u_dut.u_cap_first_seq.g_copy[2].u_copy.word_reg[b%32];
        endcase
      9: case (copy)
          0: u_dut.u_errq.g_report[0].u_count.g_copy[0].u_copy.word_reg[b%3] = ~u_dut.u_errq.g_report[0].u_count.g_copy[0].u_copy.word_reg[b%3];
          1: u_dut.u_errq.g_report[0].u_count.g_copy[1].u_copy.word_reg[b%3] = ~u_dut.u_errq.g_report[0].u_count.g_copy[1].u_copy.word_reg[b%3];
          default: u_dut.u_errq.g_report[0].u_count.g_copy[2].u_copy.word_reg[b%3] = ~u_dut.u_errq.g_report[0].u_count.g_copy[2].u_copy.word_reg[b%3];
        endcase
      default: case (copy)
          0: u_dut.u_poison.u_suspect.g_copy[0].u_copy.word_reg[b%14] = ~u_dut.u_poison.u_suspect.g_copy[0].u_copy.word_reg[b%14];
          1: u_dut.u_poison.u_suspect.g_copy[1].u_copy.word_reg[b%14] = ~u_dut.u_poison.u_suspect.g_copy[1].u_copy.word_reg[b%14];
          default: u_dut.u_poison.u_suspect.g_copy[2].u_copy.word_reg[b%14] = ~u_dut.u_poison.u_suspect.g_copy[2].u_copy.word_reg[b%14];
        endcase
    endcase
  endtask

  int tmr_words_hit[10] = '{0, 0, 0, 0, 0, 0, 0, 0, 0, 0};

  task automatic tmr_control_upset(bit two);
    int word;
    int copy;
    int b;
    wait_guarded_readout(0);
    word = $urandom_range(9);
    copy = $urandom_range(2);
    b = $urandom_range(31);
    flip_copy(word, copy, b);
    if (two) flip_copy(word, (copy + 1) % 3, b);
    tmr_words_hit[word]++;
    tmr_flips++;
    while (rd_open) send_frame(0, 300);
  endtask

  // One or two copies of the writer's or the poison table's voted check result flipped in the same
  // bit, mostly the result bit, during a readout. A flip of the plain result would flag every
  // window for 4,104 frames, and the vote must change nothing and count once.
  task automatic flip_result_copy(int word, int copy, int b);
    case (word)
      0: case (copy)
          0: u_dut.u_writer_fail.g_copy[0].u_copy.word_reg[b%2] = ~u_dut.u_writer_fail.g_copy[0].u_copy.word_reg[b%2];
          1: u_dut.u_writer_fail.g_copy[1].u_copy.word_reg[b%2] = ~u_dut.u_writer_fail.g_copy[1].u_copy.word_reg[b%2];
          default: u_dut.u_writer_fail.g_copy[2].u_copy.word_reg[b%2] = ~u_dut.u_writer_fail.g_copy[2].u_copy.word_reg[b%2];
        endcase
      default: case (copy)
          0: u_dut.u_poison.u_table_fail.g_copy[0].u_copy.word_reg[b%2] = ~u_dut.u_poison.u_table_fail.g_copy[0].u_copy.word_reg[b%2];
          1: u_dut.u_poison.u_table_fail.g_copy[1].u_copy.word_reg[b%2] = ~u_dut.u_poison.u_table_fail.g_copy[1].u_copy.word_reg[b%2];
          default: u_dut.u_poison.u_table_fail.g_copy[2].u_copy.word_reg[b%2] = ~u_dut.u_poison.u_table_fail.g_copy[2].u_copy.word_reg[b%2];
        endcase
    endcase
  endtask

  int result_words_hit[2] = '{0, 0};

  task automatic tmr_result_upset(int word, bit two);
    int copy;
    int b;
    wait_guarded_readout(0);
    copy = $urandom_range(2);
    b = ($urandom_range(3) == 0) ? 1 : 0;
    flip_result_copy(word, copy, b);
    if (two) flip_result_copy(word, (copy + 1 + $urandom_range(1)) % 3, b);
    result_words_hit[word]++;
    tmr_flips++;
    while (rd_open) send_frame(0, 300);
  endtask

  always @(posedge clk) if (rst_n && tmr_fix) tmr_fixes++;

  // One register of a readout check result, check bit or push mark, or of its inverted twin,
  // flipped in a cycle in which the flip alone would end a sound readout flagged or fail the
  // window copies of a slot just pushed: mid-readout for the parity, the field and comparison
  // checks and the age tests, in the cycle after a start for the field check, and in the cycles
  // after a push whose copies still differ for the push marks. The readouts must stay exact, with
  // no report, count or abort, and each flip must give one TMR_FIX.
  localparam int PAIR_KINDS = 16;
  int pair_request = -1;
  int pair_flips[PAIR_KINDS];
  int pair_slot = 0;

  function automatic bit pair_due(int kind);
    bit mid;
    mid = rd_open && u_dut.u_readout.run && !u_dut.u_readout.started_reg && rd_k >= 1 &&
        rd_k + 16 < slot_w[rd_slot_m] && !guard_armed && !ctl_armed && suspect_phase() == 0;
    case (kind)
      4, 5: return u_dut.u_readout.run && u_dut.u_readout.started_reg && !guard_armed && !ctl_armed;
      12, 13: begin
        for (int s = 0; s < 2; s++)
          if (u_dut.u_readout.pushed_reg[s] && u_dut.u_readout.field_bad_reg[s]) begin
            pair_slot = s;
            return 1;
          end
        return 0;
      end
      14, 15: begin
        for (int s = 0; s < 2; s++)
          if (u_dut.u_readout.pushed_late_reg[s] && u_dut.u_readout.field_bad_reg[s]) begin
            pair_slot = s;
            return 1;
          end
        return 0;
      end
      default: return mid;
    endcase
  endfunction

  task automatic pair_flip(int kind);
    int s;
    s = (kind == 12 || kind == 13 || kind == 14 || kind == 15) ? pair_slot : int'(u_dut.u_readout.slot_reg);
    case (kind)
      0: u_dut.u_readout.track_parity_reg = ~u_dut.u_readout.track_parity_reg;
      1: u_dut.u_readout.track_parity_inv_reg = ~u_dut.u_readout.track_parity_inv_reg;
      2, 4: u_dut.u_readout.field_bad_reg[s] = ~u_dut.u_readout.field_bad_reg[s];
      3, 5: u_dut.u_readout.field_bad_inv_reg[s] = ~u_dut.u_readout.field_bad_inv_reg[s];
      6: u_dut.u_readout.ahead_bad_reg = ~u_dut.u_readout.ahead_bad_reg;
      7: u_dut.u_readout.ahead_bad_inv_reg = ~u_dut.u_readout.ahead_bad_inv_reg;
      8: u_dut.u_readout.late_start_reg = ~u_dut.u_readout.late_start_reg;
      9: u_dut.u_readout.late_start_inv_reg = ~u_dut.u_readout.late_start_inv_reg;
      10: u_dut.u_readout.aged_reg = ~u_dut.u_readout.aged_reg;
      11: u_dut.u_readout.aged_inv_reg = ~u_dut.u_readout.aged_inv_reg;
      12: u_dut.u_readout.pushed_reg[s] = ~u_dut.u_readout.pushed_reg[s];
      13: u_dut.u_readout.pushed_inv_reg[s] = ~u_dut.u_readout.pushed_inv_reg[s];
      14: u_dut.u_readout.pushed_late_reg[s] = ~u_dut.u_readout.pushed_late_reg[s];
      default: u_dut.u_readout.pushed_late_inv_reg[s] = ~u_dut.u_readout.pushed_late_inv_reg[s];
    endcase
  endtask

  always @(negedge clk) begin
    if (rst_n && pair_request >= 0 && pair_due(pair_request)) begin
      pair_flip(pair_request);
      pair_flips[pair_request]++;
      tmr_flips++;
      pair_request = -1;
    end
  end

  task automatic pair_upset(int kind);
    int waited;
    if (kind < 4 || (kind >= 6 && kind < 12)) wait_guarded_readout(0);
    info_late = (kind >= 14);
    pair_request = kind;
    waited = 0;
    while (pair_request >= 0 && waited < 100000) begin
      send_frame(0, 200);
      waited++;
    end
    info_late = 0;
    if (pair_request >= 0) $fatal(1, "no cycle found for a flip of kind %0d", kind);
    drain_queue();
  endtask

  // One of the readout's check bits that guard held or registered state, or its inverted twin or
  // second copy, flipped in a cycle in which the flip alone would fail a sound readout: mid-readout
  // for the pad, ring word flag and lane parities and the copies of the registered comparisons,
  // and in the cycle in which a slot pushed after a watchdog close takes the closed frame's
  // parity for its pad. The readouts must stay exact, with no report, count or abort, and each
  // flip must give one TMR_FIX.
  localparam int CHECK_KINDS = 12;
  int check_request = -1;
  int check_flips[CHECK_KINDS];

  function automatic bit check_due(int kind);
    if (kind == 2 || kind == 3) return u_dut.u_readout.close_pad != 2'b00;
    return rd_open && u_dut.u_readout.run && !u_dut.u_readout.started_reg && rd_k >= 1 &&
        rd_k + 16 < slot_w[rd_slot_m] && !guard_armed && !ctl_armed && suspect_phase() == 0;
  endfunction

  task automatic check_flip(int kind);
    int s;
    int b;
    s = int'(u_dut.u_readout.slot_reg);
    b = $urandom_range(22);
    case (kind)
      0: u_dut.u_readout.pad_parity_reg[s] = ~u_dut.u_readout.pad_parity_reg[s];
      1: u_dut.u_readout.pad_parity_inv_reg[s] = ~u_dut.u_readout.pad_parity_inv_reg[s];
      2: u_dut.u_readout.close_parity_reg = ~u_dut.u_readout.close_parity_reg;
      3: u_dut.u_readout.close_parity_inv_reg = ~u_dut.u_readout.close_parity_inv_reg;
      4: u_dut.u_readout.buf_ue_parity_reg = ~u_dut.u_readout.buf_ue_parity_reg;
      5: u_dut.u_readout.buf_ue_parity_inv_reg = ~u_dut.u_readout.buf_ue_parity_inv_reg;
      6: u_dut.u_readout.lane_s1_parity_reg = ~u_dut.u_readout.lane_s1_parity_reg;
      7: u_dut.u_readout.lane_s1_parity_inv_reg = ~u_dut.u_readout.lane_s1_parity_inv_reg;
      8: u_dut.u_readout.lane_s2_parity_reg = ~u_dut.u_readout.lane_s2_parity_reg;
      9: u_dut.u_readout.lane_s2_parity_inv_reg = ~u_dut.u_readout.lane_s2_parity_inv_reg;
      10: u_dut.u_readout.ahead_inv_reg[b] = ~u_dut.u_readout.ahead_inv_reg[b];
      default: u_dut.u_readout.u_ahead_copy.word_reg[b] = ~u_dut.u_readout.u_ahead_copy.word_reg[b];
    endcase
  endtask

  always @(negedge clk) begin
    if (rst_n && check_request >= 0 && check_due(check_request)) begin
      check_flip(check_request);
      check_flips[check_request]++;
      tmr_flips++;
      check_request = -1;
    end
  end

  task automatic check_upset(int kind);
    int waited;
    check_request = kind;
    waited = 0;
    if (kind == 2 || kind == 3) begin
      while (check_request >= 0 && waited < 20) begin
        late_push_case($urandom_range(3));
        waited++;
      end
    end else begin
      wait_guarded_readout(0);
      while (check_request >= 0 && waited < 100000) begin
        send_frame(0, 200);
        waited++;
      end
    end
    if (check_request >= 0) $fatal(1, "no cycle found for a check bit flip of kind %0d", kind);
    drain_queue();
  endtask

  // One check bit of the writer's positions, the poison table or a ring write, or its inverted
  // twin, flipped alone in a cycle in which it is compared: the write's address pair only with
  // a write. The write's address flipped in a cycle with no write, one of the two copies of a
  // sound write's check, and one bit of one copy of a held ring report, the staging reports
  // or the report port while it is valid. The readouts must stay exact, with no report or
  // count, except that a word whose write check was flipped may be flagged, and each flip of
  // a check bit or a copy must give one TMR_FIX.
  localparam int WCHECK_KINDS = 14;
  int wcheck_request = -1;
  int wcheck_flips[WCHECK_KINDS];
  int wcheck_macro = 0;
  int wcheck_poison_macro = 0;

  function automatic bit wcheck_due(int kind);
    bit quiet;
    quiet = !guard_armed && !ctl_armed && suspect_phase() == 0;
    case (kind)
      6, 7: return quiet && u_dut.u_poison.write_valid_reg[wcheck_macro];
      8: return quiet && !u_dut.u_poison.write_valid_reg[wcheck_macro];
      9, 10: return quiet && u_dut.u_poison.write_valid_reg[wcheck_macro] &&
            !u_dut.u_poison.write_poisoned_reg[wcheck_macro] &&
            u_dut.u_poison.write_clean_reg[wcheck_macro] &&
            !u_dut.u_poison.entry_valid_reg[wcheck_macro];
      11: begin
        for (int k = 0; k < 8; k++)
          if (u_dut.u_errq.hold_count_reg[k*3+:3] != 0) begin
            wcheck_macro = k;
            return quiet;
          end
        return 0;
      end
      13: return quiet && err_valid;
      default: return quiet && rd_open;
    endcase
  endfunction

  task automatic flip_hold_copy(int macro, int copy, int b);
    case (macro * 3 + copy)
      0: u_dut.u_errq.g_report[0].u_hold.g_copy[0].u_copy.word_reg[b] ^= 1'b1;
      1: u_dut.u_errq.g_report[0].u_hold.g_copy[1].u_copy.word_reg[b] ^= 1'b1;
      2: u_dut.u_errq.g_report[0].u_hold.g_copy[2].u_copy.word_reg[b] ^= 1'b1;
      3: u_dut.u_errq.g_report[1].u_hold.g_copy[0].u_copy.word_reg[b] ^= 1'b1;
      4: u_dut.u_errq.g_report[1].u_hold.g_copy[1].u_copy.word_reg[b] ^= 1'b1;
      5: u_dut.u_errq.g_report[1].u_hold.g_copy[2].u_copy.word_reg[b] ^= 1'b1;
      6: u_dut.u_errq.g_report[2].u_hold.g_copy[0].u_copy.word_reg[b] ^= 1'b1;
      7: u_dut.u_errq.g_report[2].u_hold.g_copy[1].u_copy.word_reg[b] ^= 1'b1;
      8: u_dut.u_errq.g_report[2].u_hold.g_copy[2].u_copy.word_reg[b] ^= 1'b1;
      9: u_dut.u_errq.g_report[3].u_hold.g_copy[0].u_copy.word_reg[b] ^= 1'b1;
      10: u_dut.u_errq.g_report[3].u_hold.g_copy[1].u_copy.word_reg[b] ^= 1'b1;
      11: u_dut.u_errq.g_report[3].u_hold.g_copy[2].u_copy.word_reg[b] ^= 1'b1;
      12: u_dut.u_errq.g_report[4].u_hold.g_copy[0].u_copy.word_reg[b] ^= 1'b1;
      13: u_dut.u_errq.g_report[4].u_hold.g_copy[1].u_copy.word_reg[b] ^= 1'b1;
      14: u_dut.u_errq.g_report[4].u_hold.g_copy[2].u_copy.word_reg[b] ^= 1'b1;
      15: u_dut.u_errq.g_report[5].u_hold.g_copy[0].u_copy.word_reg[b] ^= 1'b1;
      16: u_dut.u_errq.g_report[5].u_hold.g_copy[1].u_copy.word_reg[b] ^= 1'b1;
      17: u_dut.u_errq.g_report[5].u_hold.g_copy[2].u_copy.word_reg[b] ^= 1'b1;
      18: u_dut.u_errq.g_report[6].u_hold.g_copy[0].u_copy.word_reg[b] ^= 1'b1;
      19: u_dut.u_errq.g_report[6].u_hold.g_copy[1].u_copy.word_reg[b] ^= 1'b1;
      20: u_dut.u_errq.g_report[6].u_hold.g_copy[2].u_copy.word_reg[b] ^= 1'b1;
      21: u_dut.u_errq.g_report[7].u_hold.g_copy[0].u_copy.word_reg[b] ^= 1'b1;
      22: u_dut.u_errq.g_report[7].u_hold.g_copy[1].u_copy.word_reg[b] ^= 1'b1;
      default: u_dut.u_errq.g_report[7].u_hold.g_copy[2].u_copy.word_reg[b] ^= 1'b1;
    endcase
  endtask

  task automatic wcheck_flip(int kind);
    int m;
    int copy;
    int b;
    m = wcheck_macro;
    copy = $urandom_range(2);
    b = $urandom_range(25);
    case (kind)
      0: u_dut.writer_parity_reg ^= 1'b1;
      1: u_dut.writer_parity_inv_reg ^= 1'b1;
      2: u_dut.u_poison.table_parity_reg ^= 1'b1;
      3: u_dut.u_poison.table_parity_inv_reg ^= 1'b1;
      4: u_dut.u_poison.write_parity_reg[m] ^= 1'b1;
      5: u_dut.u_poison.write_parity_inv_reg[m] ^= 1'b1;
      6: u_dut.u_poison.write_addr_parity_reg[m] ^= 1'b1;
      7: u_dut.u_poison.write_addr_parity_inv_reg[m] ^= 1'b1;
      8: u_dut.u_poison.write_addr_reg[m*11+b%11] ^= 1'b1;
      9, 10: begin
        bit [10:0] addr;
        bit [29:0] group;
        addr = u_dut.u_poison.write_addr_reg[m*11+:11];
        if (kind == 9) u_dut.u_poison.write_poisoned_reg[m] ^= 1'b1;
        else u_dut.u_poison.write_clean_reg[m] ^= 1'b1;
        // the word may now be flagged wherever it is read
        group = cur_seq[31:2];
        while (group[9:0] != addr[9:0]) group--;
        reg_suspect[(m << 11) | int'(addr)] = group;
      end
      11: flip_hold_copy(m, copy, b % 12);
      12: case (copy)
          0: u_dut.u_errq.u_stage_hold.g_copy[0].u_copy.word_reg[b] ^= 1'b1;
          1: u_dut.u_errq.u_stage_hold.g_copy[1].u_copy.word_reg[b] ^= 1'b1;
          default: u_dut.u_errq.u_stage_hold.g_copy[2].u_copy.word_reg[b] ^= 1'b1;
        endcase
      default: case (copy)
          0: u_dut.u_errq.u_port.g_copy[0].u_copy.word_reg[b%21] ^= 1'b1;
          1: u_dut.u_errq.u_port.g_copy[1].u_copy.word_reg[b%21] ^= 1'b1;
          default: u_dut.u_errq.u_port.g_copy[2].u_copy.word_reg[b%21] ^= 1'b1;
        endcase
    endcase
  endtask

  always @(negedge clk) begin
    if (rst_n && wcheck_request >= 0 && wcheck_due(wcheck_request)) begin
      wcheck_flip(wcheck_request);
      wcheck_flips[wcheck_request]++;
      if (wcheck_request != 8) tmr_flips++;
      wcheck_request = -1;
    end
  end

  task automatic wcheck_upset(int kind);
    int waited;
    wcheck_macro = $urandom_range(7);
    // a spurious entry waits until its word is written again, so each macro takes one
    if (kind == 9 || kind == 10) begin
      wcheck_macro = wcheck_poison_macro;
      wcheck_poison_macro = (wcheck_poison_macro + 1) % 8;
    end
    wcheck_request = kind;
    waited = 0;
    while (wcheck_request >= 0 && waited < 100000) begin
      send_frame(0, 200);
      maybe_flip();
      if (storm) repeat (4) storm_flip();
      waited++;
    end
    if (wcheck_request >= 0) $fatal(1, "no cycle found for a flip of check kind %0d", kind);
  endtask

  // One bit of one copy, or the same bit of two copies, of a word of the error tally every few
  // cycles, mostly in a word that holds a count or a carry. The unit's counts are compared
  // every cycle, and each flip must give one TMR_FIX.
  bit tally_flipping = 0;
  int tally_word_flips[4] = '{0, 0, 0, 0};
  int tally_held_flips[4] = '{0, 0, 0, 0};

  task automatic flip_tally_copy(int word, int copy, int b);
    case (word)
      0: case (copy)
          0: u_dut.u_errq.u_err_count.u_ce_rest.g_copy[0].u_copy.word_reg[b%6] ^= 1'b1;
          1: u_dut.u_errq.u_err_count.u_ce_rest.g_copy[1].u_copy.word_reg[b%6] ^= 1'b1;
          default: u_dut.u_errq.u_err_count.u_ce_rest.g_copy[2].u_copy.word_reg[b%6] ^= 1'b1;
        endcase
      1: case (copy)
          0: u_dut.u_errq.u_err_count.u_ue_rest.g_copy[0].u_copy.word_reg[b%6] ^= 1'b1;
          1: u_dut.u_errq.u_err_count.u_ue_rest.g_copy[1].u_copy.word_reg[b%6] ^= 1'b1;
          default: u_dut.u_errq.u_err_count.u_ue_rest.g_copy[2].u_copy.word_reg[b%6] ^= 1'b1;
        endcase
      2: case (copy)
          0: u_dut.u_errq.u_err_count.u_ce_count.g_copy[0].u_copy.word_reg[b%4] ^= 1'b1;
          1: u_dut.u_errq.u_err_count.u_ce_count.g_copy[1].u_copy.word_reg[b%4] ^= 1'b1;
          default: u_dut.u_errq.u_err_count.u_ce_count.g_copy[2].u_copy.word_reg[b%4] ^= 1'b1;
        endcase
      default: case (copy)
          0: u_dut.u_errq.u_err_count.u_ue_count.g_copy[0].u_copy.word_reg[b%4] ^= 1'b1;
          1: u_dut.u_errq.u_err_count.u_ue_count.g_copy[1].u_copy.word_reg[b%4] ^= 1'b1;
          default: u_dut.u_errq.u_err_count.u_ue_count.g_copy[2].u_copy.word_reg[b%4] ^= 1'b1;
        endcase
    endcase
  endtask

  initial begin
    forever begin
      repeat ($urandom_range(12, 4)) @(negedge clk);
      if (tally_flipping && rst_n) begin
        int held[$];
        int word;
        int copy;
        int b;
        #1;
        held.delete();
        if (u_dut.u_errq.u_err_count.ce_rest != 0) held.push_back(0);
        if (u_dut.u_errq.u_err_count.ue_rest != 0) held.push_back(1);
        if (err_ce_count != 0) held.push_back(2);
        if (err_ue_count != 0) held.push_back(3);
        word = (held.size() > 0 && $urandom_range(3) != 0) ? held[$urandom_range(held.size() - 1)] :
            $urandom_range(3);
        copy = $urandom_range(2);
        b = $urandom_range(5);
        flip_tally_copy(word, copy, b);
        if ($urandom_range(1) == 0) flip_tally_copy(word, (copy + 1 + $urandom_range(1)) % 3, b);
        tally_word_flips[word]++;
        foreach (held[i]) if (held[i] == word) tally_held_flips[word]++;
        tmr_flips++;
      end
    end
  end

  // Two long windows ten frames apart while pay_hwm stays high for about 70,000 cycles. The first
  // readout runs on for the second window, and the drain after it may hold the second start
  // only while that window stays young, so it starts before its first frame is 4,032 frames old.
  task automatic drain_hold_case();
    drain_queue();
    hwm_mode = 3;
    force_w = 2048;
    force_p = 1024;
    force_trigger = 1;
    send_frame(0, 1 << 30);
    repeat (10) send_frame(0, 1 << 30);
    force_trigger = 1;
    send_frame(0, 1 << 30);
    force_w = -1;
    force_p = -1;
    checks++;
    if (queue.size() != 2) fail($sformatf("%0d windows queued of 2", queue.size()));
    repeat (4300) send_frame(0, 1 << 30);
    hwm_mode = 0;
    drain_queue();
  endtask

  // One window, and once it is captured 3,500 frames of one word each, one a cycle, then a silent
  // ADC. The readout falls behind the ring and must end flagged before it reads a frame that the
  // ring has overwritten.
  task automatic short_frame_case();
    int ends_before;
    int waited;
    bit [31:0] window_end;
    drain_queue();
    ends_before = aged_ends;
    force_w = 2048;
    force_p = 1024;
    force_trigger = 1;
    send_frame(0, 1 << 30);
    force_w = -1;
    force_p = -1;
    window_end = slot_ws[queue[0]] + 2048;
    while (seq_less(cur_seq, window_end + 1)) send_frame(0, 1 << 30);
    p_gap = 0;
    short_channel = 15;
    repeat (3500) send_frame(0, 1 << 30);
    short_channel = -1;
    p_gap = 3;
    waited = 0;
    while ((queue.size() > 0 || rd_open) && waited < 100000) begin
      idle_cycle();
      waited++;
    end
    checks++;
    if (aged_ends != ends_before + 1)
      fail($sformatf("%0d readouts ended by their age after a run of one-word frames, 1 due",
                     aged_ends - ends_before));
    drain_queue();
  endtask

  // One or two triggers in the last frames before a silence, pushed only after the watchdog
  // close: in the silence or at a word of the frames after it. Their windows must be padded
  // with the closed frame as a queued window is.
  task automatic late_push_case(int kind);
    int pads_before;
    drain_queue();
    pads_before = late_pads;
    hold_push = 1;
    force_w = 256;
    force_p = 128;
    force_trigger = 1;
    send_frame(0, 1 << 30);
    if (kind % 2 == 1) begin
      if (kind == 3) send_frame(0, 1 << 30);
      force_trigger = 1;
      send_frame(0, 1 << 30);
    end
    force_w = -1;
    force_p = -1;
    hold_push = 0;
    repeat (20 + $urandom_range(200)) idle_cycle();
    idle_cycle();
    watchdog_close();
    checks++;
    if (late_pads != pads_before + 1 + kind % 2)
      fail($sformatf("%0d windows open at the close of %0d", late_pads - pads_before, 1 + kind % 2));
    // in the silence, or at a word of the next frame
    if (kind < 2) begin
      while (unpushed.size() > 0) begin
        repeat (1 + $urandom_range(30)) idle_cycle();
        push_slot(unpushed.pop_front());
      end
      repeat ($urandom_range(40)) idle_cycle();
    end else begin
      repeat ($urandom_range(30)) idle_cycle();
      push_word = $urandom_range(1, 12);
    end
    send_frame(0, 1 << 30);
    while (unpushed.size() > 0) push_slot(unpushed.pop_front());
    push_word = -1;
    repeat (300) send_frame(0, 1 << 30);
    drain_queue();
  endtask

  // cycle watchdog on the readout and the stream
  longint last_progress_cycle = 0;
  int last_samples = 0;
  always @(posedge clk) begin
    if (samples != last_samples || fe_valid) begin
      last_samples = samples;
      last_progress_cycle = cycle;
    end else if (cycle - last_progress_cycle > STALL_LIMIT)
      $fatal(1, "no progress for %0d cycles at cycle %0d", STALL_LIMIT, cycle);
  end

  initial begin
    int mode;
    bit [31:0] start_seq;
    mode = 0;
    start_seq = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    void'($value$plusargs("mode=%d", mode));
    if ($test$plusargs("wrap")) start_seq = 32'hffff_ffff - 3000;
    for (int s = 0; s < 2; s++) begin
      slot_busy[s] = 0;
      slot_ws[s] = 0;
      slot_w[s] = 256;
      slot_padded[s] = 0;
    end

    repeat (3) @(negedge clk);
    rst_n   = 1;
    cur_seq = start_seq;
    // words from the first cycle after reset, triggers only once capture runs
    run_frames(10, 1 << 30, 0, 1);
    repeat (2200 / 16) send_frame(0, 1 << 30);
    dwt_init_busy = 0;
    rice_init_busy = 0;

    // plain traffic
    phase = "plain traffic";
    p_gap = 3;
    run_frames(4000, 2100, 0, 0);
    drain_queue();

    if (mode == 3) begin
      phase = "guard";
      for (int n = 0; n < 12; n++) begin
        guard_upset(n % 3);
        tmr_upset();
        repeat ($urandom_range(3)) send_frame(0, 300);
      end
      drain_queue();
      phase = "after guard";
      run_frames(3000, 600, 0, 0);
      drain_queue();
      repeat (50) idle_cycle();
      checks++;
      if (guard_aborts[0] != guard_planted[0] || guard_aborts[1] != guard_planted[1] ||
          guard_aborts[2] != guard_planted[2] ||
          guard_reports.size() != 0 || stage_pending_ue != 0 || guard_followed != 12 ||
          tmr_fixes != tmr_flips)
        fail($sformatf(
             "guard: %0d, %0d and %0d readouts ended of %0d, %0d and %0d upsets, %0d reports missing, %0d counts missing, %0d exact events after an end, TMR_FIX %0d of %0d flips",
             guard_aborts[0], guard_aborts[1], guard_aborts[2], guard_planted[0], guard_planted[1],
             guard_planted[2],
             guard_reports.size(), stage_pending_ue, guard_followed, tmr_fixes, tmr_flips));
      $display("guard: %0d held responses, %0d position flips and %0d held responses with a window aged behind them ended flagged, %0d exact events after, %0d TMR flips, %0d fixes",
               guard_aborts[0], guard_aborts[1], guard_aborts[2], guard_followed, tmr_flips, tmr_fixes);
      $display("guard: most counted cycles of a readout beyond 16 x W %0d", guard_overhead_max);
      $display("guard: %0d windows queued behind a held readout were still young at their start",
               late_young);
      if (errors == 0 && checks > 0) $display("RESULT tb_capture PASS checks=%0d", checks);
      else $display("RESULT tb_capture FAIL errors=%0d", errors);
      $finish;
    end

    if (mode == 4) begin
      phase = "control";
      for (int n = 0; n < 20; n++) begin
        tmr_control_upset(n % 2);
        ctl_upset(n % 5);
        clear_upset();
        repeat ($urandom_range(3)) send_frame(0, 300);
      end
      for (int n = 0; n < 8; n++) tmr_result_upset(n / 4, n % 2);
      for (int n = 0; n < 6; n++) guard_drop_test(n % 3);
      for (int n = 0; n < 3; n++) rebuild_test();
      for (int n = 0; n < 3; n++) guard_race_test();
      drain_queue();
      phase = "after control";
      run_frames(2000, 600, 0, 0);
      drain_queue();
      phase = "writer";
      for (int n = 0; n < 8; n++) writer_upset(n);
      phase = "after writer";
      run_frames(2000, 600, 0, 0);
      drain_queue();
      repeat (50) idle_cycle();
      checks++;
      if (ctl_ended != ctl_planted || ctl_reports.size() != 0 || ctl_aborts_due != 0 ||
          stage_pending_ue != 0 || tmr_fixes != tmr_flips || guard_drops_seen != 4 ||
          cleared_readouts != 43 || suspect_flagged == 0 || races != 3)
        fail($sformatf(
             "control: readouts ended %p of %p, %0d reports and %0d aborts missing, %0d counts missing, TMR_FIX %0d of %0d flips, %0d guard drops of 4, %0d cleared readouts of 43, %0d flagged samples, %0d start races of 3",
             ctl_ended, ctl_planted, ctl_reports.size(), ctl_aborts_due, stage_pending_ue,
             tmr_fixes, tmr_flips, guard_drops_seen, cleared_readouts, suspect_flagged, races));
      $display("control: readouts ended by the clear %p, %0d cleared readouts, TMR flips %0d by word %p, of the check results %p and %0d of the report waits, fixes %0d, guard drops %0d, start races %0d, writer and table upsets %0d, flagged samples %0d, events %0d",
               ctl_ended, cleared_readouts, tmr_flips, tmr_words_hit, result_words_hit, wait_flips, tmr_fixes, guard_drops_seen,
               races, writer_planted, suspect_flagged, events);
      if (errors == 0 && checks > 0) $display("RESULT tb_capture PASS checks=%0d", checks);
      else $display("RESULT tb_capture FAIL errors=%0d", errors);
      $finish;
    end

    if (mode == 7) begin
      phase = "window field copies";
      hwm_mode = 1;
      for (int n = 0; n < 12; n++) begin
        if (n % 2 == 0) ctl_upset(5 + (n / 2) % 3);
        else queued_copy_upset((n / 2) % 3);
        pause_tmr_upset();
        // one registered comparison and its inverted copy made to differ
        position_pick = 8;
        guard_upset(1);
        position_pick = -1;
        repeat ($urandom_range(3)) send_frame(0, 300);
      end
      hwm_mode = 0;
      drain_queue();
      phase = "after window field copies";
      run_frames(2000, 600, 0, 0);
      drain_queue();
      repeat (50) idle_cycle();
      checks++;
      if (ctl_ended != ctl_planted || copy_ended != copy_planted || copy_planted != 6 ||
          ctl_reports.size() != 0 || ctl_aborts_due != 0 || stage_pending_ue != 0 ||
          tmr_fixes != tmr_flips || guard_aborts[1] != 12 || guard_reports.size() != 0)
        fail($sformatf(
             "window field copies: running readouts ended %p of %p, queued %0d of %0d, %0d reports and %0d aborts missing, %0d counts missing, TMR_FIX %0d of %0d flips, %0d of 12 readouts ended after a comparison flip, %0d guard reports missing",
             ctl_ended, ctl_planted, copy_ended, copy_planted, ctl_reports.size(), ctl_aborts_due,
             stage_pending_ue, tmr_fixes, tmr_flips, guard_aborts[1], guard_reports.size()));
      $display("window field copies: running readouts ended %p, queued readouts ended %0d, pause word flips %0d with %0d fixes, readouts ended after a comparison flip %0d, events %0d",
               ctl_ended, copy_ended, tmr_flips, tmr_fixes, guard_aborts[1], events);
      if (errors == 0 && checks > 0) $display("RESULT tb_capture PASS checks=%0d", checks);
      else $display("RESULT tb_capture FAIL errors=%0d", errors);
      $finish;
    end

    if (mode == 8) begin
      phase = "tally";
      scrub_en = 1;
      flip_mode = 1;
      storm = 1;
      p_tick = 100;
      tally_flipping = 1;
      run_frames(1500, 1000, 0, 0);
      tally_flipping = 0;
      storm = 0;
      p_tick = 6;
      drain_queue();
      flip_mode = 0;
      repeat (200) idle_cycle();
      for (int k = 0; k < 8; k++) begin
        checks++;
        if (ring_reports[k].size() != 0)
          fail($sformatf("%0d error reports of macro %0d never left the unit", ring_reports[k].size(), k));
      end
      checks++;
      if (tmr_fixes != tmr_flips || tmr_flips < 200 || stage_pending_ue != 0 ||
          tally_held_flips[2] == 0 || tally_held_flips[3] == 0)
        fail($sformatf(
             "tally: TMR_FIX %0d of %0d flips, %0d counts missing, flips by word %p, of a word holding a count or carry %p",
             tmr_fixes, tmr_flips, stage_pending_ue, tally_word_flips, tally_held_flips));
      $display("tally: %0d flips, by word %0d %0d %0d %0d, of a word holding a count or carry %0d %0d %0d %0d, fixes %0d, words counted %0d",
               tmr_flips, tally_word_flips[0], tally_word_flips[1], tally_word_flips[2],
               tally_word_flips[3], tally_held_flips[0], tally_held_flips[1], tally_held_flips[2],
               tally_held_flips[3], tmr_fixes, words_counted);
      if (errors == 0 && checks > 0) $display("RESULT tb_capture PASS checks=%0d", checks);
      else $display("RESULT tb_capture FAIL errors=%0d", errors);
      $finish;
    end

    if (mode == 10) begin
      phase = "check result and push mark flips";
      foreach (pair_flips[k]) pair_flips[k] = 0;
      for (int n = 0; n < 3 * PAIR_KINDS; n++) begin
        pair_upset(n % PAIR_KINDS);
        repeat ($urandom_range(3)) send_frame(0, 300);
      end
      phase = "after check result and push mark flips";
      run_frames(2000, 600, 0, 0);
      drain_queue();
      repeat (50) idle_cycle();
      checks++;
      if (tmr_fixes != tmr_flips || tmr_flips != 3 * PAIR_KINDS || stage_pending_ue != 0 ||
          ctl_reports.size() != 0 || ctl_aborts_due != 0 || guard_reports.size() != 0 ||
          cleared_readouts != 0)
        fail($sformatf(
             "check result and push mark flips: TMR_FIX %0d of %0d flips, %0d counts, %0d control reports and %0d aborts pending, %0d guard reports pending, %0d cleared readouts",
             tmr_fixes, tmr_flips, stage_pending_ue, ctl_reports.size(), ctl_aborts_due,
             guard_reports.size(), cleared_readouts));
      $display("check result and push mark flips: %p by kind, %0d fixes, events %0d",
               pair_flips, tmr_fixes, events);
      if (errors == 0 && checks > 0) $display("RESULT tb_capture PASS checks=%0d", checks);
      else $display("RESULT tb_capture FAIL errors=%0d", errors);
      $finish;
    end

    if (mode == 11) begin
      phase = "check bit flips";
      foreach (check_flips[k]) check_flips[k] = 0;
      for (int n = 0; n < 3 * CHECK_KINDS; n++) begin
        check_upset(n % CHECK_KINDS);
        repeat ($urandom_range(3)) send_frame(0, 300);
      end
      phase = "after check bit flips";
      run_frames(2000, 600, 0, 0);
      drain_queue();
      repeat (50) idle_cycle();
      checks++;
      if (tmr_fixes != tmr_flips || tmr_flips != 3 * CHECK_KINDS || stage_pending_ue != 0 ||
          ctl_reports.size() != 0 || ctl_aborts_due != 0 || guard_reports.size() != 0 ||
          cleared_readouts != 0)
        fail($sformatf(
             "check bit flips: TMR_FIX %0d of %0d flips, %0d counts, %0d control reports and %0d aborts pending, %0d guard reports pending, %0d cleared readouts",
             tmr_fixes, tmr_flips, stage_pending_ue, ctl_reports.size(), ctl_aborts_due,
             guard_reports.size(), cleared_readouts));
      $display("check bit flips: %p by kind, %0d fixes, %0d windows padded after a late push, events %0d",
               check_flips, tmr_fixes, late_pads, events);
      if (errors == 0 && checks > 0) $display("RESULT tb_capture PASS checks=%0d", checks);
      else $display("RESULT tb_capture FAIL errors=%0d", errors);
      $finish;
    end

    if (mode == 12) begin
      phase = "check bit flips";
      foreach (wcheck_flips[k]) wcheck_flips[k] = 0;
      scrub_en = 1;
      flip_mode = 1;
      storm = 1;
      p_tick = 100;
      for (int n = 0; n < 4 * WCHECK_KINDS; n++) begin
        wcheck_upset(n % WCHECK_KINDS);
        repeat ($urandom_range(3)) send_frame(0, 300);
      end
      storm = 0;
      p_tick = 6;
      drain_queue();
      flip_mode = 0;
      phase = "after check bit flips";
      run_frames(2000, 600, 0, 0);
      drain_queue();
      repeat (200) idle_cycle();
      for (int k = 0; k < 8; k++) begin
        checks++;
        if (ring_reports[k].size() != 0)
          fail($sformatf("%0d error reports of macro %0d never left the unit", ring_reports[k].size(), k));
      end
      checks++;
      if (tmr_fixes != tmr_flips || tmr_flips != 4 * (WCHECK_KINDS - 1) || stage_pending_ue != 0 ||
          ctl_reports.size() != 0 || ctl_aborts_due != 0 || guard_reports.size() != 0 ||
          cleared_readouts != 0 || suspect_flagged != 0)
        fail($sformatf(
             "check bit flips: TMR_FIX %0d of %0d flips, %0d counts, %0d control reports and %0d aborts pending, %0d guard reports pending, %0d cleared readouts, %0d samples flagged by a failed check",
             tmr_fixes, tmr_flips, stage_pending_ue, ctl_reports.size(), ctl_aborts_due,
             guard_reports.size(), cleared_readouts, suspect_flagged));
      $display("check bit flips: %p by kind, %0d fixes, %0d flagged reads of a word whose write check was flipped, events %0d",
               wcheck_flips, tmr_fixes, reg_flagged, events);
      if (errors == 0 && checks > 0) $display("RESULT tb_capture PASS checks=%0d", checks);
      else $display("RESULT tb_capture FAIL errors=%0d", errors);
      $finish;
    end

    if (mode == 9) begin
      phase = "push after the watchdog";
      for (int n = 0; n < 16; n++) late_push_case(n % 4);
      phase = "after";
      run_frames(1000, 600, 20, 0);
      drain_queue();
      repeat (50) idle_cycle();
      checks++;
      if (guard_reports.size() != 0 || stage_pending_ue != 0 || late_pads != 24)
        fail($sformatf("%0d guard reports and %0d counts missing, %0d windows padded after a late push of 24",
                       guard_reports.size(), stage_pending_ue, late_pads));
      $display("push after the watchdog: %0d windows padded, %0d pads in all, events %0d",
               late_pads, pads, events);
      if (errors == 0 && checks > 0) $display("RESULT tb_capture PASS checks=%0d", checks);
      else $display("RESULT tb_capture FAIL errors=%0d", errors);
      $finish;
    end

    if (mode == 5 || mode == 6) begin
      if (mode == 5) begin
        phase = "drain hold";
        drain_fixed = 1500;
        for (int n = 0; n < 3; n++) drain_hold_case();
        drain_fixed = -1;
      end else begin
        phase = "one-word frames";
        for (int n = 0; n < 2; n++) short_frame_case();
      end
      phase = "after";
      run_frames(2000, 600, 0, 0);
      drain_queue();
      repeat (50) idle_cycle();
      checks++;
      if (guard_reports.size() != 0 || stage_pending_ue != 0 || hold_checks == 0 ||
          (mode == 5 && hold_paused == 0) || (mode == 6 && aged_ends != 2))
        fail($sformatf(
             "%0d guard reports and %0d counts missing, %0d drain pause checks with %0d paused, %0d readouts ended by age",
             guard_reports.size(), stage_pending_ue, hold_checks, hold_paused, aged_ends));
      $display("events %0d, oldest first frame at a start %0d frames, %0d drain pause checks with %0d paused, %0d readouts ended by age",
               events, start_age_max, hold_checks, hold_paused, aged_ends);
      if (errors == 0 && checks > 0) $display("RESULT tb_capture PASS checks=%0d", checks);
      else $display("RESULT tb_capture FAIL errors=%0d", errors);
      $finish;
    end

    // missing channels, short frames and gaps
    phase = "missing channels";
    p_missing = 10;
    p_short = 5;
    p_gap = 20;
    run_frames(5000, 1500, 0, 0);
    drain_queue();
    p_missing = 0;
    p_short = 0;
    p_gap = 3;

    // payload backpressure
    phase = "backpressure";
    hwm_mode = (mode == 1) ? 2 : 1;
    run_frames(5000, 1200, 0, 0);
    drain_queue();
    phase = "held backpressure";
    hwm_mode = 2;
    pay_hwm = 1;
    run_frames(6000, 900, 0, 0);
    hwm_mode = 0;
    drain_queue();

    // no descriptor
    phase = "no descriptor";
    p_desc_low = 50;
    run_frames(4000, 800, 0, 0);
    p_desc_low = 0;
    drain_queue();

    // a slow ADC lets the readout catch up with the writer
    phase = "slow adc";
    p_gap = 75;
    run_frames(2500, 400, 0, 0);
    drain_queue();
    p_gap = 3;

    // the ADC stops and stays silent with two events queued
    phase = "long silence";
    for (int n = 0; n < 3; n++) long_silence();
    drain_queue();

    // watchdog padding with events queued
    phase = "watchdog";
    run_frames(6000, 700, 1500, 0);
    drain_queue();

    // upsets in the rings, with the scrubber on
    phase = "upsets";
    flip_mode = (mode == 2) ? 2 : 1;
    scrub_en = 1;
    run_frames(6000, 1000, 0, 0);
    drain_queue();
    flip_mode = 0;

    // upsets in the packer and the readout buffer
    phase = "register upsets";
    flip_mode = 3;
    run_frames(14000, 500, 0, 0);
    drain_queue();
    flip_mode = 0;
    checks++;
    if (reg_flips == 0 || reg_flagged == 0 || fixed_reads == 0 || fixes_seen == 0 ||
        two_lane_words_ce == 0 || two_lane_words_ue == 0 || pad_flips == 0)
      fail($sformatf(
           "register upsets: %0d flips, %0d flagged samples, %0d corrected samples read, %0d and %0d words with two lanes in error (ce, ue), %0d padded samples flipped",
           reg_flips, reg_flagged, fixed_reads + fixes_seen, two_lane_words_ce, two_lane_words_ue,
           pad_flips));
    repeat (50) idle_cycle();
    checks++;
    if (stage_pending_ce != 0 || stage_pending_ue != 0 || stage_report_addr[0].size() != 0 ||
        stage_report_addr[1].size() != 0 || flag_due.size() != 0 || fix_due.size() != 0 ||
        stage_counted_ce != stage_due_ce || stage_counted_ue != stage_due_ue)
      fail($sformatf(
           "staging flips %0d: ce %0d of %0d counted, ue %0d of %0d counted, %0d and %0d reports missing, %0d flipped samples not flagged, %0d corrected samples not read",
           reg_flips, stage_counted_ce, stage_due_ce, stage_counted_ue, stage_due_ue,
           stage_report_addr[0].size(), stage_report_addr[1].size(), flag_due.size(),
           fix_due.size()));
    for (int k = 0; k < 4; k++) begin
      for (int u = 0; u < 2; u++) begin
        checks++;
        if (stage_kind_flips[k][u] == 0)
          fail($sformatf("no staging flip of kind %0d with %s", k, u ? "ue" : "ce"));
      end
    end
    $display("staging flips (ce/ue): packer %0d/%0d, buffer %0d/%0d, last sample %0d/%0d, staging word %0d/%0d, two-lane words %0d/%0d, padded samples %0d, counted ce %0d ue %0d, corrected samples read %0d, flagged buffer samples %0d",
             stage_kind_flips[0][0], stage_kind_flips[0][1], stage_kind_flips[1][0],
             stage_kind_flips[1][1], stage_kind_flips[2][0], stage_kind_flips[2][1],
             stage_kind_flips[3][0], stage_kind_flips[3][1], two_lane_words_ce, two_lane_words_ue,
             pad_flips, stage_counted_ce,
             stage_counted_ue, fixed_reads + fixes_seen, flags_seen);

    // a storm of uncorrectable words with a scrub read every cycle
    phase = "storm";
    storm = 1;
    p_tick = 100;
    run_frames(1500, 1 << 30, 0, 0);
    storm  = 0;
    p_tick = 6;
    drain_queue();

    // everything at once
    phase = "everything";
    p_missing = 5;
    p_short = 3;
    p_gap = 10;
    hwm_mode = 1;
    p_desc_low = 10;
    flip_mode = 1;
    run_frames(8000, 600, 3000, 0);
    p_desc_low = 0;
    hwm_mode   = 0;
    drain_queue();
    flip_mode = 0;

    phase = "reset in traffic";
    reset_in_traffic();
    phase = "after reset";
    run_frames(3000, 1000, 0, 0);
    drain_queue();

    repeat (200) idle_cycle();
    for (int k = 0; k < 8; k++) begin
      checks++;
      if (ring_reports[k].size() != 0)
        fail($sformatf(
             "%0d error reports of macro %0d never left the unit", ring_reports[k].size(), k));
    end
    begin
      int keys[$];
      foreach (flip_count[key]) keys.push_back(key);
      foreach (keys[i]) purge_upset(keys[i]);
    end

    $display(
        "capture: events %0d drops %0d samples %0d pads %0d fills %0d hwm-cycles %0d upsets %0d read %0d reports %0d/%0d resets %0d counted %0d register flips %0d flagged %0d",
        events, drops, samples, pads, fills, pauses_held, flips_planted, upsets_read, reports_ce,
        reports_ue, resets, words_counted, reg_flips, reg_flagged);
    $display("guard: most counted cycles of a readout beyond 16 x W %0d", guard_overhead_max);
    if (errors == 0 && checks > 0) $display("RESULT tb_capture PASS checks=%0d", checks);
    else $display("RESULT tb_capture FAIL errors=%0d", errors);
    $finish;
  end

endmodule
