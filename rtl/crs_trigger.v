`include "crs_defs.vh"

module crs_trigger (
    input                            clk,
    input                            rst_n,
    input                            fe_valid,
    input      [                3:0] fe_channel,
    input      [  `CRS_SAMPLE_W-1:0] fe_sample,
    input      [      `CRS_MS_W-1:0] fe_ms,
    input                            fe_frame_start,
    input      [  `CRS_CHANNELS-1:0] fe_end_mask,
    input      [     `CRS_SEQ_W-1:0] fe_seq,
    input                            fe_ue_valid,
    input      [                3:0] fe_ue_channel,
    input                            wd_fire,
    input      [    `CRS_TIME_W-1:0] time_frame,
    input      [`CRS_CHANNELS*8-1:0] cfg_thresh,
    input      [                4:0] cfg_coinc_count,
    input      [               15:0] cfg_coinc_window,
    input      [               15:0] cfg_holdoff,
    input      [               11:0] cfg_w,
    input      [               10:0] cfg_p,
    input      [                7:0] cfg_generation,
    input                            cfg_bank_sel,
    input      [               23:0] cfg_lowconf,
    input      [                3:0] cfg_hp_shift,
    input      [      `CRS_MS_W-1:0] cfg_ms_min,
    input                            cfg_apply,
    input                            cfg_commit,
    input      [               31:0] bank_id,
    input      [               13:0] bank_trees,
    input      [                7:0] bank_classes,
    input                            ctrl_trig_en,
    input                            cap_ready,
    input      [     `CRS_SEQ_W-1:0] cap_first_seq,
    input      [                1:0] slot_free,
    input                            time_late,
    input      [               31:0] triggers_count,
    input                            cnt_clear,
    input                            scrub_en,
    input                            scrub_tick,
    output     [  `CRS_CHANNELS-1:0] freeze_mask,
    output                           boundary,
    output                           settings_hold,
    output     [                4:0] settings_lag,
    output                           trig_valid,
    output                           trig_slot,
    output     [  2*`CRS_SLOT_W-1:0] slot_info,
    output     [                1:0] slot_held,
    output     [                1:0] slot_capturing,
    output                           slot_oldest,
    input                            thr_rd_valid,
    input                            thr_rd_slot,
    input      [                3:0] thr_rd_channel,
    output                           thr_rsp_valid,
    output     [     `CRS_THR_W-1:0] thr_rsp_data,
    output                           thr_rsp_ue,
    output                           cnt_trigger,
    output                           cnt_drop_slot,
    output                           cnt_retrigger,
    output                           cnt_cand_expired,
    output                           tmr_fix,
    output                           err_valid,
    output                           err_ue,
    output     [                5:0] err_mem,
    output     [               15:0] err_addr,
    output     [                2:0] err_ce_count,
    output     [                2:0] err_ue_count,
    output                           err_lost
);

  wire [1:0] snapshot_fix;

  localparam CHANNELS = `CRS_CHANNELS;
  localparam SEQ_W = `CRS_SEQ_W;
  localparam TIME_W = `CRS_TIME_W;
  localparam THR_W = `CRS_THR_W;
  localparam SLOT_W = `CRS_SLOT_W;

  // Voted settings are registered here, a cycle after the register file. They change only at an
  // apply, and no trigger can be taken in the P frames that follow it. A second copy is compared
  // with them every cycle, because a parity bit would put a tree behind the vote. Both are kept, or
  // synthesis joins the equal registers and the compare goes.
  localparam SETTINGS_W = 12 + 11 + 16 + 5 + 16;

  (* keep *) reg [          11:0] window_w_reg;
  (* keep *) reg [          10:0] window_p_reg;
  (* keep *) reg [          15:0] coinc_window_reg;
  (* keep *) reg [           4:0] coinc_count_reg;
  (* keep *) reg [          15:0] holdoff_reg;
  (* keep *) reg [SETTINGS_W-1:0] settings_copy_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      window_w_reg     <= 12'd0;
      window_p_reg     <= 11'd0;
      coinc_window_reg <= 16'd0;
      coinc_count_reg  <= 5'd0;
      holdoff_reg      <= 16'd0;
      settings_copy_reg <= {SETTINGS_W{1'b0}};
    end else begin
      window_w_reg     <= cfg_w;
      window_p_reg     <= cfg_p;
      coinc_window_reg <= cfg_coinc_window;
      coinc_count_reg  <= cfg_coinc_count;
      holdoff_reg      <= cfg_holdoff;
      settings_copy_reg <= {cfg_w, cfg_p, cfg_coinc_window, cfg_coinc_count, cfg_holdoff};
    end
  end

  wire settings_bad = {window_w_reg, window_p_reg, coinc_window_reg, coinc_count_reg, holdoff_reg} !=
      settings_copy_reg;

  // settings of the watchdog fill, held from the close
  reg [CHANNELS*8-1:0] fill_thresh_reg;
  reg [`CRS_MS_W-1:0] fill_ms_min_reg;
  wire fill_held_reg;

  // hit test
  wire              hit_valid;
  wire              hit_fill;
  wire [       3:0] hit_channel;
  wire              hit_over;
  wire [ THR_W-1:0] hit_thr;
  wire              hit_frame_start;
  wire              hit_frame_error;
  wire [ SEQ_W-1:0] hit_seq;
  wire [TIME_W-1:0] hit_time;
  wire              hit_wd;
  wire              hit_ue;
  wire [ SEQ_W-1:0] hit_first_ws;
  wire [      10:0] hit_first_p;
  wire              hit_first_clamped;
  wire              hit_first_capture;
  wire              hit_first_end;
  wire              hit_first_capture_next;
  wire              hit_first_end_next;
  wire              fill_valid;
  wire [       3:0] fill_channel;
  wire              hit_fix;

  crs_trigger_hit u_hit (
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
      .wd_fire(wd_fire),
      .time_frame(time_frame),
      .cfg_thresh(cfg_thresh),
      .fill_thresh(fill_thresh_reg),
      .fill_valid(fill_valid),
      .fill_held(fill_held_reg),
      .fill_channel(fill_channel),
      .fill_ms(fill_ms_min_reg),
      .cap_first_seq(cap_first_seq),
      .cfg_p(window_p_reg),
      .cfg_w(window_w_reg),
      .hit_valid(hit_valid),
      .hit_fill(hit_fill),
      .hit_channel(hit_channel),
      .hit_over(hit_over),
      .hit_thr(hit_thr),
      .hit_frame_start(hit_frame_start),
      .hit_frame_error(hit_frame_error),
      .hit_seq(hit_seq),
      .hit_time(hit_time),
      .hit_wd(hit_wd),
      .hit_ue(hit_ue),
      .hit_first_ws(hit_first_ws),
      .hit_first_p(hit_first_p),
      .hit_first_clamped(hit_first_clamped),
      .hit_first_capture(hit_first_capture),
      .hit_first_end(hit_first_end),
      .hit_first_capture_next(hit_first_capture_next),
      .hit_first_end_next(hit_first_end_next),
      .fix(hit_fix)
  );

  // verilator lint_off UNUSEDSIGNAL
  // the flag covers every channel of the window, so the channel of the error is not needed
  wire [3:0] unused_ue_channel = fe_ue_channel;
  // verilator lint_on UNUSEDSIGNAL

  // control state
  reg cand_open_reg;
  reg cand_due_reg;
  reg cand_retrig_reg;
  // The moved starts repeat bits of the start (bit 0, and bit 32 as the complement of bit 16).
  // They are kept, because a merged pair drops out of the candidate's parity, which then misses a
  // flip of the joined register.
  (* keep *) reg [SEQ_W-1:0] cand_ws_reg;
  reg [15:0] cand_ws_high_next_reg;
  (* keep *) reg [47:0] cand_ws_prev_reg;
  (* keep *) reg [47:0] cand_ws_prev2_reg;
  (* keep *) reg [47:0] cand_ws_next_reg;
  reg [10:0] cand_p_reg;
  reg cand_clamped_reg;
  reg [SEQ_W-1:0] cand_t0_reg;
  reg [15:0] cand_t0_high_next_reg;
  reg [SEQ_W-1:0] cand_t0_prev_reg;
  reg [15:0] cand_t0_prev_high_next_reg;
  reg [TIME_W-1:0] cand_time_reg;
  reg [CHANNELS-1:0] cand_mask_reg;
  reg [4:0] cand_count_reg;
  reg join_capture_same_reg;
  reg join_capture_next_reg;
  reg join_end_same_reg;
  reg join_end_next_reg;
  wire latest_valid_reg;
  wire latest_slot_reg;
  wire time_late_reg;
  wire older_reg;
  wire fill_busy_reg;
  wire wd_fill_reg;
  wire capture_seen_reg;
  wire [1:0] load_reg;
  wire check_fail_reg;
  wire cand_bad;
  wire hold_bad;
  wire history_bad;
  wire check_bad = cand_bad | hold_bad | history_bad | settings_bad;

  // slot table, voted values of the slots' TMR words
  wire [1:0] taken_reg;
  wire [1:0] announced_reg;
  wire [1:0] capturing_reg;
  wire [1:0] window_end_reg;
  wire [CHANNELS-1:0] pending_reg[0:1];
  wire [1:0] slot_fix;

  wire [1:0] snap_init_busy;

  // An age, the sequence number less a start modulo 2^32, is compared with a 16-bit limit in
  // halves. The upper half of the age is zero when the sequence's upper half equals the start's,
  // or the start's plus one where the lower half borrows, and that sum is registered with the
  // start. An age plus one is an age from the start less one, which is registered too.
  function age_below;
    input [SEQ_W-1:0] seq;
    input [SEQ_W-1:0] start;
    input [15:0] start_high_next;
    input [15:0] limit;
    reg [16:0] low;
    begin
      low = {1'b0, seq[15:0]} - {1'b0, start[15:0]};
      age_below = (seq[31:16] == (low[16] ? start_high_next : start[31:16])) && (low[15:0] < limit);
    end
  endfunction

  // A window start moved by a step of -2 to 1 frames, with the upper half plus one above it. The
  // moved starts are registered with the start, for the ages plus one, plus two and less one.
  function [47:0] start_step;
    input [SEQ_W-1:0] start;
    input [2:0] step;
    reg [17:0] low;
    begin
      low = {2'b00, start[15:0]} + {{15{step[2]}}, step};
      start_step[15:0] = low[15:0];
      start_step[31:16] = low[17] ? start[31:16] - 16'd1 :
          low[16] ? start[31:16] + 16'd1 : start[31:16];
      start_step[47:32] = low[17] ? start[31:16] : low[16] ? start[31:16] + 16'd2 :
          start[31:16] + 16'd1;
    end
  endfunction

  wire [15:0] first_ws_high_next = hit_first_ws[31:16] + 16'd1;
  wire [47:0] first_ws_prev = start_step(hit_first_ws, 3'b111);
  wire [47:0] first_ws_prev2 = start_step(hit_first_ws, 3'b110);
  wire [47:0] first_ws_next = start_step(hit_first_ws, 3'b001);

  wire [15:0] seq_high_next = hit_seq[31:16] + 16'd1;
  wire [SEQ_W-1:0] seq_prev = {hit_seq[31:16] - {15'd0, hit_seq[15:0] == 16'd0},
                               hit_seq[15:0] - 16'd1};
  wire [15:0] seq_prev_high_next = hit_seq[31:16] + {15'd0, hit_seq[15:0] != 16'd0};

  // candidate and coincidence
  // the candidate's last frame is known a word ahead, so it expires at the next frame start
  wire cand_due = !age_below(hit_seq, cand_t0_prev_reg, cand_t0_prev_high_next_reg,
                             coinc_window_reg);
  // A settings mismatch turns away the word in its own cycle, because the wrong value already acts
  // there, and the failure cancels the candidate in the next cycle. Neither cycle expires it, as
  // the due bit of the second was formed from the wrong value.
  wire check_hold = settings_bad || check_fail_reg;
  wire expire_due = cand_open_reg && hit_valid && hit_frame_start && cand_due_reg;
  wire expire = expire_due && !check_hold;
  wire cancel = cand_open_reg && (hit_wd || !ctrl_trig_en || check_fail_reg);
  wire open_now = cand_open_reg && !expire && !cancel;
  wire settle_done;
  wire in_holdoff;
  // cap_ready rises a cycle after the capture unit saw the first frame start it writes, so the
  // first frame start here with cap_ready high is that frame, and the words ahead of it stay out
  wire capture_seen = capture_seen_reg || (hit_valid && hit_frame_start && cap_ready);
  wire allowed = ctrl_trig_en && capture_seen && settle_done && !cfg_apply && (snap_init_busy == 2'b00) &&
      !settings_bad;
  wire hit_ok = hit_valid && hit_over && allowed;
  wire [CHANNELS-1:0] channel_bit = {{(CHANNELS - 1) {1'b0}}, 1'b1} << hit_channel;
  wire join_hit = open_now && hit_ok && !cand_mask_reg[hit_channel];
  wire first = !open_now && hit_ok;
  wire [CHANNELS-1:0] mask_now = first ? channel_bit : (cand_mask_reg | (join_hit ? channel_bit : {CHANNELS{1'b0}}));
  wire [4:0] count_now = first ? 5'd1 : cand_count_reg + {4'd0, join_hit};
  wire [TIME_W-1:0] time_now = first ? hit_time : cand_time_reg;
  wire retrig_now = first ? in_holdoff : cand_retrig_reg;
  wire qualify = (first || join_hit) && (count_now >= coinc_count_reg);
  wire trigger = qualify && !retrig_now;
  wire retrigger = qualify && retrig_now;

  // slot choice, a slot freed in this cycle can be taken
  wire [1:0] free = ~taken_reg | slot_free;
  wire take0 = trigger && free[0];
  wire take1 = trigger && !free[0] && free[1];
  wire drop = trigger && !free[0] && !free[1];
  wire take_slot = !free[0];

  // hold-off after a trigger and after an apply
  crs_trigger_holdoff u_holdoff (
      .clk(clk),
      .rst_n(rst_n),
      .hit_valid(hit_valid),
      .hit_frame_start(hit_frame_start),
      .hit_seq(hit_seq),
      .seq_high_next(seq_high_next),
      .seq_prev(seq_prev),
      .seq_prev_high_next(seq_prev_high_next),
      .first(first),
      .trigger(trigger),
      .cand_t0(cand_t0_reg),
      .cand_t0_high_next(cand_t0_high_next_reg),
      .cand_t0_prev(cand_t0_prev_reg),
      .cand_t0_prev_high_next(cand_t0_prev_high_next_reg),
      .holdoff(holdoff_reg),
      .window_p(window_p_reg),
      .cfg_apply(cfg_apply),
      .cfg_commit(cfg_commit),
      .trig_en_cancel(cand_open_reg && !ctrl_trig_en),
      .capture_drop(|(capturing_reg & slot_free)),
      .check_fail(check_fail_reg),
      .check_bad(hold_bad),
      .in_holdoff(in_holdoff),
      .settle_done(settle_done),
      .settings_hold(settings_hold),
      .settings_lag(settings_lag)
  );

  // count pulses, voted words of g_state
  wire count_trigger_reg;
  wire count_drop_reg;
  wire count_retrigger_reg;
  wire count_expired_reg;

  assign cnt_trigger      = count_trigger_reg;
  assign cnt_drop_slot    = count_drop_reg;
  assign cnt_retrigger    = count_retrigger_reg;
  assign cnt_cand_expired = count_expired_reg;

  // The register file counts a trigger a cycle after it. A clear in that cycle leaves TRIGGERS
  // at 1, so the event number of a trigger still in flight is corrected to 1.
  wire event_restart = count_trigger_reg && cnt_clear;

  // window of a new trigger, from the first hit's word or from the open candidate
  wire join_capture = hit_frame_start ? join_capture_next_reg : join_capture_same_reg;
  wire join_end = hit_frame_start ? join_end_next_reg : join_end_same_reg;

  // The open candidate's window is compared a word ahead, for the next word in this frame and in
  // the next one, so that the subtraction is off the trigger decision.
  wire [15:0] window_w_limit = {4'd0, window_w_reg};
  wire join_same_within = age_below(hit_seq, cand_ws_reg, cand_ws_high_next_reg, window_w_limit);
  wire join_next_within = age_below(hit_seq, cand_ws_prev_reg[31:0], cand_ws_prev_reg[47:32],
                                    window_w_limit);
  wire join_after_within = age_below(hit_seq, cand_ws_prev2_reg[31:0], cand_ws_prev2_reg[47:32],
                                     window_w_limit);
  wire start_clamped = first ? hit_first_clamped : cand_clamped_reg;
  wire [SEQ_W-1:0] ws_new = first ? hit_first_ws : cand_ws_reg;
  wire [10:0] p_new = first ? hit_first_p : cand_p_reg;
  wire capture_new = first ? hit_first_capture : join_capture;
  wire end_new = first ? hit_first_end : join_end;

  // FRAME_ERR and FE_UE of earlier frames are added in the cycle after the take
  reg [7:0] flags_new;

  // a slot taken in the cycle of a failed check is flagged FE_UE, so its record is unclassified
  always @(*) begin
    flags_new = 8'd0;
    flags_new[`CRS_SFLAG_PRETRIG_SHORT] = start_clamped;
    flags_new[`CRS_SFLAG_TIME_LATE] = time_late_reg || time_late;
    flags_new[`CRS_SFLAG_FE_UE] = check_bad;
  end

  wire [15:0] bank_id_new = cfg_bank_sel ? bank_id[31:16] : bank_id[15:0];
  wire [6:0] bank_trees_new = cfg_bank_sel ? bank_trees[13:7] : bank_trees[6:0];
  wire [3:0] bank_classes_new = cfg_bank_sel ? bank_classes[7:4] : bank_classes[3:0];
  // the event number is TRIGGERS plus this trigger and one still in flight, added at the load
  wire [31:0] event_base = cnt_clear ? 32'd0 : triggers_count;
  wire [1:0] event_step = {count_trigger_reg, !count_trigger_reg};

  // threshold snapshot fill, every slot that waits for the channel takes the word
  wire fill_word = hit_valid || hit_fill;
  wire [1:0] snap_write = {fill_word && pending_reg[1][hit_channel],
                           fill_word && pending_reg[0][hit_channel]};
  wire [CHANNELS-1:0] pending_any = pending_reg[0] | pending_reg[1];

  reg [3:0] pending_first;
  integer bit_index;

  always @(*) begin
    pending_first = 4'd0;
    for (bit_index = CHANNELS - 1; bit_index >= 0; bit_index = bit_index - 1) begin
      if (pending_any[bit_index]) pending_first = bit_index[3:0];
    end
  end

  assign fill_valid   = wd_fill_reg && !fill_busy_reg && (pending_any != {CHANNELS{1'b0}});
  assign fill_channel = pending_first;

  // announcement in trigger order once the snapshot is complete
  wire [1:0] complete = taken_reg & ~announced_reg & {pending_reg[1] == {CHANNELS{1'b0}},
                                                     pending_reg[0] == {CHANNELS{1'b0}}};
  wire [1:0] waiting = taken_reg & ~announced_reg;
  wire announce0 = complete[0] && !(waiting[1] && older_reg);
  wire announce1 = complete[1] && !(waiting[0] && !older_reg) && !announce0;

  // The announcement, the count pulses, the check result and the words that live from one trigger
  // to the next are voted, one bit to a word because several of them take part in the trigger
  // decision.
  localparam STATE_W = 17;

  wire [STATE_W-1:0] state_next;
  wire [STATE_W-1:0] state_value;
  wire [STATE_W-1:0] state_fix;

  assign {fill_held_reg, check_fail_reg, count_expired_reg, count_retrigger_reg, count_drop_reg, count_trigger_reg,
          load_reg, capture_seen_reg, wd_fill_reg, fill_busy_reg, older_reg, time_late_reg,
          latest_slot_reg, latest_valid_reg, trig_slot, trig_valid} = state_value;

  genvar state_bit;
  generate
    for (state_bit = 0; state_bit < STATE_W; state_bit = state_bit + 1) begin : g_state
      crs_tmr_word #(
          .WIDTH(1),
          .RESET(1'b0)
      ) u_word (
          .clk(clk),
          .rst_n(rst_n),
          .wr_en(1'b1),
          .wr_data(state_next[state_bit]),
          .value(state_value[state_bit]),
          .fix(state_fix[state_bit])
      );
    end
  endgenerate

  // control registers
  always @(posedge clk) begin
    if (!rst_n) begin
      cand_open_reg         <= 1'b0;
      cand_due_reg          <= 1'b0;
      cand_retrig_reg       <= 1'b0;
      cand_ws_reg           <= {SEQ_W{1'b0}};
      cand_ws_high_next_reg <= 16'd1;
      cand_ws_prev_reg      <= start_step({SEQ_W{1'b0}}, 3'b111);
      cand_ws_prev2_reg     <= start_step({SEQ_W{1'b0}}, 3'b110);
      cand_ws_next_reg      <= start_step({SEQ_W{1'b0}}, 3'b001);
      cand_p_reg            <= 11'd0;
      cand_clamped_reg      <= 1'b0;
      cand_t0_reg           <= {SEQ_W{1'b0}};
      cand_t0_high_next_reg <= 16'd1;
      cand_t0_prev_reg      <= {SEQ_W{1'b1}};
      cand_t0_prev_high_next_reg <= 16'd0;
      cand_time_reg         <= {TIME_W{1'b0}};
      cand_mask_reg         <= {CHANNELS{1'b0}};
      cand_count_reg        <= 5'd0;
      join_capture_same_reg <= 1'b0;
      join_capture_next_reg <= 1'b0;
      join_end_same_reg     <= 1'b0;
      join_end_next_reg     <= 1'b0;
    end else begin

      // candidate
      if (qualify || (!open_now && !first)) begin
        cand_open_reg <= 1'b0;
      end else if (first || join_hit) begin
        cand_open_reg <= 1'b1;
      end
      if (first || join_hit) begin
        cand_mask_reg  <= mask_now;
        cand_count_reg <= count_now;
      end
      if (first) cand_due_reg <= (coinc_window_reg <= 16'd1);
      else if (hit_valid) cand_due_reg <= cand_due;
      if (hit_valid) begin
        join_capture_same_reg <= first ? hit_first_capture : join_same_within;
        join_capture_next_reg <= first ? hit_first_capture_next : join_next_within;
        join_end_same_reg <= first ? hit_first_end : !join_next_within;
        join_end_next_reg <= first ? hit_first_end_next : !join_after_within;
      end
      if (first) begin
        cand_ws_reg      <= hit_first_ws;
        cand_ws_high_next_reg <= first_ws_high_next;
        cand_ws_prev_reg <= first_ws_prev;
        cand_ws_prev2_reg <= first_ws_prev2;
        cand_ws_next_reg <= first_ws_next;
        cand_p_reg       <= hit_first_p;
        cand_clamped_reg <= hit_first_clamped;
        cand_t0_reg      <= hit_seq;
        cand_t0_high_next_reg <= seq_high_next;
        cand_t0_prev_reg <= seq_prev;
        cand_t0_prev_high_next_reg <= seq_prev_high_next;
        cand_time_reg    <= hit_time;
        cand_retrig_reg  <= in_holdoff;
      end
    end
  end

  // The candidate carries two parity bits, one over the fields loaded by its first hit and one over
  // its mask, count, state and the comparisons made a word ahead, each formed from the value the
  // registers take next. A failure cancels the open candidate a cycle later, is counted and
  // logged, restarts the count of frames after an apply and marks an FE_UE span in the history.
  wire cand_open_next = (qualify || (!open_now && !first)) ? 1'b0 :
      (first || join_hit) ? 1'b1 : cand_open_reg;
  wire cand_due_next = first ? (coinc_window_reg <= 16'd1) : hit_valid ? cand_due : cand_due_reg;
  wire [3:0] join_next = !hit_valid ? {join_end_next_reg, join_end_same_reg, join_capture_next_reg,
                                       join_capture_same_reg} :
      first ? {hit_first_end_next, hit_first_end, hit_first_capture_next, hit_first_capture} :
      {!join_after_within, !join_next_within, join_next_within, join_same_within};
  wire [4:0] cand_count_step = cand_count_reg + 5'd1;
  wire mask_count_kept = (^cand_mask_reg) ^ (^cand_count_reg);
  wire mask_count_parity = first ? 1'b0 : join_hit ? ~(^cand_mask_reg) ^ (^cand_count_step) :
      mask_count_kept;
  wire cand_fields_new = ^{hit_first_ws, first_ws_high_next, first_ws_prev, first_ws_prev2,
                           first_ws_next, hit_first_p, hit_first_clamped, hit_seq, seq_high_next,
                           seq_prev, seq_prev_high_next, hit_time, in_holdoff};
  wire cand_fields_kept = ^{cand_ws_reg, cand_ws_high_next_reg, cand_ws_prev_reg,
                            cand_ws_prev2_reg, cand_ws_next_reg, cand_p_reg, cand_clamped_reg,
                            cand_t0_reg, cand_t0_high_next_reg, cand_t0_prev_reg,
                            cand_t0_prev_high_next_reg, cand_time_reg, cand_retrig_reg};
  wire cand_state_now = ^{cand_open_reg, cand_mask_reg, cand_count_reg, cand_due_reg,
                          join_end_next_reg, join_end_same_reg, join_capture_next_reg,
                          join_capture_same_reg};
  reg cand_fields_parity_reg;
  reg cand_state_parity_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      cand_fields_parity_reg <= ^{16'd1, start_step({SEQ_W{1'b0}}, 3'b111),
                                  start_step({SEQ_W{1'b0}}, 3'b110), start_step({SEQ_W{1'b0}}, 3'b001),
                                  16'd1, {SEQ_W{1'b1}}};
      cand_state_parity_reg  <= 1'b0;
    end else begin
      cand_fields_parity_reg <= first ? cand_fields_new : cand_fields_kept;
      cand_state_parity_reg  <= cand_open_next ^ mask_count_parity ^ cand_due_next ^ (^join_next);
    end
  end

  assign cand_bad = (cand_fields_kept != cand_fields_parity_reg) |
      (cand_state_now != cand_state_parity_reg);

  // latest trigger
  wire latest_valid_next = trigger ? !drop : latest_valid_reg && !slot_free[latest_slot_reg];
  wire latest_slot_next = trigger ? take1 : latest_slot_reg;
  wire time_late_next = !trigger && (time_late_reg || time_late);

  // age order of the two slots
  wire older_next = (take0 || take1) ?
      ((taken_reg[!take_slot] && !slot_free[!take_slot]) ? !take_slot : take_slot) :
      older_reg ^ slot_free[older_reg];

  // watchdog fill of snapshots that no word will complete
  wire fill_busy_next = (fill_valid && !fe_valid) || (fill_busy_reg && !hit_fill);
  wire wd_fill_next = (hit_wd && pending_any != {CHANNELS{1'b0}}) ||
      (wd_fill_reg && pending_any != {CHANNELS{1'b0}});

  // An apply while the fill runs sets the words that follow under other settings, so from then on
  // a word completes its channel's snapshot with the fill's product, from the THRESH and MS_MIN
  // held at the close, and the fill needs no idle cycle to finish.
  wire fill_held_next = wd_fill_next && (fill_held_reg || (cfg_apply && wd_fill_reg));

  always @(posedge clk) begin
    if (!wd_fill_reg) begin
      fill_thresh_reg <= cfg_thresh;
      fill_ms_min_reg <= cfg_ms_min;
    end
  end

  assign state_next = {fill_held_next, check_bad, expire, retrigger, drop, trigger, take1, take0, capture_seen,
                       wd_fill_next, fill_busy_next, older_next, time_late_next, latest_slot_next,
                       latest_valid_next, announce1, announce0 || announce1};

  // Fields that only the record needs wait a cycle in staging, so that the take, which hangs on a
  // slot freed in the same cycle, enables few registers.
  reg [TIME_W-1:0] new_time_reg;
  reg [10:0] new_p_reg;
  reg [CHANNELS-1:0] new_mask_reg;
  reg [31:0] new_event_reg;
  // both bits are kept, so that the staged fields map one to one onto the netlist
  (* keep *) reg [1:0] new_step_reg;
  reg [23:0] new_lowconf_reg;
  reg [15:0] new_bank_id_reg;
  reg [3:0] new_classes_reg;
  reg [6:0] new_trees_reg;

  always @(posedge clk) begin
    if (trigger) begin
      new_time_reg    <= time_now;
      new_p_reg       <= p_new;
      new_mask_reg    <= mask_now;
      new_event_reg   <= event_base;
      new_step_reg    <= event_step;
      new_lowconf_reg <= cfg_lowconf;
      new_bank_id_reg <= bank_id_new;
      new_classes_reg <= bank_classes_new;
      new_trees_reg   <= bank_trees_new;
    end
  end

  // a frame start past the window's last frame ends its capture
  wire [1:0] capture_ends = (hit_valid && hit_frame_start) ? window_end_reg : 2'b00;

  // shared by both slots
  wire [15:0] ws_high_next_new = first ? first_ws_high_next : cand_ws_high_next_reg;
  wire [47:0] ws_prev_new = first ? first_ws_prev : cand_ws_prev_reg;
  wire [47:0] ws_next_new = first ? first_ws_next : cand_ws_next_reg;
  wire [31:0] event_new = event_restart ? 32'd1 : new_event_reg + {30'd0, new_step_reg};

  // error history for the flags of a new trigger
  wire frame_error_now;
  wire ue_now;
  wire [1:0] prior_error_new;
  wire [1:0] prior_ue_new;

  crs_trigger_history u_history (
      .clk(clk),
      .rst_n(rst_n),
      .hit_valid(hit_valid),
      .hit_wd(hit_wd),
      .hit_frame_error(hit_frame_error),
      .hit_ue(hit_ue),
      .first(first),
      .hit_seq(hit_seq),
      .hit_first_ws(hit_first_ws),
      .cand_ws(cand_ws_reg),
      .window_w(window_w_reg),
      .cfg_hp_shift(cfg_hp_shift),
      .check_fail(check_fail_reg),
      .check_bad(history_bad),
      .frame_error_now(frame_error_now),
      .ue_now(ue_now),
      .prior_error_new(prior_error_new),
      .prior_ue_new(prior_ue_new)
  );

  // slot registers
  genvar slot;
  generate
    for (slot = 0; slot < 2; slot = slot + 1) begin : g_slot
      crs_trigger_slot u_slot (
          .clk(clk),
          .rst_n(rst_n),
          .take((slot == 0) ? take0 : take1),
          .load(load_reg[slot]),
          .free(slot_free[slot]),
          .announce((slot == 0) ? announce0 : announce1),
          .hit_valid(hit_valid),
          .hit_wd(hit_wd),
          .hit_seq(hit_seq),
          .capture_end(capture_ends[slot]),
          .clear_pending(snap_write[slot]),
          .channel_bit(channel_bit),
          .frame_error_now(frame_error_now),
          .ue_now(ue_now),
          .first_new(first),
          .prior_error_new(prior_error_new),
          .prior_ue_new(prior_ue_new),
          .retrigger_mark(retrigger && latest_valid_reg && latest_slot_reg == slot),
          .capture_new(capture_new),
          .end_new(end_new),
          .flags_new(flags_new),
          .ws_new(ws_new),
          .ws_high_next_new(ws_high_next_new),
          .ws_prev_new(ws_prev_new),
          .ws_next_new(ws_next_new),
          .w_new(window_w_reg),
          .gen_new(cfg_generation),
          .bank_new(cfg_bank_sel),
          .time_new(new_time_reg),
          .p_new(new_p_reg),
          .mask_new(new_mask_reg),
          .event_new(event_new),
          .lowconf_new(new_lowconf_reg),
          .bank_id_new(new_bank_id_reg),
          .classes_new(new_classes_reg),
          .trees_new(new_trees_reg),
          .taken(taken_reg[slot]),
          .announced(announced_reg[slot]),
          .capturing(capturing_reg[slot]),
          .window_end(window_end_reg[slot]),
          .pending(pending_reg[slot]),
          .info(slot_info[slot*SLOT_W+:SLOT_W]),
          .fix(slot_fix[slot])
      );
    end
  endgenerate

  wire report_fix;
  wire mem_hold_fix;
  wire tally_fix;

  assign tmr_fix = |slot_fix | |state_fix | report_fix | mem_hold_fix | tally_fix | hit_fix |
      (|snapshot_fix);

  // slot state for the record writer's progress guard
  assign slot_held      = taken_reg;
  assign slot_capturing = capturing_reg;
  assign slot_oldest    = (taken_reg != 2'b00) && older_reg;

  // outputs to the front end and the register file
  wire any_capturing = capturing_reg[0] || capturing_reg[1];

  // The front end writes the mean square of the word that is in the hit stage now. A frame start
  // that ends a capture or expires the candidate already counts for its own word.
  wire capture_hold = |(capturing_reg & ~capture_ends);

  wire cand_hold = cand_open_reg && !expire_due && !check_hold;

  assign freeze_mask = (cand_hold ? cand_mask_reg : {CHANNELS{1'b0}}) | {CHANNELS{capture_hold}};
  // A snapshot that the watchdog fill completes holds no boundary, because the fill runs from the
  // settings held at the close and the window already ended there.
  assign boundary = !cand_open_reg && !any_capturing &&
      (wd_fill_reg || pending_any == {CHANNELS{1'b0}});

  // Threshold snapshot, one array per slot, so that two slots waiting for one channel both take
  // its next word.
  // verilator lint_off UNUSEDSIGNAL
  // the snapshot is rewritten at every trigger, and correctable errors only go to the error port
  wire [1:0] snap_rsp_ce;
  wire [1:0] snap_scrub_wrap;
  // verilator lint_on UNUSEDSIGNAL
  wire [1:0] snap_rsp_valid;
  wire [THR_W-1:0] snap_rsp_data[0:1];
  wire [1:0] snap_rsp_ue;
  wire [1:0] snap_err_valid;
  wire [1:0] snap_err_ue;
  wire [3:0] snap_err_addr[0:1];
  wire [1:0] snap_drop_valid;
  wire [1:0] snap_drop_ue;

  generate
    for (slot = 0; slot < 2; slot = slot + 1) begin : g_snapshot
      crs_ram_secded #(
          .DATA_W (THR_W),
          .DEPTH  (CHANNELS),
          .ADDR_W (4),
          .BACKEND(0),
          .MEM_ID (`CRS_MEM_THRESHOLD)
      ) u_snapshot (
          .clk(clk),
          .rst_n(rst_n),
          .init_start(1'b0),
          .init_busy(snap_init_busy[slot]),
          .rd_valid(thr_rd_valid && (thr_rd_slot == slot)),
          .rd_addr(thr_rd_channel),
          .wr_valid(snap_write[slot]),
          .wr_addr(hit_channel),
          .wr_data(hit_thr),
          .rsp_valid(snap_rsp_valid[slot]),
          .rsp_data(snap_rsp_data[slot]),
          .rsp_ce(snap_rsp_ce[slot]),
          .rsp_ue(snap_rsp_ue[slot]),
          .scrub_en(scrub_en),
          .scrub_tick(scrub_tick),
          .scrub_wrap(snap_scrub_wrap[slot]),
          .err_valid(snap_err_valid[slot]),
          .err_ue(snap_err_ue[slot]),
          .err_addr(snap_err_addr[slot]),
          .err_drop(snap_drop_valid[slot]),
          .err_drop_ue(snap_drop_ue[slot]),
          .tmr_fix(snapshot_fix[slot])
      );
    end
  endgenerate

  assign thr_rsp_valid = |snap_rsp_valid;
  assign thr_rsp_data  = snap_rsp_valid[1] ? snap_rsp_data[1] : snap_rsp_data[0];
  assign thr_rsp_ue    = snap_rsp_valid[1] ? snap_rsp_ue[1] : snap_rsp_ue[0];

  // Snapshot reports leave oldest first: a held one, then slot 0's, then slot 1's. One that
  // cannot leave is held, and a second one in that cycle is counted but not logged. The hold is
  // voted, because a flip would lose the report or log one that never happened.
  wire       mem_hold_valid;
  reg        mem_hold_ue_reg;
  reg  [4:0] mem_hold_addr_reg;
  wire       send0 = snap_err_valid[0] && !mem_hold_valid;
  wire       send1 = snap_err_valid[1] && !mem_hold_valid && !snap_err_valid[0];
  wire       left0 = snap_err_valid[0] && !send0;
  wire       left1 = snap_err_valid[1] && !send1;
  wire       mem_send = mem_hold_valid || (snap_err_valid != 2'b00);
  wire       mem_lost = left0 && left1;
  wire       mem_send_ue = mem_hold_valid ? mem_hold_ue_reg : send0 ? snap_err_ue[0] : snap_err_ue[1];
  wire [4:0] mem_send_addr = mem_hold_valid ? mem_hold_addr_reg :
      send0 ? {1'b0, snap_err_addr[0]} : {1'b1, snap_err_addr[1]};

  crs_tmr_word #(
      .WIDTH(1),
      .RESET(1'b0)
  ) u_report_hold (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data(left0 || left1),
      .value(mem_hold_valid),
      .fix(mem_hold_fix)
  );

  always @(posedge clk) begin
    if (left0) begin
      mem_hold_ue_reg   <= snap_err_ue[0];
      mem_hold_addr_reg <= {1'b0, snap_err_addr[0]};
    end else if (left1) begin
      mem_hold_ue_reg   <= snap_err_ue[1];
      mem_hold_addr_reg <= {1'b1, snap_err_addr[1]};
    end
  end

  // The report of a failed control check waits for a cycle without a snapshot report. The wait is
  // voted, because a flip would lose the report or log one that never happened.
  wire ctl_hold_valid;
  wire ctl_send = ctl_hold_valid & ~mem_send;
  wire ctl_accept = ~ctl_hold_valid | ctl_send;

  crs_tmr_word #(
      .WIDTH(1),
      .RESET(1'b0)
  ) u_report_wait (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data((check_fail_reg & ctl_accept) | (ctl_hold_valid & ~ctl_send)),
      .value(ctl_hold_valid),
      .fix(report_fix)
  );

  assign err_valid = mem_send | ctl_send;
  assign err_ue = mem_send ? mem_send_ue : 1'b1;
  assign err_mem = mem_send ? `CRS_MEM_THRESHOLD : `CRS_MEM_CTL_TRIGGER;
  assign err_addr = mem_send ? {11'd0, mem_send_addr} : 16'd0;

  crs_err_tally #(
      .SOURCES(5)
  ) u_err_count (
      .clk(clk),
      .rst_n(rst_n),
      .found_valid({check_fail_reg, snap_drop_valid, snap_err_valid}),
      .found_ue({1'b1, snap_drop_ue, snap_err_ue}),
      .ce_count(err_ce_count),
      .ue_count(err_ue_count),
      .tmr_fix(tally_fix)
  );

  assign err_lost = (|snap_drop_valid) | mem_lost | (check_fail_reg & ~ctl_accept);

endmodule
