`timescale 1ns / 1ps
`include "crs_defs.vh"

module tb_trigger;

  localparam int CHANNELS = 16;
  localparam int SLOT_W = `CRS_SLOT_W;
  localparam int HIT_LATENCY = 4;
  localparam longint CYCLE_LIMIT = 2000000;
  localparam int STALL_LIMIT = 5000;

  logic                clk = 1'b0;
  logic                rst_n = 1'b0;
  logic                fe_valid = 1'b0;
  logic [         3:0] fe_channel = '0;
  logic [        13:0] fe_sample = '0;
  logic [        31:0] fe_ms = '0;
  logic                fe_frame_start = 1'b0;
  logic [        15:0] fe_end_mask = '1;
  logic [        31:0] fe_seq = '0;
  logic                fe_ue_valid = 1'b0;
  logic [         3:0] fe_ue_channel = '0;
  logic                wd_fire = 1'b0;
  logic [        47:0] time_frame = '0;
  logic [       127:0] cfg_thresh = {16{8'h50}};
  logic [         4:0] cfg_coinc_count = 5'd2;
  logic [        15:0] cfg_coinc_window = 16'd64;
  logic [        15:0] cfg_holdoff = 16'd100;
  logic [        11:0] cfg_w = 12'd256;
  logic [        10:0] cfg_p = 11'd128;
  logic [         7:0] cfg_generation = 8'd1;
  logic                cfg_bank_sel = 1'b0;
  logic [        23:0] cfg_lowconf = 24'h123;
  logic [         3:0] cfg_hp_shift = 4'd2;
  logic [        31:0] cfg_ms_min = 32'h100;
  logic                cfg_apply = 1'b0;
  logic                cfg_commit = 1'b0;
  logic [        31:0] bank_id = 32'hBEEF_1234;
  logic [        13:0] bank_trees = {7'd40, 7'd64};
  logic [         7:0] bank_classes = {4'd3, 4'd8};
  logic                ctrl_trig_en = 1'b1;
  logic                cap_ready = 1'b1;
  logic [        31:0] cap_first_seq = '0;
  logic [         1:0] slot_free = '0;
  logic                time_late = 1'b0;
  logic [        31:0] triggers_count = '0;
  logic                cnt_clear = 1'b0;
  logic                scrub_en = 1'b1;
  logic                scrub_tick = 1'b0;
  logic                thr_rd_valid = 1'b0;
  logic                thr_rd_slot = 1'b0;
  logic [         3:0] thr_rd_channel = '0;

  wire  [        15:0] freeze_mask;
  wire                 boundary;
  wire                 settings_hold;
  wire [          4:0] settings_lag;
  wire                 trig_valid;
  wire                 trig_slot;
  wire  [2*SLOT_W-1:0] slot_info;
  wire                 thr_rsp_valid;
  wire  [        47:0] thr_rsp_data;
  wire                 thr_rsp_ue;
  wire                 cnt_trigger;
  wire                 cnt_drop_slot;
  wire                 cnt_retrigger;
  wire                 cnt_cand_expired;
  wire                 tmr_fix;
  wire                 err_valid;
  wire                 err_ue;
  wire  [         5:0] err_mem;
  wire  [        15:0] err_addr;
  wire [2:0] err_ce_count;
  wire [2:0] err_ue_count;
  wire err_lost;

  crs_trigger u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .fe_valid(fe_valid),
      .fe_channel(fe_channel),
      .fe_sample(fe_sample),
      .fe_ms(fe_ms),
      .fe_frame_start(fe_frame_start),
      .fe_end_mask(fe_end_mask),
      .fe_seq(fe_seq),
      .fe_ue_valid(fe_ue_valid),
      .fe_ue_channel(fe_ue_channel),
      .wd_fire(wd_fire),
      .time_frame(time_frame),
      .cfg_thresh(cfg_thresh),
      .cfg_coinc_count(cfg_coinc_count),
      .cfg_coinc_window(cfg_coinc_window),
      .cfg_holdoff(cfg_holdoff),
      .cfg_w(cfg_w),
      .cfg_p(cfg_p),
      .cfg_generation(cfg_generation),
      .cfg_bank_sel(cfg_bank_sel),
      .cfg_lowconf(cfg_lowconf),
      .cfg_hp_shift(cfg_hp_shift),
      .cfg_ms_min(cfg_ms_min),
      .cfg_apply(cfg_apply),
      .cfg_commit(cfg_commit),
      .bank_id(bank_id),
      .bank_trees(bank_trees),
      .bank_classes(bank_classes),
      .ctrl_trig_en(ctrl_trig_en),
      .cap_ready(cap_ready),
      .cap_first_seq(cap_first_seq),
      .slot_free(slot_free),
      .time_late(time_late),
      .triggers_count(triggers_count),
      .cnt_clear(cnt_clear),
      .scrub_en(scrub_en),
      .scrub_tick(scrub_tick),
      .freeze_mask(freeze_mask),
      .boundary(boundary),
      .settings_hold(settings_hold),
      .settings_lag(settings_lag),
      .trig_valid(trig_valid),
      .trig_slot(trig_slot),
      .slot_info(slot_info),
      .thr_rd_valid(thr_rd_valid),
      .thr_rd_slot(thr_rd_slot),
      .thr_rd_channel(thr_rd_channel),
      .thr_rsp_valid(thr_rsp_valid),
      .thr_rsp_data(thr_rsp_data),
      .thr_rsp_ue(thr_rsp_ue),
      .cnt_trigger(cnt_trigger),
      .cnt_drop_slot(cnt_drop_slot),
      .cnt_retrigger(cnt_retrigger),
      .cnt_cand_expired(cnt_cand_expired),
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

  // stream events reach the decision stage HIT_LATENCY cycles after they are driven
  typedef struct {
    longint      when;
    bit          word;
    bit          fill;
    bit          wd;
    int          channel;
    bit          over;
    longint      thr;
    bit          frame_start;
    bit          frame_error;
    int unsigned seq;
    longint      time_value;
    bit          ue;
  } stream_t;
  stream_t stream[$];
  stream_t fill_queue[$];

  typedef struct {
    bit          taken;
    bit          announced;
    bit          capturing;
    bit          fresh;
    bit [15:0]   pending;
    longint      time_value;
    int unsigned ws;
    int          w;
    int          p;
    int          gen;
    bit          bank;
    bit [15:0]   mask;
    bit [7:0]    flags;
    int unsigned event_number;
    int          lowconf;
    int          bank_id_value;
    int          classes;
    int          trees;
    longint      thr[CHANNELS];
  } slot_t;

  slot_t              slots                [2];
  int                 settle;
  int                 lag;
  int                 settle_skip;
  int                 line_skip;
  bit                 drop_seen;
  bit                 cand_open;
  bit                 cand_retrig;
  int unsigned        cand_t0;
  longint             cand_time;
  bit          [15:0] cand_mask;
  int                 cand_count;
  bit                 hold_valid;
  int unsigned        hold_t0;
  int                 hold_len;
  bit                 latest_valid;
  int                 latest_slot;
  bit                 late_pending;
  // every frame error and FE_UE span since reset, so that any earlier one can fall in a window
  int unsigned        ferr_list            [$];
  int unsigned        ue_start_list        [$];
  int unsigned        ue_until_list        [$];
  int                 older;
  bit                 fill_busy;
  bit                 wd_fill;
  // after an apply in a watchdog fill the words complete the snapshots with the fill's product
  bit                 fill_held;
  bit          [127:0] fill_thresh;
  longint             fill_ms_min;
  bit                 announce_valid;
  int                 announce_slot;
  int                 snap_busy;

  longint             cycle = 0;
  longint             edge_count = 0;
  longint             last_progress = 0;
  int                 checks = 0;
  int                 errors = 0;
  int                 seed = 1;
  int                 n_trigger = 0;
  int                 n_drop = 0;
  int                 n_retrigger = 0;
  int                 n_expired = 0;
  int                 n_announce = 0;
  int                 n_snapshot_reads = 0;
  int                 snapshot_reads_before = 0;
  bit          [ 7:0] announced_flags = '0;
  bit                 auto_free = 1'b1;
  int                 free_delay = 300;
  longint             free_at              [2];

  function automatic int tmul(int channel);
    int t = int'(cfg_thresh[channel*8+:8]);
    return t * t;
  endfunction

  task automatic model_reset();
    count_trigger = 0;
    count_drop = 0;
    count_retrigger = 0;
    count_expired = 0;
    count_take = -1;
    for (int s = 0; s < 2; s++) begin
      slots[s]   = '{default: 0};
      free_at[s] = -1;
    end
    settle = 0;
    lag = 0;
    settle_skip = 0;
    line_skip = 0;
    drop_seen = 0;
    cand_open = 0;
    cand_retrig = 0;
    cand_mask = '0;
    cand_count = 0;
    hold_valid = 0;
    latest_valid = 0;
    late_pending = 0;
    ferr_list.delete();
    ue_start_list.delete();
    ue_until_list.delete();
    older = 0;
    fill_busy = 0;
    wd_fill = 0;
    fill_held = 0;
    fill_thresh = cfg_thresh;
    fill_ms_min = cfg_ms_min;
    announce_valid = 0;
    snap_busy = 2 * CHANNELS;
    stream.delete();
    fill_queue.delete();
  endtask

  function automatic bit pending_empty(int s);
    return slots[s].pending == 16'h0;
  endfunction

  function automatic void fail(string text);
    $error("cycle %0d: %s", cycle, text);
    errors++;
  endfunction

  // model of one decision cycle, direct inputs as they are now
  bit exp_trigger;
  bit exp_drop;
  bit exp_retrigger;
  bit exp_expired;
  // count pulses leave a cycle after the decision
  bit count_trigger;
  bit count_drop;
  bit count_retrigger;
  bit count_expired;
  int count_take = -1;
  int last_take = -1;
  // a planted check failure: check_bad in this decision, check_fail_reg in the next one
  bit plant_now = 0;
  bit check_fail_now = 0;

  task automatic model_cycle(bit fe_valid_now);
    stream_t e = '{default: 0};
    bit has;
    bit [15:0] pending_before;
    bit fill_now;
    bit expire, cancel, open_now, allowed, hit_ok, join_hit, first, qualify, trigger, retrigger;
    bit [15:0] mask_now;
    int count_now;
    int unsigned t0_now, age;
    longint time_now;
    bit in_holdoff, retrig_now;
    int settle_now;
    int lag_event, lag_next;
    bit apply_frame;
    bit [1:0] free;
    int take;
    bit frame_error_now, ue_now;
    bit [1:0] complete, waiting;
    bit announce0, announce1;
    bit [15:0] pending_any;
    int fill_channel;
    pending_before = slots[0].pending | slots[1].pending;
    fill_channel   = 0;
    for (int c = CHANNELS - 1; c >= 0; c--) if (pending_before[c]) fill_channel = c;
    fill_now = wd_fill && !fill_busy && pending_before != 0 && !fe_valid_now;
    if (fill_now) begin
      stream_t f = '{default: 0};
      f.when = edge_count + HIT_LATENCY;
      f.fill = 1;
      f.channel = fill_channel;
      f.thr = longint'(fill_thresh[fill_channel*8+:8]) * fill_thresh[fill_channel*8+:8] * fill_ms_min;
      fill_queue.push_back(f);
    end
    has = stream.size() > 0 && stream[0].when == edge_count;
    if (!has && fill_queue.size() > 0 && fill_queue[0].when == edge_count) begin
      e = fill_queue.pop_front();
    end
    if (has) e = stream.pop_front();

    // the failure's cycle cancels the candidate without expiring it
    expire = cand_open && e.word && (e.seq - cand_t0) >= int'(cfg_coinc_window) && !check_fail_now;
    cancel = cand_open && (e.wd || !ctrl_trig_en || check_fail_now);
    // frames ahead of a COMMIT write, a TRIG_EN clear that cancels or a DROP_DESC of a capture
    lag_event = drop_seen ? 24 : cfg_commit ? 24 : (cand_open && !ctrl_trig_en) ? 23 : 0;
    drop_seen = (slot_free[0] && slots[0].capturing) || (slot_free[1] && slots[1].capturing);
    lag_next = lag_event > lag - int'(lag > 0) ? lag_event : lag - int'(lag > 0);
    apply_frame = e.word && e.frame_start && lag == 0 && lag_event == 0;
    open_now = cand_open && !expire && !cancel;
    // the word that starts a frame counts that frame
    settle_now = settle + int'(e.word && e.frame_start && settle < 4095 && settle_skip == 0);
    // a failed check already turns away the word at the hit stage in its cycle
    allowed = ctrl_trig_en && cap_ready && (check_fail_now ? 0 : settle_now) >= int'(cfg_p) && !cfg_apply &&
              snap_busy == 0;
    hit_ok = e.word && e.over && allowed;
    join_hit = open_now && hit_ok && !cand_mask[e.channel];
    first = !open_now && hit_ok;
    mask_now = first ? (16'h1 << e.channel) : (cand_mask | (join_hit ? (16'h1 << e.channel) : 16'h0));
    count_now = first ? 1 : cand_count + join_hit;
    t0_now = first ? e.seq : cand_t0;
    time_now = first ? e.time_value : cand_time;
    in_holdoff = hold_valid && !check_fail_now && (e.seq - hold_t0) < hold_len;
    retrig_now = first ? in_holdoff : cand_retrig;
    qualify = (first || join_hit) && count_now >= int'(cfg_coinc_count);
    trigger = qualify && !retrig_now;
    retrigger = qualify && retrig_now;
    free = {!slots[1].taken || slot_free[1], !slots[0].taken || slot_free[0]};
    take = !trigger ? -1 : free[0] ? 0 : free[1] ? 1 : -1;
    last_take = take;

    // TRIGGERS takes the last trigger now, and a clear meeting it leaves the counter at 1
    if (count_trigger && cnt_clear && count_take >= 0) slots[count_take].event_number = 1;
    exp_trigger = trigger;
    exp_drop = trigger && take < 0;
    exp_retrigger = retrigger;
    exp_expired = expire;

    // a frame start reports the frame before it, a watchdog close the frame it closes
    frame_error_now = (e.word || e.wd) && e.frame_error;
    ue_now = e.word && e.ue;
    // a failed check marks an FE_UE span as a front-end UE does, but flags no held slot
    if (check_fail_now && !e.word) fail("model: no word at the hit stage in the check failure's cycle");

    // announcement from the state before this edge
    pending_any = slots[0].pending | slots[1].pending;
    for (int s = 0; s < 2; s++) begin
      complete[s] = slots[s].taken && !slots[s].announced && pending_empty(s);
      waiting[s]  = slots[s].taken && !slots[s].announced;
    end
    announce0 = complete[0] && !(waiting[1] && older == 1);
    announce1 = complete[1] && !(waiting[0] && older == 0) && !announce0;

    // held slots
    for (int s = 0; s < 2; s++) begin
      if (slots[s].taken && !slot_free[s] && take != s) begin
        int unsigned slot_age = e.seq - slots[s].ws;
        bit was_capturing = slots[s].capturing;
        if (s == 0 ? announce0 : announce1) slots[s].announced = 1;
        // errors from before the trigger reach the flags a cycle after it
        if (slots[s].fresh) begin
          foreach (ferr_list[i])
            if ((ferr_list[i] - slots[s].ws) < slots[s].w) slots[s].flags[`CRS_SFLAG_FRAME_ERR] = 1;
          foreach (ue_start_list[i])
            if ($signed(ue_until_list[i] - slots[s].ws) >= 0 &&
                $signed(ue_start_list[i] - slots[s].ws) < slots[s].w)
              slots[s].flags[`CRS_SFLAG_FE_UE] = 1;
          slots[s].fresh = 0;
        end
        if (e.wd && slots[s].capturing) begin
          slots[s].capturing = 0;
          slots[s].flags[`CRS_SFLAG_WATCHDOG] = 1;
        end
        if (e.word && e.frame_start && slot_age >= slots[s].w) slots[s].capturing = 0;
        // frames after a watchdog close are not part of the padded window
        if (was_capturing && frame_error_now && (e.wd ? slot_age : slot_age - 1) < slots[s].w)
          slots[s].flags[`CRS_SFLAG_FRAME_ERR] = 1;
        if (was_capturing && ue_now && slot_age < slots[s].w) slots[s].flags[`CRS_SFLAG_FE_UE] = 1;
        if (retrigger && latest_valid && latest_slot == s) slots[s].flags[`CRS_SFLAG_RETRIGGER] = 1;
      end
    end

    // snapshot fill
    // every slot that waits for the channel takes the word
    for (int s = 0; s < 2; s++)
      if ((e.word || e.fill) && slots[s].pending[e.channel] && !slot_free[s] && take != s) begin
        slots[s].thr[e.channel] = e.thr;
        slots[s].pending[e.channel] = 0;
      end

    // frees
    for (int s = 0; s < 2; s++)
      if (slot_free[s] && take != s) begin
        slots[s].taken = 0;
        slots[s].announced = 0;
        slots[s].capturing = 0;
        slots[s].pending = '0;
      end

    // new trigger
    if (take >= 0) begin
      int unsigned first_age = t0_now - cap_first_seq;
      bit clamp = $signed(first_age) < int'(cfg_p);
      slot_t n = '{default: 0};
      n.taken = 1;
      n.pending = 16'hFFFF;
      n.time_value = time_now;
      n.ws = clamp ? cap_first_seq : t0_now - cfg_p;
      n.p = !clamp ? int'(cfg_p) : $signed(first_age) < 0 ? 0 : int'(first_age);
      n.w = int'(cfg_w);
      n.capturing = (e.seq - n.ws) < n.w;
      n.gen = cfg_generation;
      n.bank = cfg_bank_sel;
      n.mask = mask_now;
      n.flags[`CRS_SFLAG_PRETRIG_SHORT] = clamp;
      n.flags[`CRS_SFLAG_TIME_LATE] = late_pending || time_late;
      n.flags[`CRS_SFLAG_FE_UE] = plant_now;
      n.fresh = 1;
      n.event_number = (cnt_clear ? 0 : triggers_count) + 1 + int'(count_trigger);
      n.lowconf = cfg_lowconf;
      n.bank_id_value = cfg_bank_sel ? bank_id[31:16] : bank_id[15:0];
      n.classes = cfg_bank_sel ? bank_classes[7:4] : bank_classes[3:0];
      n.trees = cfg_bank_sel ? bank_trees[13:7] : bank_trees[6:0];
      older = (slots[1-take].taken && !slot_free[1-take]) ? 1 - take : take;
      slots[take] = n;
    end else if (slot_free[older]) begin
      older = 1 - older;
    end

    // candidate, hold-off and histories
    if (qualify || (!open_now && !first)) cand_open = 0;
    else if (first || join_hit) cand_open = 1;
    if (first || join_hit) begin
      cand_mask  = mask_now;
      cand_count = count_now;
    end
    if (first) begin
      cand_t0 = e.seq;
      cand_time = e.time_value;
      cand_retrig = in_holdoff;
    end
    if (trigger) begin
      hold_valid = 1;
      hold_t0 = t0_now;
      hold_len = int'(cfg_holdoff);
      latest_valid = take >= 0;
      latest_slot = take < 0 ? 0 : take;
      late_pending = 0;
    end else begin
      if (check_fail_now || (e.word && hold_valid && !in_holdoff)) hold_valid = 0;
      if (slot_free[latest_slot]) latest_valid = 0;
      if (time_late) late_pending = 1;
    end
    if (frame_error_now) ferr_list.push_back(e.wd ? e.seq : e.seq - 1);
    if (ue_now || check_fail_now) begin
      ue_start_list.push_back(e.seq);
      ue_until_list.push_back(e.seq + (1 << (cfg_hp_shift + 3)));
    end
    if (ferr_list.size() > 4096) void'(ferr_list.pop_front());
    if (ue_start_list.size() > 4096) begin
      void'(ue_start_list.pop_front());
      void'(ue_until_list.pop_front());
    end
    if (cfg_apply) settle = int'(apply_frame);
    else if (check_fail_now) settle = 0;
    else if (e.word && e.frame_start && settle < 4095 && settle_skip == 0) settle++;
    settle_skip = cfg_apply ? lag_next : (settle_skip > 0 ? settle_skip - 1 : 0);
    line_skip = cfg_apply ? (lag_next > 9 ? lag_next - 9 : 0) : (line_skip > 0 ? line_skip - 1 : 0);
    lag = lag_next;
    if (snap_busy > 0) snap_busy--;

    if (fill_now) fill_busy = 1;
    else if (e.fill) fill_busy = 0;
    if (!wd_fill) begin
      fill_thresh = cfg_thresh;
      fill_ms_min = cfg_ms_min;
    end
    fill_held = (fill_held || (cfg_apply && wd_fill)) && pending_before != 0 && (wd_fill || e.wd);
    if (e.wd && pending_before != 0) wd_fill = 1;
    else if (pending_before == 0) wd_fill = 0;

    announce_valid = announce0 || announce1;
    announce_slot  = announce1;
  endtask

  // checks of one cycle, against the model state before this edge
  task automatic check_cycle();
    bit [15:0] freeze_expect;
    bit boundary_expect;
    bit any_capturing = slots[0].capturing || slots[1].capturing;
    if (cnt_trigger != count_trigger || cnt_drop_slot != count_drop ||
        cnt_retrigger != count_retrigger || cnt_cand_expired != count_expired)
      fail($sformatf(
           "counts trigger/drop/retrigger/expired expected %0b%0b%0b%0b seen %0b%0b%0b%0b",
           count_trigger,
           count_drop,
           count_retrigger,
           count_expired,
           cnt_trigger,
           cnt_drop_slot,
           cnt_retrigger,
           cnt_cand_expired
           ));
    checks++;
    n_trigger += cnt_trigger;
    n_drop += cnt_drop_slot;
    n_retrigger += cnt_retrigger;
    n_expired += cnt_cand_expired;
  endtask

  task automatic check_state();
    bit [15:0] freeze_expect;
    bit boundary_expect;
    bit any_capturing = slots[0].capturing || slots[1].capturing;
    stream_t held = '{default: 0};
    bit starts;
    bit expire_held;
    bit capture_held = 0;
    // The freeze is for the word now in the hit stage. Its frame start already ends a capture
    // past the window and a candidate past its coincidence window.
    if (stream.size() > 0 && stream[0].when == edge_count + 1) held = stream[0];
    starts = held.word && held.frame_start;
    expire_held = cand_open && starts && (held.seq - cand_t0) >= int'(cfg_coinc_window);
    for (int s = 0; s < 2; s++)
      if (slots[s].capturing && !(starts && (held.seq - slots[s].ws) >= slots[s].w))
        capture_held = 1;
    freeze_expect   = (cand_open && !expire_held && !check_fail_now ? cand_mask : 16'h0) | {16{capture_held}};
    // a snapshot left to the watchdog fill holds no boundary
    boundary_expect = !cand_open && !any_capturing && (wd_fill || (slots[0].pending | slots[1].pending) == 0);
    checks++;
    if (freeze_mask !== freeze_expect || boundary !== boundary_expect)
      fail($sformatf(
           "freeze %h boundary %0b expected %h %0b",
           freeze_mask,
           boundary,
           freeze_expect,
           boundary_expect
           ));
    checks++;
    if (settings_hold !== (line_skip != 0))
      fail($sformatf("settings_hold %0b expected %0b", settings_hold, line_skip != 0));
    for (int s = 0; s < 2; s++) begin
      logic [SLOT_W-1:0] info = slot_info[s*SLOT_W+:SLOT_W];
      checks++;
      if (info[`CRS_SLOT_VALID] !== slots[s].taken || info[`CRS_SLOT_CAPTURING] !== slots[s].capturing)
        fail($sformatf(
             "slot %0d valid/capturing %0b%0b expected %0b%0b",
             s,
             info[`CRS_SLOT_VALID],
             info[`CRS_SLOT_CAPTURING],
             slots[s].taken,
             slots[s].capturing
             ));
      if (slots[s].taken && info[`CRS_SLOT_FLAGS_MSB:`CRS_SLOT_FLAGS_LSB] !== slots[s].flags)
        fail($sformatf(
             "slot %0d flags %h expected %h",
             s,
             info[`CRS_SLOT_FLAGS_MSB:`CRS_SLOT_FLAGS_LSB],
             slots[s].flags
             ));
    end
  endtask

  task automatic check_slot_fields(int s);
    logic [SLOT_W-1:0] info = slot_info[s*SLOT_W+:SLOT_W];
    checks++;
    if (info[`CRS_SLOT_TIME_MSB:`CRS_SLOT_TIME_LSB] !== 48'(slots[s].time_value) ||
        info[`CRS_SLOT_WS_MSB:`CRS_SLOT_WS_LSB] !== slots[s].ws ||
        info[`CRS_SLOT_W_MSB:`CRS_SLOT_W_LSB] !== 12'(slots[s].w) ||
        info[`CRS_SLOT_P_MSB:`CRS_SLOT_P_LSB] !== 11'(slots[s].p) ||
        info[`CRS_SLOT_GEN_MSB:`CRS_SLOT_GEN_LSB] !== 8'(slots[s].gen) ||
        info[`CRS_SLOT_BANK] !== slots[s].bank ||
        info[`CRS_SLOT_HIT_MSB:`CRS_SLOT_HIT_LSB] !== slots[s].mask ||
        info[`CRS_SLOT_EVENT_MSB:`CRS_SLOT_EVENT_LSB] !== slots[s].event_number ||
        info[`CRS_SLOT_LOWCONF_MSB:`CRS_SLOT_LOWCONF_LSB] !== 24'(slots[s].lowconf) ||
        info[`CRS_SLOT_BANK_ID_MSB:`CRS_SLOT_BANK_ID_LSB] !== 16'(slots[s].bank_id_value) ||
        info[`CRS_SLOT_CLASSES_MSB:`CRS_SLOT_CLASSES_LSB] !== 4'(slots[s].classes) ||
        info[`CRS_SLOT_TREES_MSB:`CRS_SLOT_TREES_LSB] !== 7'(slots[s].trees))
      fail($sformatf(
           "slot %0d fields: time %0d/%0d ws %0d/%0d w %0d/%0d p %0d/%0d gen %0d/%0d mask %h/%h event %0d/%0d",
           s,
           info[`CRS_SLOT_TIME_MSB:`CRS_SLOT_TIME_LSB],
           slots[s].time_value,
           info[`CRS_SLOT_WS_MSB:`CRS_SLOT_WS_LSB],
           slots[s].ws,
           info[`CRS_SLOT_W_MSB:`CRS_SLOT_W_LSB],
           slots[s].w,
           info[`CRS_SLOT_P_MSB:`CRS_SLOT_P_LSB],
           slots[s].p,
           info[`CRS_SLOT_GEN_MSB:`CRS_SLOT_GEN_LSB],
           slots[s].gen,
           info[`CRS_SLOT_HIT_MSB:`CRS_SLOT_HIT_LSB],
           slots[s].mask,
           info[`CRS_SLOT_EVENT_MSB:`CRS_SLOT_EVENT_LSB],
           slots[s].event_number
           ));
  endtask

  // snapshot read-back of an announced slot, through the read port
  typedef struct {
    longint when;
    int     slot;
    int     channel;
    longint value;
  } read_t;
  read_t reads[$];

  task automatic check_reads();
    if (reads.size() > 0 && reads[0].when == edge_count) begin
      read_t r = reads.pop_front();
      checks++;
      n_snapshot_reads++;
      if (!thr_rsp_valid || thr_rsp_ue || thr_rsp_data !== 48'(r.value))
        fail($sformatf(
             "snapshot slot %0d ch %0d: expected %0d seen valid %0b ue %0b %0d",
             r.slot,
             r.channel,
             r.value,
             thr_rsp_valid,
             thr_rsp_ue,
             thr_rsp_data
             ));
    end
  endtask

  // stimulus state
  int unsigned        seq_drive = 0;
  bit                 seq_started = 0;
  longint             time_drive = 0;
  bit          [15:0] present = 16'hFFFF;
  bit                 drive_valid;
  int                 drive_channel;
  int                 drive_z;
  longint             drive_ms;
  bit                 drive_ue;
  bit                 drive_wd;
  bit                 drive_start;
  bit                 drive_error;
  int                 read_channel = -1;
  int                 read_slot = 0;

  // TMR copy upsets and the corrections reported for them
  bit                 upsets = 0;
  int                 flips = 0;
  int                 fixes = 0;

  always @(posedge clk) if (tmr_fix) fixes++;

  // One flipped bit in one hit lane at a time, at least 8 cycles apart so that two lanes never
  // hold a flipped copy of one word. The model checks every decision, and no correction is counted.
  bit                 lane_upsets = 0;
  int                 lane_flips = 0;
  longint             lane_flip_cycle = 0;

`define FLIP_LANE(lane, path) \
    begin \
      index = $urandom_range($bits(u_dut.u_hit.g_lane[lane].path.word_reg) - 1, 0); \
      u_dut.u_hit.g_lane[lane].path.word_reg[index] = ~u_dut.u_hit.g_lane[lane].path.word_reg[index]; \
    end

`define FLIP_LANE_REG(lane) \
    case (register) \
      0: `FLIP_LANE(lane, u_s1) \
      1: `FLIP_LANE(lane, u_s2) \
      2: `FLIP_LANE(lane, u_s3) \
      default: `FLIP_LANE(lane, u_out) \
    endcase

  task automatic flip_lane(int lane, int register);
    int index;
    case (lane)
      0: `FLIP_LANE_REG(0)
      1: `FLIP_LANE_REG(1)
      default: `FLIP_LANE_REG(2)
    endcase
  endtask

  // inputs for the next edge
  task automatic step(bit valid, int channel, int z, longint ms, bit start, bit wd, bit ue);
    stream_t e;
    @(negedge clk);
    cycle++;
    if (cycle > CYCLE_LIMIT) $fatal(1, "cycle limit reached");
    if (cycle - last_progress > STALL_LIMIT)
      $fatal(1, "no trigger activity for %0d cycles", STALL_LIMIT);
    fe_valid = valid;
    fe_channel = 4'(channel);
    fe_sample = 14'(z);
    fe_ms = 32'(ms);
    fe_frame_start = valid && start;
    fe_end_mask = present;
    fe_ue_valid = valid && ue;
    fe_ue_channel = 4'(channel);
    wd_fire = wd;
    if (valid && start) begin
      seq_drive   = seq_started ? seq_drive + 1 : 0;
      seq_started = 1;
      time_drive++;
    end
    fe_seq = seq_drive;
    time_frame = 48'(time_drive);
    if ((valid || wd) && rst_n) begin
      e = '{default: 0};
      e.when = edge_count + HIT_LATENCY + 1;
      e.word = valid;
      e.wd = wd;
      e.channel = channel;
      e.over = valid && ((longint'(z) * z) <<< 12) > longint'(tmul(channel)) * ms;
      e.thr = longint'(tmul(channel)) * ms;
      // after an apply in a fill a word carries the fill's product and makes no hit
      if (valid && fill_held) begin
        e.over = 0;
        e.thr = longint'(fill_thresh[channel*8+:8]) * fill_thresh[channel*8+:8] * fill_ms_min;
      end
      e.frame_start = valid && start;
      e.frame_error = (valid && start || wd) && present != 16'hFFFF;
      e.seq = seq_drive;
      e.time_value = time_drive;
      e.ue = valid && ue;
      stream.push_back(e);
    end
    for (int s = 0; s < 2; s++) begin
      slot_free[s] = free_at[s] == edge_count + 1;
      if (slot_free[s]) free_at[s] = -1;
    end
    thr_rd_valid = read_channel >= 0;
    thr_rd_slot = read_slot[0];
    thr_rd_channel = 4'(read_channel < 0 ? 0 : read_channel);
    if (read_channel >= 0) begin
      read_t r;
      r.when = edge_count + 3;
      r.slot = read_slot;
      r.channel = read_channel;
      r.value = slots[read_slot].thr[read_channel];
      reads.push_back(r);
      read_channel = read_channel == 15 ? -1 : read_channel + 1;
    end
    scrub_tick = (cycle % 8) == 0;
    if (lane_upsets && rst_n && cycle - lane_flip_cycle >= 8 && $urandom_range(31, 0) == 0) begin
      flip_lane($urandom_range(2, 0), $urandom_range(3, 0));
      lane_flips++;
      lane_flip_cycle = cycle;
    end
    // one copy bit of a slot word at a time, refreshed at the next edge
    if (upsets && rst_n && $urandom_range(63, 0) == 0) begin
      int index = $urandom_range(crs_tb_arrays_pkg::copy_path.size() - 1);
      crs_tb_arrays_pkg::post_copy(1, index, $urandom_range(crs_tb_arrays_pkg::copy_width[index] - 1));
      flips++;
    end
  endtask

  // the model takes every edge with the values just before it

  // Control check phase: the model is left out between a planted upset and the next reset, and
  // only the check's report, count and outcome are compared with the specification.
  bit model_off = 0;
  int ctl_reports = 0;
  int ctl_report_errors = 0;
  int ctl_counted = 0;
  int ctl_ce_counted = 0;
  int off_triggers = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      ctl_counted += int'(err_ue_count);
      ctl_ce_counted += int'(err_ce_count);
      if (err_valid && err_mem == `CRS_MEM_CTL_TRIGGER) begin
        ctl_reports++;
        if (err_addr != 16'd0 || !err_ue) ctl_report_errors++;
      end
      if (model_off && trig_valid) free_at[trig_slot] = edge_count + 50;
      if (model_off && (cnt_trigger || cnt_retrigger)) off_triggers++;
    end
  end

  always @(posedge clk) begin
    edge_count = edge_count + 1;
    if (rst_n && !model_off) begin
      check_reads();
      if (trig_valid) begin
        n_announce++;
        last_progress = cycle;
        checks++;
        if (!announce_valid || trig_slot != announce_slot)
          fail(
              $sformatf(
              "trig_valid slot %0d, expected %0b slot %0d", trig_slot, announce_valid, announce_slot
              ));
        else begin
          announced_flags = slot_info[trig_slot*SLOT_W+`CRS_SLOT_FLAGS_LSB+:8];
          check_slot_fields(trig_slot);
          read_slot = trig_slot;
          read_channel = 0;
          if (auto_free)
            free_at[trig_slot] = edge_count + free_delay + $urandom_range(free_delay, 0);
        end
      end else if (announce_valid) begin
        fail($sformatf("announcement of slot %0d missing", announce_slot));
      end
      model_cycle(fe_valid);
      check_fail_now = plant_now;
      plant_now = 0;
      check_cycle();
      count_trigger = exp_trigger;
      count_drop = exp_drop;
      count_retrigger = exp_retrigger;
      count_expired = exp_expired;
      count_take = exp_trigger ? last_take : -1;
      if (cnt_trigger) triggers_count <= cnt_clear ? 32'd1 : triggers_count + 1;
      else if (cnt_clear) triggers_count <= 0;
      #1;
      check_state();
    end
  end

  // one frame, hits on the channels of hit_mask with amplitude z_hit
  task automatic frame(bit [15:0] hit_mask, int z_hit, longint ms, bit [15:0] skip = '0);
    bit [15:0] seen = '0;
    for (int c = 0; c < CHANNELS; c++) begin
      if (skip[c]) continue;
      step(1'b1, c, hit_mask[c] ? z_hit : $signed($urandom_range(20, 0)) - 10, ms,
           c == 0 || (c > 0 && seen == 0), 1'b0, 1'b0);
      if (c == 0 || seen == 0) present = '0;
      seen[c] = 1'b1;
      present[c] = 1'b1;
    end
  endtask

  task automatic quiet(int frames);
    repeat (frames) frame('0, 0, 256);
  endtask

  task automatic idle(int cycles);
    repeat (cycles) step(1'b0, 0, 0, 0, 1'b0, 1'b0, 1'b0);
  endtask

  task automatic flush();
    idle(HIT_LATENCY + 4);
  endtask

  task automatic apply_config(int commit_before = 0);
    if (commit_before > 0) begin
      idle(1);
      cfg_commit = 1'b1;
      idle(1);
      cfg_commit = 1'b0;
      if (commit_before > 1) idle(commit_before - 1);
    end
    idle(1);
    cfg_apply = 1'b1;
    cfg_commit = commit_before == 0;
    idle(1);
    cfg_apply = 1'b0;
    cfg_commit = 1'b0;
  endtask

  task automatic do_reset();
    @(negedge clk);
    rst_n = 1'b0;
    fe_valid = 1'b0;
    wd_fire = 1'b0;
    slot_free = '0;
    thr_rd_valid = 1'b0;
    repeat (3) @(negedge clk);
    model_reset();
    reads.delete();
    read_channel = -1;
    seq_started = 0;
    seq_drive = 0;
    present = 16'hFFFF;
    triggers_count = '0;
    fixes = 0;
    rst_n = 1'b1;
    last_progress = cycle;
  endtask

  task automatic wait_free();
    int waited = 0;
    while ((slots[0].taken || slots[1].taken) && waited < 20000) begin
      quiet(1);
      waited += 16;
    end
  endtask


  // the report's wait is flipped in two copies while the report waits, and in one copy later
  int wait_flips = 0;

  // One bit of one copy, or the same bit of two copies, of a word of the error tally, flipped in
  // the cycle in which its UE count word holds the failure's count. A flip of that word clears the
  // count in the flipped copies, and the vote must keep it.
  int tally_word = -1;
  bit tally_two = 0;
  int tally_flips = 0;
  int tally_word_flips[4] = '{0, 0, 0, 0};

  task automatic flip_tally_copy(input int word, input int copy, input int b);
    case (word)
      0:
      case (copy)
        0: u_dut.u_err_count.u_ce_rest.g_copy[0].u_copy.word_reg[b%6] ^= 1'b1;
        1: u_dut.u_err_count.u_ce_rest.g_copy[1].u_copy.word_reg[b%6] ^= 1'b1;
        default: u_dut.u_err_count.u_ce_rest.g_copy[2].u_copy.word_reg[b%6] ^= 1'b1;
      endcase
      1:
      case (copy)
        0: u_dut.u_err_count.u_ue_rest.g_copy[0].u_copy.word_reg[b%6] ^= 1'b1;
        1: u_dut.u_err_count.u_ue_rest.g_copy[1].u_copy.word_reg[b%6] ^= 1'b1;
        default: u_dut.u_err_count.u_ue_rest.g_copy[2].u_copy.word_reg[b%6] ^= 1'b1;
      endcase
      2:
      case (copy)
        0: u_dut.u_err_count.u_ce_count.g_copy[0].u_copy.word_reg[b%4] ^= 1'b1;
        1: u_dut.u_err_count.u_ce_count.g_copy[1].u_copy.word_reg[b%4] ^= 1'b1;
        default: u_dut.u_err_count.u_ce_count.g_copy[2].u_copy.word_reg[b%4] ^= 1'b1;
      endcase
      default:
      case (copy)
        0: u_dut.u_err_count.u_ue_count.g_copy[0].u_copy.word_reg[b%4] ^= 1'b1;
        1: u_dut.u_err_count.u_ue_count.g_copy[1].u_copy.word_reg[b%4] ^= 1'b1;
        default: u_dut.u_err_count.u_ue_count.g_copy[2].u_copy.word_reg[b%4] ^= 1'b1;
      endcase
    endcase
  endtask

  always @(negedge clk) begin
    #4;
    if (rst_n && tally_word >= 0 && err_ue_count != 3'd0) begin
      int copy;
      int b;
      copy = $urandom_range(2);
      b = (tally_word == 3) ? 0 : $urandom_range(5);
      flip_tally_copy(tally_word, copy, b);
      if (tally_two) flip_tally_copy(tally_word, (copy + 1 + $urandom_range(1)) % 3, b);
      tally_word_flips[tally_word]++;
      tally_flips++;
      tally_word = -1;
    end
  end

  // One flipped bit in a register of the candidate (kinds 0 to 4), the hold-off (5, 6), the error
  // history (7, 8, 10, 11) or the registered settings (9), with a candidate open. The check must report ID 23 address 0 once,
  // count one UE, cancel the candidate, keep triggers off for P frames, flag the next trigger
  // FE_UE and leave no slot held.
  int ctl_planted = 0;

  task automatic trigger_check_upset(int kind);
    int waited;
    int reports_before;
    int counted_before;
    int ce_before;
    int fixes_before;
    int tally_before;
    int waits_before;
    bit [15:0] info_flags;
    cfg_coinc_count = 5'd4;
    cfg_coinc_window = 16'd200;
    frame(16'h0001, 3000, 256);
    flush();
    checks++;
    if (!u_dut.cand_open_reg) fail($sformatf("no candidate open for the check upset of kind %0d", kind));
    reports_before = ctl_reports;
    counted_before = ctl_counted;
    ce_before = ctl_ce_counted;
    fixes_before = fixes;
    tally_before = tally_flips;
    waits_before = wait_flips;
    // the first failure's report wait is flipped in the cycle the tally holds its count, so the
    // tally is flipped from the next failure on
    if (wait_flips != 0) begin
      tally_word = kind % 4;
      tally_two = (kind / 4) % 2 == 1;
    end
    case (kind)
      0: u_dut.cand_ws_reg = u_dut.cand_ws_reg ^ (32'd1 << $urandom_range(31));
      1: u_dut.cand_time_reg = u_dut.cand_time_reg ^ (48'd1 << $urandom_range(47));
      2: u_dut.cand_mask_reg = u_dut.cand_mask_reg ^ (16'd1 << $urandom_range(15));
      3: u_dut.cand_count_reg = u_dut.cand_count_reg ^ (5'd1 << $urandom_range(4));
      4: u_dut.join_end_same_reg = ~u_dut.join_end_same_reg;
      5: u_dut.u_holdoff.hold_t0_reg = u_dut.u_holdoff.hold_t0_reg ^ (32'd1 << $urandom_range(31));
      6: u_dut.u_holdoff.settle_reg = u_dut.u_holdoff.settle_reg ^ (12'd1 << $urandom_range(11));
      7: u_dut.u_history.ue_until_reg = u_dut.u_history.ue_until_reg ^ (32'd1 << $urandom_range(31));
      8: u_dut.u_history.frame_error_seq_reg = u_dut.u_history.frame_error_seq_reg ^ (32'd1 << $urandom_range(31));
      9: u_dut.window_w_reg = u_dut.window_w_reg ^ (12'd1 << $urandom_range(11));
      10: u_dut.u_history.ue_span_reg = u_dut.u_history.ue_span_reg ^ (32'd1 << $urandom_range(31));
      default: u_dut.u_history.window_error_reg = ~u_dut.u_history.window_error_reg;
    endcase
    ctl_planted++;
    idle(6);
    checks++;
    if (ctl_reports != reports_before + 1 || ctl_counted != counted_before + 1 ||
        ctl_ce_counted != ce_before)
      fail($sformatf("check upset of kind %0d: %0d reports, %0d UE and %0d CE counted, expected 1, 1 and 0",
                     kind, ctl_reports - reports_before, ctl_counted - counted_before,
                     ctl_ce_counted - ce_before));
    checks++;
    if (tally_word >= 0 || fixes - fixes_before != (tally_flips - tally_before) + (wait_flips - waits_before))
      fail($sformatf("check upset of kind %0d: %0d flips of the tally and %0d of the report's wait gave %0d corrections%s",
                     kind, tally_flips - tally_before, wait_flips - waits_before, fixes - fixes_before,
                     tally_word >= 0 ? ", and the tally never held the count" : ""));
    tally_word = -1;
    checks++;
    if (u_dut.cand_open_reg) fail($sformatf("candidate still open after the check upset of kind %0d", kind));

    // no trigger in the P frames after the failure, then a trigger flagged FE_UE
    cfg_coinc_count = 5'd1;
    counted_before = off_triggers;
    for (int n = 0; n < int'(cfg_p) - 2; n++) frame(16'h0002, 3000, 256);
    checks++;
    if (off_triggers != counted_before)
      fail($sformatf("%0d triggers in the P frames after the check upset of kind %0d",
                     off_triggers - counted_before, kind));
    last_progress = cycle;
    quiet(4);
    frame(16'h0004, 3000, 256);
    flush();
    waited = 0;
    while (!(slot_info[`CRS_SLOT_VALID] || slot_info[SLOT_W+`CRS_SLOT_VALID]) && waited < 40) begin
      quiet(1);
      waited++;
    end
    info_flags = 0;
    for (int s = 0; s < 2; s++)
      if (slot_info[s*SLOT_W+`CRS_SLOT_VALID])
        info_flags[s] = slot_info[s*SLOT_W+`CRS_SLOT_FLAGS_LSB+`CRS_SFLAG_FE_UE];
    checks++;
    if (waited >= 40 || info_flags == 0)
      fail($sformatf("no trigger flagged FE_UE after the check upset of kind %0d", kind));

    // every slot is freed
    last_progress = cycle;
    waited = 0;
    while ((slot_info[`CRS_SLOT_VALID] || slot_info[SLOT_W+`CRS_SLOT_VALID]) && waited < 100) begin
      quiet(1);
      waited++;
    end
    checks++;
    if (waited >= 100) fail($sformatf("slot left held after the check upset of kind %0d", kind));
    last_progress = cycle;
  endtask

  // A check failure planted in the cycle that takes a slot, with the model running throughout.
  // The flip is in the error history's frame-error frame number, which nothing reads while no
  // frame error is held. The model takes the failure as the interface specification gives it:
  // the new slot is flagged FE_UE, the slot already held keeps its flags, the count after an
  // apply restarts, and the FE_UE span starts at the failure's frame, so a later window reaching
  // into it is flagged and one that starts after it is not.
  bit plant_armed = 0;
  int plant_fe_ue_seen = 0;
  int plant_clean_seen = 0;

  task automatic flip_wait_copy(input int copy, input int b);
    case (copy)
      0: u_dut.u_report_wait.g_copy[0].u_copy.word_reg[b] = ~u_dut.u_report_wait.g_copy[0].u_copy.word_reg[b];
      1: u_dut.u_report_wait.g_copy[1].u_copy.word_reg[b] = ~u_dut.u_report_wait.g_copy[1].u_copy.word_reg[b];
      default: u_dut.u_report_wait.g_copy[2].u_copy.word_reg[b] = ~u_dut.u_report_wait.g_copy[2].u_copy.word_reg[b];
    endcase
  endtask

  always @(negedge clk) begin
    #3;
    if (rst_n && ctl_planted > 0 && wait_flips == 0 && u_dut.ctl_hold_valid) begin
      int copy;
      int b;
      copy = $urandom_range(2);
      b = $urandom_range(1);
      flip_wait_copy(copy, b);
      flip_wait_copy((copy + 1 + $urandom_range(1)) % 3, b);
      wait_flips++;
    end
  end

  always @(negedge clk) begin
    #2;
    if (plant_armed && rst_n && u_dut.trigger) begin
      u_dut.u_history.frame_error_seq_reg =
          u_dut.u_history.frame_error_seq_reg ^ (32'd1 << $urandom_range(31));
      plant_armed = 0;
      plant_now = 1;
      ctl_planted++;
    end
  end

  // flags of a slot at its announcement, sorted by the frame distance from the failure
  int unsigned plant_seq;
  always @(posedge clk) begin
    if (rst_n && trig_valid && ctl_planted > 0) begin
      if (slot_info[trig_slot*SLOT_W+`CRS_SLOT_FLAGS_LSB+`CRS_SFLAG_FE_UE]) plant_fe_ue_seen++;
      else plant_clean_seen++;
    end
  end

  task automatic check_take_case();
    int reports_before;
    int counted_before;
    int triggers_before;
    cfg_coinc_count = 5'd2;
    cfg_coinc_window = 16'd64;
    cfg_holdoff = 16'd30;
    free_delay = 1200;
    auto_free = 1'b1;
    quiet(150);
    wait_free();
    plant_fe_ue_seen = 0;
    plant_clean_seen = 0;
    reports_before = ctl_reports;
    counted_before = ctl_counted;

    // slot 0 held and capturing, then a trigger with the failure in its take cycle
    frame(16'h0003, 2000, 256);
    quiet(40);
    plant_armed = 1;
    frame(16'h000C, 2000, 256);
    plant_seq = seq_drive;
    quiet(4);
    checks++;
    if (plant_armed) fail("check failure: no trigger to plant the failure in");
    plant_armed = 0;
    idle(4);
    flip_wait_copy($urandom_range(2), $urandom_range(1));
    wait_flips++;
    idle(4);
    checks += 2;
    if (ctl_reports != reports_before + 1 || ctl_counted != counted_before + 1)
      fail($sformatf("check failure: %0d reports and %0d UE counted, expected 1 and 1",
                     ctl_reports - reports_before, ctl_counted - counted_before));
    if (wait_flips != 2 || fixes != 2)
      fail($sformatf("check failure: %0d flips of the report's wait gave %0d corrections, expected 2 and 2",
                     wait_flips, fixes));

    // coincidences in the P frames after the failure take no slot
    triggers_before = n_trigger;
    for (int k = 0; k < 12; k++) begin
      frame(16'h0030, 2000, 256);
      quiet(9);
    end
    checks++;
    if (n_trigger != triggers_before)
      fail($sformatf("check failure: %0d triggers in the P frames after it", n_trigger - triggers_before));

    // a trigger whose window reaches into the span, then one whose window starts after it
    while (seq_drive < plant_seq + int'(cfg_p) + 8) quiet(1);
    frame(16'h00C0, 2000, 256);
    quiet(40);
    frame(16'h0300, 2000, 256);
    quiet(40);
    wait_free();
    $display("check failure in a take: announced with FE_UE %0d, without %0d", plant_fe_ue_seen,
             plant_clean_seen);
    checks++;
    if (plant_fe_ue_seen != 2 || plant_clean_seen != 1)
      fail($sformatf("check failure: %0d slots flagged FE_UE and %0d clean, expected 2 and 1",
                     plant_fe_ue_seen, plant_clean_seen));
    free_delay = 300;
  endtask

  // the same bit of two copies of one TMR word, which the third copy must restore
  int pair_flips = 0;

  task automatic flip_copy_pair();
    int index;
    int other;
    int b;
    string path;
    string sibling;
    index = $urandom_range(crs_tb_arrays_pkg::copy_path.size() - 1);
    path = crs_tb_arrays_pkg::copy_path[index];
    sibling = path;
    for (int i = 0; i + 9 <= path.len(); i++) begin
      if (path.substr(i, i + 8) == "g_copy[0]") sibling = {path.substr(0, i + 6), "1", path.substr(i + 8, path.len() - 1)};
      else if (path.substr(i, i + 8) == "g_copy[1]") sibling = {path.substr(0, i + 6), "2", path.substr(i + 8, path.len() - 1)};
      else if (path.substr(i, i + 8) == "g_copy[2]") sibling = {path.substr(0, i + 6), "0", path.substr(i + 8, path.len() - 1)};
    end
    other = -1;
    foreach (crs_tb_arrays_pkg::copy_path[i]) if (crs_tb_arrays_pkg::copy_path[i] == sibling) other = i;
    if (other < 0 || other == index) $fatal(1, "no sibling copy of %s", path);
    b = $urandom_range(crs_tb_arrays_pkg::copy_width[index] - 1);
    crs_tb_arrays_pkg::post_copy(1, index, b);
    crs_tb_arrays_pkg::post_copy(1, other, b);
    pair_flips++;
  endtask

  initial begin
    int gap;
    int commit_leads[2] = '{10, 30};
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    model_reset();
    do_reset();

    if ($test$plusargs("check_take")) begin
      check_take_case();
      if (errors == 0 && checks > 0) $display("RESULT tb_trigger PASS checks=%0d", checks);
      else $display("RESULT tb_trigger FAIL errors=%0d", errors);
      $finish;
    end

    // settling after reset, then a two-channel coincidence
    quiet(140);
    frame(16'h0003, 2000, 256);
    quiet(10);
    flush();
    wait_free();

    // coincidence window edges: second hit in the last frame of the window, then one frame late
    cfg_coinc_window = 16'd8;
    cfg_holdoff = 16'd0;
    frame(16'h0004, 2000, 256);
    quiet(6);
    frame(16'h0010, 2000, 256);
    quiet(12);
    frame(16'h0004, 2000, 256);
    quiet(7);
    frame(16'h0010, 2000, 256);
    quiet(12);
    wait_free();

    // count of three, hits in one frame and spread
    cfg_coinc_count = 5'd3;
    frame(16'h0700, 2000, 256);
    quiet(20);
    frame(16'h0001, 2000, 256);
    frame(16'h0003, 2000, 256);
    quiet(2);
    frame(16'h0080, 2000, 256);
    quiet(20);
    wait_free();
    cfg_coinc_count = 5'd2;

    // hold-off edges, first hit at t0 + H - 1 and at t0 + H
    cfg_holdoff = 16'd40;
    cfg_coinc_window = 16'd4;
    frame(16'h0003, 2000, 256);
    quiet(38);
    frame(16'h0003, 2000, 256);
    quiet(60);
    wait_free();
    frame(16'h0003, 2000, 256);
    quiet(39);
    frame(16'h0003, 2000, 256);
    quiet(60);
    wait_free();

    // a hold-off keeps the length it started with, so a coincidence 21 frames on is a retrigger
    begin
      int retriggers_before;
      cfg_holdoff = 16'd40;
      frame(16'h0003, 2000, 256);
      quiet(5);
      cfg_holdoff = 16'd10;
      flush();
      retriggers_before = n_retrigger;
      quiet(15);
      frame(16'h0003, 2000, 256);
      quiet(10);
      flush();
      checks++;
      if (n_retrigger != retriggers_before + 1)
        fail($sformatf(
             "%0d retriggers inside a running hold-off, expected 1", n_retrigger - retriggers_before
             ));
      quiet(60);
      wait_free();
    end

    // retrigger during hold-off with both slots full, and drops with both busy
    auto_free   = 1'b0;
    cfg_holdoff = 16'd30;
    frame(16'h0003, 2000, 256);
    quiet(35);
    frame(16'h000C, 2000, 256);
    quiet(5);
    frame(16'h0030, 2000, 256);
    quiet(35);
    frame(16'h00C0, 2000, 256);
    quiet(35);
    flush();
    free_at[0] = edge_count + 2;
    free_at[1] = edge_count + 50;
    quiet(10);
    auto_free = 1'b1;
    wait_free();

    // slot release and reuse in the same cycle
    auto_free = 1'b0;
    frame(16'h0003, 2000, 256);
    quiet(35);
    frame(16'h0003, 2000, 256);
    quiet(35);
    for (int k = 0; k < 16; k++) begin
      step(1'b1, k, (k < 2) ? 2000 : 3, 256, k == 0, 1'b0, 1'b0);
      present = (k == 0) ? 16'h1 : present | (16'h1 << k);
      if (k == 1) free_at[0] = edge_count + HIT_LATENCY + 1;
    end
    quiet(40);
    auto_free  = 1'b1;
    free_at[0] = edge_count + 5;
    free_at[1] = edge_count + 9;
    wait_free();

    // watchdog ends capture and cancels a candidate
    frame(16'h0003, 2000, 256);
    quiet(3);
    step(1'b0, 0, 0, 0, 1'b0, 1'b1, 1'b0);
    idle(80);
    frame(16'h0001, 2000, 256);
    step(1'b0, 0, 0, 0, 1'b0, 1'b1, 1'b0);
    idle(10);
    quiet(40);
    wait_free();

    // watchdog right after a trigger, the snapshot is completed by fill words
    frame(16'hC000, 2000, 300);
    for (int c = 0; c < 5; c++) begin
      step(1'b1, c, 3, 300, c == 0, 1'b0, 1'b0);
      present = (c == 0) ? 16'h1 : present | (16'h1 << c);
    end
    step(1'b0, 0, 0, 0, 1'b0, 1'b1, 1'b0);
    idle(200);
    quiet(40);
    wait_free();

    // A commit waiting over a watchdog close that leaves a snapshot to fill is applied at the close,
    // so the first frame after the silence is the first counted and the coincidence in the P-th one
    // is the first that triggers. Words resume while the fill runs, under a new THRESH and MS_MIN,
    // and the snapshot must hold the products of the settings in force at the close.
    begin
      int apply_wait;
      int triggers_before;
      cfg_holdoff = 16'd40;
      cfg_coinc_window = 16'd2;
      quiet(2);
      frame(16'hC000, 2000, 300);
      idle(40);
      cfg_commit = 1'b1;
      idle(1);
      cfg_commit = 1'b0;
      idle(260);
      step(1'b0, 0, 0, 0, 1'b0, 1'b1, 1'b0);
      apply_wait = -1;
      for (int k = 0; k < 8; k++) begin
        idle(1);
        if (boundary) begin
          apply_wait = k;
          break;
        end
      end
      checks++;
      if (apply_wait < 0) fail("no event boundary within 8 cycles of a watchdog close that leaves a snapshot to fill");
      cfg_apply = 1'b1;
      idle(1);
      cfg_apply = 1'b0;
      cfg_thresh = {16{8'h60}};
      cfg_ms_min = 32'h180;
      idle(30);
      for (int f = 1; f < int'(cfg_p) - 1; f++) begin
        quiet(1);
        if (f < 30) idle(6);
      end
      triggers_before = n_trigger;
      frame(16'h0003, 2000, 300);
      flush();
      checks++;
      if (n_trigger != triggers_before)
        fail($sformatf("a coincidence in the %0d-th frame counted after the apply triggered", cfg_p - 1));
      frame(16'h000C, 2000, 300);
      flush();
      checks++;
      if (n_trigger != triggers_before + 1)
        fail($sformatf("%0d triggers from a coincidence in the P-th frame counted after the apply, expected 1",
                       n_trigger - triggers_before));
      quiet(40);
      wait_free();
      cfg_thresh = {16{8'h50}};
      cfg_ms_min = 32'h100;
      quiet(2);
    end

    // TRIG_EN clear cancels a candidate
    cfg_coinc_window = 16'd10;
    frame(16'h0001, 2000, 256);
    quiet(2);
    ctrl_trig_en = 1'b0;
    quiet(2);
    ctrl_trig_en = 1'b1;
    frame(16'h0002, 2000, 256);
    quiet(40);
    wait_free();

    // configuration apply holds triggering off for P frames
    cfg_p = 11'd20;
    cfg_w = 12'd300;
    cfg_generation = 8'd7;
    cfg_bank_sel = 1'b1;
    apply_config();
    quiet(18);
    frame(16'h0003, 2000, 256);
    quiet(1);
    frame(16'h0003, 2000, 256);
    quiet(40);
    wait_free();

    // a commit that waited for its apply leaves out only the frames that were ahead of its request
    foreach (commit_leads[i]) begin
      apply_config(commit_leads[i]);
      quiet(18);
      frame(16'h0003, 2000, 256);
      quiet(1);
      frame(16'h0003, 2000, 256);
      quiet(40);
      wait_free();
    end

    // window start clamped shortly after capture starts
    cap_first_seq = seq_drive + 5;
    quiet(12);
    frame(16'h0003, 2000, 256);
    quiet(40);
    wait_free();
    cap_first_seq = 0;

    // COUNTERS_CLEAR in the cycle of a trigger only
    for (int k = 0; k < CHANNELS; k++) begin
      step(1'b1, k, (k < 2) ? 2000 : 3, 256, k == 0, 1'b0, 1'b0);
      present = (k == 0) ? 16'h1 : present | (16'h1 << k);
      if (k == 1 + HIT_LATENCY) cnt_clear = 1'b1;
      if (k == 2 + HIT_LATENCY) cnt_clear = 1'b0;
    end
    quiet(40);
    wait_free();

    // COUNTERS_CLEAR in the cycle the register file takes the trigger's count
    for (int k = 0; k < CHANNELS; k++) begin
      step(1'b1, k, (k < 2) ? 2000 : 3, 256, k == 0, 1'b0, 1'b0);
      present = (k == 0) ? 16'h1 : present | (16'h1 << k);
      if (k == 2 + HIT_LATENCY) cnt_clear = 1'b1;
      if (k == 3 + HIT_LATENCY) cnt_clear = 1'b0;
    end
    quiet(40);
    wait_free();

    // frame errors, front-end errors and a late time load inside windows
    frame(16'h0003, 2000, 256);
    quiet(3);
    frame('0, 0, 256, 16'h0100);
    step(1'b1, 1, 3, 256, 1'b0, 1'b0, 1'b1);
    quiet(3);
    time_late = 1'b1;
    quiet(1);
    time_late = 1'b0;
    quiet(40);
    frame(16'h0003, 2000, 256);
    quiet(40);
    wait_free();

    // A window that ended before its trigger keeps FRAME_ERR from a missing word inside it when
    // later frame errors follow, and a UE span that starts after it does not flag it FE_UE.
    begin
      int triggers_before;
      cfg_coinc_count = 5'd2;
      cfg_coinc_window = 16'hFFFF;
      cfg_holdoff = 16'd0;
      cfg_w = 12'd256;
      cfg_p = 11'd128;
      apply_config();
      quiet(130);
      last_progress = cycle;
      triggers_before = n_trigger;
      frame(16'h0001, 2000, 256);
      quiet(9);
      frame('0, 0, 256, 16'h0020);
      quiet(130);
      last_progress = cycle;
      frame('0, 0, 256, 16'h0040);
      quiet(5);
      for (int c = 0; c < CHANNELS; c++) begin
        step(1'b1, c, 3, 256, c == 0, 1'b0, c == 4);
        present = (c == 0) ? 16'h1 : present | (16'h1 << c);
      end
      frame('0, 0, 256, 16'h0001);
      quiet(123);
      last_progress = cycle;
      announced_flags = '0;
      frame(16'h0002, 2000, 256);
      quiet(10);
      flush();
      checks += 2;
      if (n_trigger != triggers_before + 1)
        fail($sformatf("ended window: %0d triggers, expected 1", n_trigger - triggers_before));
      if (!announced_flags[`CRS_SFLAG_FRAME_ERR] || announced_flags[`CRS_SFLAG_FE_UE])
        fail($sformatf("ended window: flags %h, expected FRAME_ERR without FE_UE", announced_flags));
      quiet(40);
      wait_free();
    end

    // two triggers in one frame, the second late in it, take their snapshots from the words that
    // follow their own qualifying words, under a mean square that changes from frame to frame
    begin
      int triggers_before;
      cfg_coinc_count = 5'd2;
      cfg_coinc_window = 16'd4;
      cfg_holdoff = 16'd0;
      triggers_before = n_trigger;
      snapshot_reads_before = n_snapshot_reads;
      frame(16'h180C, 2000, 256);
      frame('0, 0, 300);
      frame('0, 0, 5000);
      quiet(40);
      wait_free();
      checks += 2;
      if (n_trigger != triggers_before + 2)
        fail($sformatf("two triggers in a frame: %0d triggers, expected 2", n_trigger - triggers_before));
      // the second announcement restarts the read-back, so only the later slot is read whole
      if (n_snapshot_reads < snapshot_reads_before + 16)
        fail($sformatf("two triggers in a frame: %0d snapshot words read back, expected 16 or more",
                       n_snapshot_reads - snapshot_reads_before));
    end
    cfg_w = 12'd300;
    cfg_p = 11'd20;
    apply_config();
    quiet(25);

    // freeze mask and boundary under a long candidate, random thresholds and random traffic
    cfg_coinc_count = 5'd4;
    cfg_coinc_window = 16'd30;
    cfg_holdoff = 16'd25;
    cnt_clear = 1'b0;
    upsets = 1'b1;
    lane_upsets = 1'b1;
    for (int k = 0; k < 3000; k++) begin
      bit [15:0] hits = '0;
      if (k % 500 == 0) begin
        idle(1);
        for (int c = 0; c < CHANNELS; c++) cfg_thresh[c*8+:8] = 8'($urandom_range(120, 20));
      end
      if ($urandom_range(9, 0) == 0) hits = 16'($urandom()) & 16'($urandom()) & 16'($urandom());
      frame(hits, $urandom_range(3000, 50), 256 + $urandom_range(2000, 0));
      if ($urandom_range(30, 0) == 0) idle($urandom_range(12, 1));
      if ($urandom_range(200, 0) == 0) begin
        cnt_clear = 1'b1;
        quiet(1);
        cnt_clear = 1'b0;
      end
    end
    quiet(100);
    wait_free();
    upsets = 1'b0;
    lane_upsets = 1'b0;
    $display("hit lane flips %0d", lane_flips);
    checks++;
    if (lane_flips == 0) fail("no hit lane was flipped");
    $display("slot word copies %0d, flips %0d, corrections %0d", crs_tb_arrays_pkg::copy_path.size(), flips,
             fixes);
    checks++;
    if (flips == 0 || fixes != flips)
      fail($sformatf("%0d single copy flips in the slot words, %0d corrections", flips, fixes));

    // the same bit of two copies of a TMR word, in traffic
    fixes = 0;
    for (int k = 0; k < 300; k++) begin
      bit [15:0] hits = '0;
      if ($urandom_range(9, 0) == 0) hits = 16'($urandom()) & 16'($urandom());
      frame(hits, $urandom_range(3000, 50), 256 + $urandom_range(2000, 0));
      if (k % 3 == 0) flip_copy_pair();
    end
    quiet(100);
    wait_free();
    $display("two-copy flips %0d, corrections %0d", pair_flips, fixes);
    checks++;
    if (pair_flips == 0 || fixes != pair_flips)
      fail($sformatf("%0d two-copy flips, %0d corrections", pair_flips, fixes));

    // failed control checks, with thresholds that the quiet channels stay under
    cfg_thresh = {16{8'h50}};
    do_reset();
    quiet(150);
    wait_free();
    for (int kind = 0; kind < 12; kind++) begin
      model_off = 1;
      trigger_check_upset(kind);
      do_reset();
      model_off = 0;
      cfg_coinc_count = 5'd4;
      cfg_coinc_window = 16'd30;
      quiet(150);
      wait_free();
    end
    checks++;
    if (ctl_report_errors != 0 || ctl_reports != ctl_planted)
      fail($sformatf("control check: %0d reports of %0d upsets, %0d with a wrong address or UE bit",
                     ctl_reports, ctl_planted, ctl_report_errors));
    checks++;
    if (tally_word_flips[0] == 0 || tally_word_flips[1] == 0 || tally_word_flips[2] == 0 ||
        tally_word_flips[3] == 0)
      fail($sformatf("control check: tally word flips %0d %0d %0d %0d, expected some of every word",
                     tally_word_flips[0], tally_word_flips[1], tally_word_flips[2], tally_word_flips[3]));
    $display("control check upsets %0d, reports %0d, tally word flips %0d %0d %0d %0d", ctl_planted,
             ctl_reports, tally_word_flips[0], tally_word_flips[1], tally_word_flips[2],
             tally_word_flips[3]);

    // reset in mid-traffic, then a word in the first cycle after it
    frame(16'h0003, 2000, 256);
    do_reset();
    quiet(150);
    frame(16'h0003, 2000, 256);
    quiet(40);
    wait_free();

    $display("triggers %0d drops %0d retriggers %0d expired %0d announced %0d snapshot reads %0d",
             n_trigger, n_drop, n_retrigger, n_expired, n_announce, n_snapshot_reads);
    if (n_trigger == 0 || n_drop == 0 || n_retrigger == 0 || n_expired == 0) begin
      $error("a scenario did not happen");
      errors++;
    end
    if (errors == 0 && checks > 0) $display("RESULT tb_trigger PASS checks=%0d", checks);
    else $display("RESULT tb_trigger FAIL errors=%0d", errors);
    $finish;
  end

endmodule
