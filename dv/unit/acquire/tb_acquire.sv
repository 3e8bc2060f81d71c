`timescale 1ns / 1ps
`include "crs_defs.vh"

module tb_acquire;

  import crs_model_pkg::*;

  // the package leaves this one out, and its C signature already matches the DPI types
  import "DPI-C" function int crs_model_event_thresholds(
    input chandle m,
    input int index,
    output longint thr[16]
  );

  import "DPI-C" function int unsigned crs_model_mean_square(
    input chandle m,
    input int channel
  );

  localparam int CHANNELS = 16;
  localparam int SLOT_W = `CRS_SLOT_W;
  localparam longint CYCLE_LIMIT = 400000;
  localparam int INIT_CYCLES = 2048;
  localparam int RELEASE_MIN = 40;
  localparam int RELEASE_MAX = 6000;

  // register offsets
  localparam int REG_CTRL = 'h008;
  localparam int REG_COMMIT = 'h00C;
  localparam int REG_WINDOW = 'h040;
  localparam int REG_HOLDOFF = 'h044;
  localparam int REG_COINC = 'h048;
  localparam int REG_FILTER = 'h04C;
  localparam int REG_MS_MIN = 'h050;
  localparam int REG_WATCHDOG = 'h054;
  localparam int REG_GAIN = 'h060;
  localparam int REG_THRESH = 'h080;

  logic                   clk = 1'b0;
  logic                   rst_n = 1'b0;
  logic                   s_adc_valid = 1'b0;
  logic [            3:0] s_adc_channel = '0;
  logic [           13:0] s_adc_data = '0;

  // active configuration, as the register file would drive it
  logic [            3:0] cfg_hp_shift = 4'd10;
  logic [            3:0] cfg_ms_shift = 4'd12;
  logic [           31:0] cfg_ms_min = 32'h100;
  logic [CHANNELS*12-1:0] cfg_gain = {CHANNELS{12'd1024}};
  logic [           23:0] cfg_watchdog = 24'h4000;
  logic [ CHANNELS*8-1:0] cfg_thresh = {CHANNELS{8'h50}};
  logic [            4:0] cfg_coinc_count = 5'd2;
  logic [           15:0] cfg_coinc_window = 16'd64;
  logic [           15:0] cfg_holdoff = 16'd1024;
  logic [           11:0] cfg_w = 12'd1024;
  logic [           10:0] cfg_p = 11'd256;
  logic [            7:0] cfg_generation = 8'd0;
  logic                   cfg_apply = 1'b0;
  logic                   ctrl_trig_en = 1'b0;
  logic                   cap_ready = 1'b0;
  logic [           31:0] cap_first_seq = '0;
  logic [            1:0] slot_free = 2'b00;
  logic [           31:0] triggers_count = '0;
  logic                   thr_rd_valid = 1'b0;
  logic                   thr_rd_slot = 1'b0;
  logic [            3:0] thr_rd_channel = '0;

  wire                    fe_valid;
  wire  [            3:0] fe_channel;
  wire  [           13:0] fe_sample;
  wire                    fe_clip;
  wire  [           31:0] fe_ms;
  wire                    fe_frame_start;
  wire  [   CHANNELS-1:0] fe_end_mask;
  wire  [           31:0] fe_seq;
  wire                    fe_ue_valid;
  wire  [            3:0] fe_ue_channel;
  wire                    wd_fire;
  wire                    fe_ready;
  wire                    cnt_frame_error;
  wire                    cnt_watchdog;
  wire                    fe_err_valid;
  wire                    fe_err_ue;
  wire  [            5:0] fe_err_mem;
  wire  [           15:0] fe_err_addr;
  wire  [            2:0] fe_err_ce_count;
  wire  [            2:0] fe_err_ue_count;
  wire                    fe_err_lost;
  wire  [           47:0] time_frame;
  wire  [           47:0] time_now;
  wire                    time_late;
  wire  [   CHANNELS-1:0] freeze_mask;
  wire                    settings_hold;
  wire  [            4:0] settings_lag;
  wire  [           13:0] fe_sample_alt;
  wire                    fe_take_main;
  wire                    fe_take_alt;
  wire                    boundary;
  wire                    trig_valid;
  wire                    trig_slot;
  wire  [   2*SLOT_W-1:0] slot_info;
  wire                    thr_rsp_valid;
  wire  [           47:0] thr_rsp_data;
  wire                    thr_rsp_ue;
  wire                    cnt_trigger;
  wire                    cnt_drop_slot;
  wire                    cnt_retrigger;
  wire                    cnt_cand_expired;
  wire                    trig_err_valid;
  wire                    trig_err_ue;
  wire  [            5:0] trig_err_mem;
  wire  [           15:0] trig_err_addr;
  wire  [            2:0] trig_err_ce_count;
  wire  [            2:0] trig_err_ue_count;
  wire                    trig_err_lost;
  wire                    trig_tmr_fix;

  crs_timebase u_timebase (
      .clk(clk),
      .rst_n(rst_n),
      .frame_start(fe_frame_start),
      .time_sync(1'b0),
      .load_value(48'd0),
      .time_frame(time_frame),
      .time_now(time_now),
      .time_late(time_late)
  );

  crs_front_end u_front_end (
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
      .shadow_hp_shift(cfg_hp_shift),
      .shadow_ms_shift(cfg_ms_shift),
      .shadow_ms_min(cfg_ms_min),
      .shadow_gain(cfg_gain),
      .shadow_write(1'b0),
      .settings_lag(settings_lag),
      .cfg_watchdog(cfg_watchdog),
      .freeze_mask(freeze_mask),
      .settings_hold(settings_hold),
      .scrub_en(1'b0),
      .scrub_tick(1'b0),
      .fe_valid(fe_valid),
      .fe_channel(fe_channel),
      .fe_sample(fe_sample),
      .fe_sample_alt(fe_sample_alt),
      .fe_take_main(fe_take_main),
      .fe_take_alt(fe_take_alt),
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
      .err_valid(fe_err_valid),
      .err_ue(fe_err_ue),
      .err_mem(fe_err_mem),
      .err_addr(fe_err_addr),
      .err_ce_count(fe_err_ce_count),
      .err_ue_count(fe_err_ue_count),
      .err_lost(fe_err_lost)
  );

  crs_trigger u_trigger (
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
      .cfg_bank_sel(1'b0),
      .cfg_lowconf(24'd0),
      .cfg_hp_shift(cfg_hp_shift),
      .cfg_ms_min(cfg_ms_min),
      .cfg_apply(cfg_apply),
      .cfg_commit(1'b0),
      .bank_id(32'd0),
      .bank_trees(14'd0),
      .bank_classes({4'd2, 4'd2}),
      .ctrl_trig_en(ctrl_trig_en),
      .cap_ready(cap_ready),
      .cap_first_seq(cap_first_seq),
      .slot_free(slot_free),
      .time_late(time_late),
      .triggers_count(triggers_count),
      .cnt_clear(1'b0),
      .scrub_en(1'b0),
      .scrub_tick(1'b0),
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
      .tmr_fix(trig_tmr_fix),
      .err_valid(trig_err_valid),
      .err_ue(trig_err_ue),
      .err_mem(trig_err_mem),
      .err_addr(trig_err_addr),
      .err_ce_count(trig_err_ce_count),
      .err_ue_count(trig_err_ue_count),
      .err_lost(trig_err_lost)
  );

  always #5 clk = ~clk;

  chandle            model;
  longint            cycle = 0;
  int                seed = 1;
  int                checks = 0;
  int                errors = 0;
  bit          [7:0] flags_seen = '0;
  longint            settle_expect = -1;
  int                settle_checked = 0;

  // counters kept for the register file
  int unsigned       count_trigger = 0;
  int unsigned       count_drop_slot = 0;
  int unsigned       count_retrigger = 0;
  int unsigned       count_expired = 0;

  // dut side of each trigger, by event number
  typedef struct {
    bit              seen;
    bit              took_slot;
    bit              announced;
    bit              released;
    bit              complete_at_release;
    bit              thresholds_read;
    bit              compared;
    int              slot;
    longint          release_at;
    bit [SLOT_W-1:0] info;
    longint          thr[CHANNELS];
    int              thr_count;
    bit              thr_ue;
  } dut_event_t;

  dut_event_t                    dut_events             [int unsigned];

  // threshold read queue
  int unsigned                   thr_queue_event        [       $];
  int                            thr_queue_slot         [       $];
  int                            thr_read_channel = 0;
  bit                            thr_read_busy = 1'b0;
  int unsigned                   thr_read_event;
  int unsigned                   thr_pipe_event         [       2];
  int                            thr_pipe_channel       [       2];
  bit                            thr_pipe_valid         [       2];

  // model mean square after each kept word, per channel, for the front end's output
  longint                        ms_after               [CHANNELS]     [$];
  bit                            ms_seen                [CHANNELS];
  int                            ms_errors = 0;

  // port frame tracking for the capture driver
  int                            port_last_tag = 15;
  bit                            port_frame_open = 1'b0;
  int unsigned                   port_seq = 0;
  longint                        port_last_valid = 0;
  bit                            port_wd_fired = 1'b0;
  bit                            port_kept;
  longint                        init_end;
  longint                        reset_cycle;

  // configuration waiting in the model for a boundary
  bit                            commit_waiting = 1'b0;
  logic        [            3:0] next_hp_shift;
  logic        [            3:0] next_ms_shift;
  logic        [           31:0] next_ms_min;
  logic        [CHANNELS*12-1:0] next_gain;
  logic        [ CHANNELS*8-1:0] next_thresh;
  logic        [            4:0] next_coinc_count;
  logic        [           15:0] next_coinc_window;
  logic        [           15:0] next_holdoff;
  logic        [           11:0] next_w;
  logic        [           10:0] next_p;
  int unsigned                   apply_seq;
  bit                            applied_now = 1'b0;

  function automatic int slot_field(bit [SLOT_W-1:0] info, int lsb, int msb);
    bit [SLOT_W-1:0] shifted = info >> lsb;
    return int'(shifted & ((SLOT_W'(1) << (msb - lsb + 1)) - 1));
  endfunction

  function automatic bit [SLOT_W-1:0] slot_of(int slot);
    return slot_info[slot*SLOT_W+:SLOT_W];
  endfunction

  task automatic fail(string text);
    $error("%s", text);
    errors++;
  endtask

  task automatic model_write(int addr, int data);
    int response;
    response = crs_model_reg_write(model, cycle, addr, data, 15, 0);
    if (response != 0) fail($sformatf("model refused a write of %h at %h", data, addr));
  endtask

  // one cycle: observe what the last edge produced, then drive the inputs of the next edge
  task automatic step(bit valid, int tag, int data);
    @(negedge clk);
    cycle++;
    if (cycle > CYCLE_LIMIT) $fatal(1, "cycle limit reached");
    observe();
    cfg_apply = 1'b0;
    s_adc_valid = valid;
    s_adc_channel = 4'(tag);
    s_adc_data = 14'(data);
    if (!rst_n) return;
    track_port(valid, tag);
    if (valid) crs_model_adc(model, cycle, tag, data);
    else crs_model_idle(model, cycle);
    if (port_kept) ms_after[tag].push_back(longint'(crs_model_mean_square(model, tag)));
    follow_commit();
    drive_releases();
    drive_threshold_reads();
  endtask

  // spec frame rules at the port, for the first frame written after the init sweep
  task automatic track_port(bit valid, int tag);
    port_kept = 1'b0;
    if (!valid) begin
      if (!port_wd_fired && cfg_watchdog != 0 && cycle - port_last_valid >= longint'(cfg_watchdog))
      begin
        port_wd_fired = 1'b1;
        port_last_tag = 15;
      end
      return;
    end
    port_last_valid = cycle;
    port_wd_fired   = 1'b0;
    if (tag == 0 || port_last_tag == 15) begin
      port_seq = port_frame_open ? port_seq + 1 : 0;
      port_frame_open = 1'b1;
    end else if (tag <= port_last_tag) begin
      return;
    end
    port_last_tag = tag;
    port_kept = 1'b1;
  endtask

  // the register file applies a commit in the cycle the model does
  task automatic follow_commit();
    int value;
    if (!commit_waiting) return;
    void'(crs_model_reg_read(model, REG_COMMIT, value));
    if (value[0]) return;
    commit_waiting = 1'b0;
    if (value[1]) begin
      fail("model refused the commit");
      return;
    end
    checks++;
    if (!boundary)
      fail($sformatf("cycle %0d: model applied the commit while boundary is low", cycle));
    cfg_apply = 1'b1;
    cfg_generation = cfg_generation + 8'd1;
    cfg_hp_shift = next_hp_shift;
    cfg_ms_shift = next_ms_shift;
    cfg_ms_min = next_ms_min;
    cfg_gain = next_gain;
    cfg_thresh = next_thresh;
    cfg_coinc_count = next_coinc_count;
    cfg_coinc_window = next_coinc_window;
    cfg_holdoff = next_holdoff;
    cfg_w = next_w;
    cfg_p = next_p;
    apply_seq = port_seq;
    applied_now = 1'b1;
  endtask

  task automatic request_commit();
    int gain_word;
    int thresh_word;
    model_write(REG_WINDOW, {5'd0, next_p, 4'd0, next_w});
    model_write(REG_HOLDOFF, {16'd0, next_holdoff});
    model_write(REG_COINC, {next_coinc_window, 11'd0, next_coinc_count});
    model_write(REG_FILTER, {20'd0, next_ms_shift, 4'd0, next_hp_shift});
    model_write(REG_MS_MIN, next_ms_min);
    model_write(REG_WATCHDOG, 32'h4000);
    for (int i = 0; i < 8; i++) begin
      gain_word = {4'd0, next_gain[(2*i+1)*12+:12], 4'd0, next_gain[2*i*12+:12]};
      model_write(REG_GAIN + 4 * i, gain_word);
    end
    for (int i = 0; i < 4; i++) begin
      thresh_word = next_thresh[i*32+:32];
      model_write(REG_THRESH + 4 * i, thresh_word);
    end
    model_write(REG_COMMIT, 1);
    commit_waiting = 1'b1;
  endtask

  // outputs of the last edge
  task automatic observe();
    int unsigned number;
    int index;
    bit [SLOT_W-1:0] info;
    if (!rst_n) return;

    // capture driver
    // capture driver, from the first frame that starts at the front end's output after the sweep
    if (!cap_ready && fe_valid && fe_frame_start && cycle - 1 >= init_end) begin
      cap_ready = 1'b1;
      cap_first_seq = fe_seq;
    end

    // each word carries the mean square after the channel's previous word
    if (fe_valid) begin
      if (ms_seen[fe_channel] && ms_after[fe_channel].size() > 0) begin
        longint expected_ms = ms_after[fe_channel].pop_front();
        checks++;
        if (expected_ms != longint'(fe_ms)) begin
          ms_errors++;
          if (ms_errors <= 20)
            fail($sformatf(
                 "cycle %0d: seq %0d channel %0d mean square: expected %0d, seen %0d",
                 cycle,
                 fe_seq,
                 fe_channel,
                 expected_ms,
                 fe_ms
                 ));
        end
      end
      ms_seen[fe_channel] = 1'b1;
    end

    // count pulses, as the register file counts them, seen by the trigger a cycle later
    triggers_count = count_trigger;
    if (cnt_trigger) begin
      count_trigger++;
      number = count_trigger;
      index = crs_model_find_event(model, number);
      dut_events[number] = '{default: 0};
      dut_events[number].seen = 1'b1;
      dut_events[number].took_slot = !cnt_drop_slot;
      dut_events[number].slot = -1;
      if (index < 0) begin
        fail($sformatf(
             "cycle %0d: trigger %0d (hit channel %0d, seq %0d) has no model trigger",
             cycle,
             number,
             u_trigger.hit_channel,
             u_trigger.hit_seq
             ));
      end else begin
        checks++;
        if (crs_model_slot_outcome(model, index, int'(!cnt_drop_slot)) != 0)
          fail($sformatf(
               "cycle %0d: trigger %0d slot outcome %0s differs from the model",
               cycle,
               number,
               cnt_drop_slot ? "DROP_SLOT" : "slot"
               ));
      end
    end
    if (cnt_drop_slot) count_drop_slot++;
    if (cnt_drop_slot && !cnt_trigger) fail($sformatf("cycle %0d: drop without a trigger", cycle));
    if (cnt_retrigger) count_retrigger++;
    if (cnt_cand_expired) count_expired++;

    // announced triggers
    if (trig_valid) begin
      info   = slot_of(int'(trig_slot));
      number = int'(info[`CRS_SLOT_EVENT_MSB:`CRS_SLOT_EVENT_LSB]);
      if (!dut_events.exists(
              number
          ) || !dut_events[number].took_slot || dut_events[number].announced) begin
        fail($sformatf(
             "cycle %0d: slot %0d announces event %0d, which took no slot", cycle, trig_slot, number
             ));
      end else begin
        // the first trigger after a commit comes from the impact placed on the P-th frame after it
        if (settle_expect >= 0) begin
          longint t0 = longint'(info[`CRS_SLOT_WS_MSB:`CRS_SLOT_WS_LSB]) +
              longint'(info[`CRS_SLOT_P_MSB:`CRS_SLOT_P_LSB]);
          checks++;
          settle_checked++;
          if (t0 != settle_expect)
            fail($sformatf(
                 "event %0d: first-hit frame %0d, expected %0d (P-th frame after the apply)",
                 number,
                 t0,
                 settle_expect
                 ));
          settle_expect = -1;
        end
        dut_events[number].announced = 1'b1;
        dut_events[number].slot = int'(trig_slot);
        dut_events[number].release_at = 0;
        dut_events[number].info = info;
        thr_queue_event.push_back(number);
        thr_queue_slot.push_back(int'(trig_slot));
      end
    end

    // threshold responses, two cycles after the request
    if (thr_pipe_valid[1]) begin
      if (!thr_rsp_valid) fail($sformatf("cycle %0d: no threshold response", cycle));
      number = thr_pipe_event[1];
      dut_events[number].thr[thr_pipe_channel[1]] = longint'(thr_rsp_data);
      dut_events[number].thr_ue |= thr_rsp_ue;
      dut_events[number].thr_count++;
    end
    thr_pipe_valid[1]   = thr_pipe_valid[0];
    thr_pipe_event[1]   = thr_pipe_event[0];
    thr_pipe_channel[1] = thr_pipe_channel[0];
    thr_pipe_valid[0]   = 1'b0;
  endtask

  task automatic drive_threshold_reads();
    thr_rd_valid = 1'b0;
    if (!thr_read_busy && thr_queue_event.size() > 0) begin
      thr_read_event = thr_queue_event.pop_front();
      thr_rd_slot = 1'(thr_queue_slot.pop_front());
      thr_read_channel = 0;
      thr_read_busy = 1'b1;
    end
    if (!thr_read_busy) return;
    thr_rd_valid = 1'b1;
    thr_rd_channel = 4'(thr_read_channel);
    thr_pipe_valid[0] = 1'b1;
    thr_pipe_event[0] = thr_read_event;
    thr_pipe_channel[0] = thr_read_channel;
    thr_read_channel++;
    if (thr_read_channel == CHANNELS) thr_read_busy = 1'b0;
  endtask

  // A slot is freed a random time after its window closed. A release in mid-capture stops the
  // mean-square freeze at a word the model cannot place (it sees words about 25 cycles earlier),
  // so that case is left out here.
  task automatic drive_releases();
    int index;
    slot_free = 2'b00;
    foreach (dut_events[number]) begin
      if (dut_events[number].announced && !dut_events[number].released &&
          dut_events[number].release_at == 0 &&
          !slot_of(
              dut_events[number].slot
          ) [`CRS_SLOT_CAPTURING])
        dut_events[number].release_at = cycle + longint'($urandom_range(RELEASE_MAX, RELEASE_MIN));
      if (dut_events[number].announced && !dut_events[number].released &&
          dut_events[number].release_at != 0 && dut_events[number].release_at <= cycle &&
          dut_events[number].thr_count == CHANNELS && slot_free == 2'b00) begin
        dut_events[number].released = 1'b1;
        dut_events[number].info = slot_of(dut_events[number].slot);
        dut_events[number].complete_at_release = !dut_events[number].info[`CRS_SLOT_CAPTURING];
        slot_free[dut_events[number].slot] = 1'b1;
        index = crs_model_find_event(model, number);
        if (index >= 0) crs_model_slot_release(model, cycle, index);
      end
    end
  endtask

  // compare every released trigger whose window the model has closed
  task automatic compare_ready();
    longint desc[32];
    longint care[32];
    longint thr[16];
    int outcome;
    int index;
    bit [SLOT_W-1:0] info;
    longint expected_ws;
    foreach (dut_events[number]) begin
      if (!dut_events[number].released || dut_events[number].compared) continue;
      index = crs_model_find_event(model, number);
      if (index < 0) continue;
      if (crs_model_get_expected(model, index, desc, care, outcome) != 1) continue;
      dut_events[number].compared = 1'b1;
      info = dut_events[number].info;
      compare_field(number, "event number", longint'(info[`CRS_SLOT_EVENT_MSB:`CRS_SLOT_EVENT_LSB]),
                    desc[0][63:32], care[0][63:32]);
      compare_field(number, "timestamp", longint'(info[`CRS_SLOT_TIME_MSB:`CRS_SLOT_TIME_LSB]),
                    desc[1][47:0], care[1][47:0]);
      compare_field(number, "generation", longint'(info[`CRS_SLOT_GEN_MSB:`CRS_SLOT_GEN_LSB]),
                    desc[1][55:48], care[1][55:48]);
      compare_field(number, "W", longint'(info[`CRS_SLOT_W_MSB:`CRS_SLOT_W_LSB]), desc[2][11:0],
                    care[2][11:0]);
      compare_field(number, "pretrigger", longint'(info[`CRS_SLOT_P_MSB:`CRS_SLOT_P_LSB]),
                    desc[2][26:16], care[2][26:16]);
      compare_field(number, "bank", longint'(info[`CRS_SLOT_BANK]), desc[2][32], care[2][32]);
      compare_field(number, "bank ID", longint'(info[`CRS_SLOT_BANK_ID_MSB:`CRS_SLOT_BANK_ID_LSB]),
                    desc[2][63:48], care[2][63:48]);
      compare_field(number, "hit mask", longint'(info[`CRS_SLOT_HIT_MSB:`CRS_SLOT_HIT_LSB]),
                    desc[3][15:0], care[3][15:0]);

      // the window start follows from the timestamp (frame time is sequence plus one) and pretrigger
      if (care[1][47:0] == 48'hFFFFFFFFFFFF) begin
        expected_ws = longint'(desc[1][47:0]) - 1 - longint'(desc[2][26:16]);
        compare_field(number, "window start", longint'(info[`CRS_SLOT_WS_MSB:`CRS_SLOT_WS_LSB]),
                      expected_ws, 32'hFFFFFFFF);
      end

      // slot flags are descriptor flags 8 to 13, final only once capture has ended
      flags_seen |= info[`CRS_SLOT_FLAGS_MSB:`CRS_SLOT_FLAGS_LSB];
      if (dut_events[number].complete_at_release)
        compare_field(number, "flags", longint'(info[`CRS_SLOT_FLAGS_MSB:`CRS_SLOT_FLAGS_LSB]),
                      desc[0][29:24], care[0][29:24]);

      // the model leaves feature 16 to 19 out when a mean square at the trigger was in doubt
      if (crs_model_event_thresholds(model, index, thr) != 1 || dut_events[number].thr_ue) begin
        fail($sformatf("event %0d: threshold snapshot not readable", number));
      end else if (care[14] != 0) begin
        for (int c = 0; c < CHANNELS; c++)
        compare_field(number, $sformatf("threshold %0d", c), dut_events[number].thr[c], thr[c],
                      48'hFFFFFFFFFFFF);
      end
    end
  endtask

  task automatic compare_field(int unsigned number, string name, longint seen, longint expected,
                               longint care);
    checks++;
    if (((seen ^ expected) & care) != 0)
      fail($sformatf(
           "event %0d %s: expected %0d (0x%0h), seen %0d (0x%0h)",
           number,
           name,
           expected,
           expected,
           seen,
           seen
           ));
  endtask

  task automatic compare_counter(string name, int offset, int unsigned seen);
    int value;
    checks++;
    if (!crs_model_counter_value(model, offset, value)) begin
      fail($sformatf("%s: the model does not know the counter", name));
    end else if (int'(seen) != value) begin
      fail($sformatf("%s: model %0d, dut %0d", name, value, seen));
    end
  endtask

  // stimulus: background noise plus impacts with per-channel arrival delays
  typedef struct {
    int  frame;
    int  delay[CHANNELS];
    real amplitude[CHANNELS];
    real period;
    real decay;
  } impact_t;

  impact_t impacts                    [$];
  int      frame_number = 0;
  int      noise = 6;
  real     two_pi = 6.283185307179586;

  function automatic int clip14(real value);
    if (value > 8191.0) return 8191;
    if (value < -8192.0) return -8192;
    return int'(value);
  endfunction

  function automatic int sample_at(int frame, int channel);
    real value = real'($signed($urandom_range(2 * noise, 0)) - noise);
    foreach (impacts[i]) begin
      int k = frame - impacts[i].frame - impacts[i].delay[channel];
      if (k >= 0 && k < 400)
        value += impacts[i].amplitude[channel] * $exp(
            -real'(k) / impacts[i].decay
        ) * $cos(
            two_pi * real'(k) / impacts[i].period
        );
    end
    return clip14(value);
  endfunction

  task automatic add_impact(int frame, int spread, int peak);
    impact_t impact;
    impact.frame  = frame;
    impact.period = 3.0 + real'($urandom_range(12, 0));
    impact.decay  = 10.0 + real'($urandom_range(80, 0));
    for (int c = 0; c < CHANNELS; c++) begin
      impact.delay[c] = spread > 0 ? $urandom_range(spread, 0) : 0;
      impact.amplitude[c] = real'($urandom_range(peak, 40));
      if ($urandom_range(3, 0) == 0) impact.amplitude[c] = 0.0;
    end
    impacts.push_back(impact);
  endtask

  // one frame, with a rare lost or mis-tagged word
  task automatic send_frame(bit corrupt);
    int lost = corrupt ? $urandom_range(CHANNELS - 1, 0) : -1;
    for (int c = 0; c < CHANNELS; c++) begin
      if (c == lost) begin
        step(1'b0, 0, 0);
        continue;
      end
      step(1'b1, c, sample_at(frame_number, c) & 16'h3FFF);
      if (($urandom_range(1, 0) == 0) && compare_due()) compare_ready();
    end
    frame_number++;
    while (impacts.size() > 0 && frame_number - impacts[0].frame > 600) void'(impacts.pop_front());
  endtask

  function automatic bit compare_due();
    return (cycle % 64) == 0;
  endfunction

  task automatic idle(int cycles);
    repeat (cycles) begin
      step(1'b0, 0, 0);
      if (compare_due()) compare_ready();
    end
  endtask

  task automatic traffic(int frames, int gap_min, int gap_max, int spread, int peak);
    int next = frame_number + $urandom_range(gap_max, gap_min);
    repeat (frames) begin
      if (frame_number == next) begin
        add_impact(frame_number, spread, peak);
        next = frame_number + $urandom_range(gap_max, gap_min);
      end
      send_frame($urandom_range(999, 0) == 0);
    end
  endtask

  task automatic choose_next();
    next_hp_shift = 4'($urandom_range(12, 6));
    next_ms_shift = 4'($urandom_range(13, 8));
    next_ms_min   = 32'($urandom_range(1024, 64));
    for (int c = 0; c < CHANNELS; c++) begin
      next_gain[c*12+:12] = 12'($urandom_range(1400, 700));
      next_thresh[c*8+:8] = 8'($urandom_range(120, 48));
    end
    next_coinc_count = 5'($urandom_range(4, 1));
    next_coinc_window = 16'($urandom_range(40, 2));
    next_holdoff = 16'($urandom_range(600, 0));
    next_w = 12'(32 * $urandom_range(24, 8));
    next_p = 11'($urandom_range(200, 128));
    if (next_p >= 11'(next_w)) next_p = 11'(next_w) - 11'd32;
  endtask

  // A commit lands at a boundary, and only in an ADC gap do the model (which sees words at the
  // port) and the trigger (which sees them about 25 cycles later) agree on its cycle. Triggering
  // is therefore switched off in one gap, the windows are left to close, and the commit is made
  // in a second gap.
  task automatic commit_in_gap(bit settle_edge);
    int saved_noise = noise;
    choose_next();
    idle(40);
    model_write(REG_CTRL, 32'h6);
    ctrl_trig_en = 1'b0;
    noise = 2;
    traffic(int'(cfg_w) + 60, 100000, 100001, 0, 100);
    idle(40);
    request_commit();
    applied_now = 1'b0;
    for (int k = 0; k < 40 && !applied_now; k++) idle(1);
    if (!applied_now) begin
      fail("the commit was not applied in the gap");
      return;
    end
    model_write(REG_CTRL, 32'h7);
    ctrl_trig_en = 1'b1;
    noise = saved_noise;
    idle(10);
    if (settle_edge) begin
      settle_expect = longint'(apply_seq) + longint'(next_p);
      // the next frame is the first after the apply, so the P-th is P - 1 frames on
      impacts.push_back('{frame: frame_number + int'(next_p) - 1, delay: '{default: 0},
                        amplitude: '{default: 4000.0}, period: 8.0, decay: 30.0});
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    model = crs_model_new(0);

    // reset, then the first configuration while the port is still idle
    repeat (4) step(1'b0, 0, 0);
    @(negedge clk);
    cycle++;
    rst_n = 1'b1;
    reset_cycle = cycle;
    init_end = reset_cycle + INIT_CYCLES;
    crs_model_reset(model, reset_cycle);
    port_last_valid = reset_cycle - 1;
    crs_model_idle(model, cycle);
    idle(20);
    next_hp_shift = 4'd10;
    next_ms_shift = 4'd12;
    next_ms_min = 32'h100;
    next_gain = {CHANNELS{12'd1024}};
    next_thresh = {CHANNELS{8'h50}};
    next_coinc_count = 5'd3;
    next_coinc_window = 16'd20;
    next_holdoff = 16'd300;
    next_w = 12'd256;
    next_p = 11'd128;
    request_commit();
    model_write(REG_CTRL, 32'h7);
    ctrl_trig_en = 1'b1;
    for (int k = 0; k < 40 && commit_waiting; k++) idle(1);
    if (commit_waiting) $fatal(1, "first commit never applied");
    idle(30);


    // impacts before the pretrigger has filled, then ordinary traffic with slot pressure
    // The first frame written after the init sweep is order-free when a frame starts just before
    // the sweep ends, so the port pauses around it.
    while (cycle + 16 < init_end - 40) traffic(1, 20, 60, 10, 6000);
    while (cycle < init_end + 5) idle(1);
    traffic(200, 20, 60, 10, 6000);
    traffic(1500, 80, 400, 12, 9000);

    // a commit in a gap, with an impact on the first frame triggering is allowed again
    commit_in_gap(1'b1);
    traffic(900, 100, 500, 8, 8000);
    commit_in_gap(1'b1);
    traffic(900, 60, 300, 8, 8000);

    // the ADC stops in mid-frame during a capture, and comes back with a mid-frame tag
    noise = 2;
    traffic(700, 100000, 100001, 0, 100);
    noise = 6;
    add_impact(frame_number + 2, 4, 8000);
    traffic(40, 100000, 100001, 4, 8000);
    for (int c = 0; c < 9; c++) step(1'b1, c, sample_at(frame_number, c) & 16'h3FFF);
    idle(int'(cfg_watchdog) + 50);
    for (int c = 6; c < CHANNELS; c++) step(1'b1, c, sample_at(frame_number, c) & 16'h3FFF);
    frame_number++;
    traffic(1200, 80, 400, 10, 8000);

    // quiet tail, so every window closes and every slot is freed
    noise = 3;
    traffic(700, 100000, 100001, 0, 100);
    idle(RELEASE_MAX + 200);
    compare_ready();

    // counters at rest
    compare_counter("TRIGGERS", 'h0C0, count_trigger);
    compare_counter("DROP_SLOT", 'h0CC, count_drop_slot);
    compare_counter("RETRIGGERS", 'h0D8, count_retrigger);
    compare_counter("CAND_EXPIRED", 'h0F8, count_expired);
    checks++;
    if (crs_model_counters_check(
            model, count_trigger, count_trigger - count_drop_slot, count_drop_slot, count_drop_slot
        ) != 0)
      fail("model counter check failed");

    checks++;
    if (settle_checked != 2) fail($sformatf("%0d of 2 settle-edge triggers seen", settle_checked));
    checks++;
    if (!flags_seen[`CRS_SFLAG_WATCHDOG]) fail("no record carried the WATCHDOG flag");

    // every model trigger was seen and compared
    for (int i = 0; i < crs_model_expected_count(model); i++) begin
      longint desc[32];
      longint care[32];
      int outcome;
      int unsigned number;
      checks++;
      if (crs_model_get_expected(model, i, desc, care, outcome) != 1) begin
        if (outcome != CRS_OUTCOME_DROP_SLOT)
          fail($sformatf("model trigger %0d never closed its window", i));
        continue;
      end
      number = int'(desc[0][63:32]);
      if (outcome == CRS_OUTCOME_DROP_SLOT) continue;
      if (!dut_events.exists(number) || !dut_events[number].compared)
        fail($sformatf("model trigger %0d (event %0d) was not compared with the dut", i, number));
    end

    $display("triggers %0d, drops %0d, retriggers %0d, expired %0d, slot flags seen %b",
             count_trigger, count_drop_slot, count_retrigger, count_expired, flags_seen);
    crs_model_free(model);
    if (errors == 0 && checks > 0) $display("RESULT tb_acquire PASS checks=%0d", checks);
    else $display("RESULT tb_acquire FAIL errors=%0d", errors);
    $finish;
  end

endmodule
