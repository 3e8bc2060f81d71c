`include "crs_defs.vh"

module crs_front_end (
    input                         clk,
    input                         rst_n,
    input                         s_adc_valid,
    input  [                 3:0] s_adc_channel,
    input  [   `CRS_SAMPLE_W-1:0] s_adc_data,
    input  [                 3:0] cfg_hp_shift,
    input  [                 3:0] cfg_ms_shift,
    input  [       `CRS_MS_W-1:0] cfg_ms_min,
    input  [`CRS_CHANNELS*12-1:0] cfg_gain,
    input                         cfg_apply,
    input  [                 3:0] shadow_hp_shift,
    input  [                 3:0] shadow_ms_shift,
    input  [       `CRS_MS_W-1:0] shadow_ms_min,
    input  [`CRS_CHANNELS*12-1:0] shadow_gain,
    input                         shadow_write,
    input  [                 4:0] settings_lag,
    input  [                23:0] cfg_watchdog,
    input  [   `CRS_CHANNELS-1:0] freeze_mask,
    input                         settings_hold,
    input                         scrub_en,
    input                         scrub_tick,
    output                        fe_valid,
    output [                 3:0] fe_channel,
    output [   `CRS_SAMPLE_W-1:0] fe_sample,
    output [   `CRS_SAMPLE_W-1:0] fe_sample_alt,
    output [                 3:0] fe_take_main,
    output [                 4:0] fe_take_alt,
    output                        fe_take_alt_now,
    output                        fe_clip,
    output [       `CRS_MS_W-1:0] fe_ms,
    output                        fe_frame_start,
    output [   `CRS_CHANNELS-1:0] fe_end_mask,
    output [      `CRS_SEQ_W-1:0] fe_seq,
    output                        fe_ue_valid,
    output [                 3:0] fe_ue_channel,
    output                        wd_fire,
    output                        fe_ready,
    output                        cnt_frame_error,
    output                        cnt_watchdog,
    output                        tmr_fix,
    output                        err_valid,
    output                        err_ue,
    output [                 5:0] err_mem,
    output [                15:0] err_addr,
    output [                 2:0] err_ce_count,
    output [                 2:0] err_ue_count,
    output                        err_lost
);

  localparam CHANNELS = `CRS_CHANNELS;
  localparam SAMPLE_W = `CRS_SAMPLE_W;
  localparam MS_W = `CRS_MS_W;
  localparam SEQ_W = `CRS_SEQ_W;
  localparam ACC_W = 24;
  localparam GAIN_W = 12;
  localparam FILTER_W = SAMPLE_W + 2 * ACC_W;
  localparam SET_W = `CRS_FE_SET_W;
  localparam MS_WORD_W = MS_W + 1;
  localparam WORD_W = 4 + SAMPLE_W;
  localparam COUNT_W = 5;
  localparam WORD_CHECK_W = 6;
  // words wait in the input line until the state arrays have swept, one cycle per entry
  localparam DELAY = CHANNELS;
  localparam [31:0] FILTER_RESET = `CRS_FILTER_RESET;
  localparam [MS_W-1:0] MS_MIN_RESET = `CRS_MS_MIN_RESET;
  localparam [31:0] GAIN_RESET = `CRS_GAIN_RESET;

  // watchdog
  // The watchdog runs a cycle behind the port on registered inputs, so that the voted limit meets
  // only a flop, and its hit enters the input line one place later. The valid flag resets high,
  // so that the first cycle after reset keeps the reset state.
  localparam GAP_W = 25;
  localparam GAP_LOW_W = 12;
  localparam GAP_HIGH_W = GAP_W - GAP_LOW_W;
  localparam PORT_W = 1 + 24;

  wire [    PORT_W-1:0] port_word;
  wire                  port_fix;
  wire                  gap_low_fix;
  wire                  gap_high_fix;
  wire                  armed_fix;
  wire                  adc_valid;
  wire [          23:0] wd_limit;
  // the gap is counted with the current cycle in it, so that the compare needs no increment
  wire [     GAP_W-1:0] gap_ahead;
  wire [ GAP_LOW_W-1:0] gap_low;
  wire [GAP_HIGH_W-1:0] gap_high;
  wire                  wd_armed;
  wire                  wd_hit;
  wire                  gap_step;
  wire                  gap_carry;

  assign {adc_valid, wd_limit} = port_word;
  assign gap_ahead = {gap_high, gap_low};
  assign wd_hit = !adc_valid && wd_armed && wd_limit != 24'd0 && gap_ahead >= {1'b0, wd_limit};

  // The gap of a disarmed watchdog is never compared, so its count leaves out the hit. The count
  // stops at 2^24, the first value with the top bit set.
  assign gap_step = wd_armed && !gap_high[GAP_HIGH_W-1];
  assign gap_carry = gap_step && gap_low == {GAP_LOW_W{1'b1}};

  crs_tmr_word #(
      .WIDTH(PORT_W),
      .RESET({1'b1, 24'd0})
  ) u_watch_port (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data({s_adc_valid, cfg_watchdog}),
      .value(port_word),
      .fix(port_fix)
  );

  // gap count in two words, so that no increment or parity runs over all 25 bits
  crs_tmr_word #(
      .WIDTH(GAP_LOW_W),
      .RESET({{(GAP_LOW_W - 1) {1'b0}}, 1'b1})
  ) u_watch_gap_low (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(adc_valid | gap_step),
      .wr_data(adc_valid ? {{(GAP_LOW_W - 1) {1'b0}}, 1'b1} : gap_low + 1'b1),
      .value(gap_low),
      .fix(gap_low_fix)
  );

  crs_tmr_word #(
      .WIDTH(GAP_HIGH_W),
      .RESET({GAP_HIGH_W{1'b0}})
  ) u_watch_gap_high (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(adc_valid | gap_carry),
      .wr_data(adc_valid ? {GAP_HIGH_W{1'b0}} : gap_high + 1'b1),
      .value(gap_high),
      .fix(gap_high_fix)
  );

  crs_tmr_word #(
      .WIDTH(1),
      .RESET(1'b1)
  ) u_watch_armed (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(adc_valid | wd_hit),
      .wr_data(adc_valid),
      .value(wd_armed),
      .fix(armed_fix)
  );

  wire watch_fix = port_fix | gap_low_fix | gap_high_fix | armed_fix;

  // input line
  localparam LINE_W = DELAY + DELAY - 1;

  wire [            LINE_W-1:0] line_word;
  wire                          line_fix;
  wire [             DELAY-1:0] line_valid;
  wire [             DELAY-2:0] line_wd;
  wire [      WORD_CHECK_W-1:0] port_check;
  reg  [      DELAY*WORD_W-1:0] line_word_reg;
  reg  [DELAY*WORD_CHECK_W-1:0] line_check_reg;

  assign {line_valid, line_wd} = line_word;

  crs_tmr_word #(
      .WIDTH(LINE_W),
      .RESET({LINE_W{1'b0}})
  ) u_line (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data({line_valid[DELAY-2:0], s_adc_valid, line_wd[DELAY-3:0], wd_hit}),
      .value(line_word),
      .fix(line_fix)
  );

  // tag and sample carry check bits through the line
  // verilator lint_off UNUSEDSIGNAL
  wire [WORD_W+WORD_CHECK_W-1:0] port_code;
  // verilator lint_on UNUSEDSIGNAL
  wire [WORD_W-1:0] in_word;
  wire in_ue;

  crs_secded_enc #(
      .DATA_W(WORD_W)
  ) u_line_enc (
      .data({s_adc_channel, s_adc_data}),
      .code(port_code)
  );

  assign port_check = port_code[WORD_W+WORD_CHECK_W-1:WORD_W];

  always @(posedge clk) begin
    line_word_reg  <= {line_word_reg[(DELAY-1)*WORD_W-1:0], s_adc_channel, s_adc_data};
    line_check_reg <= {line_check_reg[(DELAY-1)*WORD_CHECK_W-1:0], port_check};
  end

  // verilator lint_off UNUSEDSIGNAL
  wire in_ce;
  wire [WORD_CHECK_W-1:0] in_syndrome;
  // verilator lint_on UNUSEDSIGNAL

  crs_secded_dec #(
      .DATA_W(WORD_W)
  ) u_line_dec (
      .code({
        line_check_reg[DELAY*WORD_CHECK_W-1-:WORD_CHECK_W], line_word_reg[DELAY*WORD_W-1-:WORD_W]
      }),
      .data(in_word),
      .ce(in_ce),
      .ue(in_ue),
      .syndrome(in_syndrome)
  );

  wire [3:0] in_channel = in_word[WORD_W-1-:4];
  wire [SAMPLE_W-1:0] in_data = in_word[SAMPLE_W-1:0];
  // a word that cannot be corrected is dropped, as a word lost at the port would be
  wire in_valid = line_valid[DELAY-1] && !in_ue;
  wire in_wd = line_wd[DELAY-2];

  // frame tracking
  localparam FRAME_W = 1 + 1 + 4 + CHANNELS + COUNT_W;

  wire [ FRAME_W-1:0] frame_word;
  wire                frame_fix;
  wire                frame_open;
  wire                frame_closed;
  wire [         3:0] last_tag;
  wire [CHANNELS-1:0] present;
  wire [ COUNT_W-1:0] frame_words;
  reg                 open_next;
  reg                 closed_next;
  reg  [         3:0] last_tag_next;
  reg  [CHANNELS-1:0] present_next;
  reg  [ COUNT_W-1:0] frame_words_next;

  assign {frame_open, frame_closed, last_tag, present, frame_words} = frame_word;

  // discarded words count too, so the word after the sixteenth opens a frame whatever its tag
  wire frame_full = (frame_words == CHANNELS[COUNT_W-1:0]);
  wire new_frame = (in_channel == 4'd0) || (last_tag == 4'd15) || frame_full;
  wire keep = in_valid && (new_frame || in_channel > last_tag);
  wire frame_start = keep && new_frame;
  wire [CHANNELS-1:0] channel_bit = {{(CHANNELS - 1) {1'b0}}, 1'b1} << in_channel;
  wire frame_live = frame_open && !frame_closed;
  wire [CHANNELS-1:0] end_mask = frame_live ? present : {CHANNELS{1'b1}};
  wire frame_error = (frame_start || in_wd) && frame_live && (present != {CHANNELS{1'b1}});

  always @(*) begin
    open_next        = frame_open;
    closed_next      = frame_closed;
    last_tag_next    = last_tag;
    present_next     = present;
    frame_words_next = frame_words;
    if (in_valid)
      frame_words_next = new_frame ? {{(COUNT_W - 1) {1'b0}}, 1'b1} : frame_words + 1'b1;
    if (keep) begin
      open_next     = 1'b1;
      closed_next   = 1'b0;
      last_tag_next = in_channel;
      present_next  = new_frame ? channel_bit : (present | channel_bit);
    end else if (in_wd) begin
      // the watchdog closes the frame, so the next word opens a new one whatever its tag
      closed_next   = 1'b1;
      last_tag_next = 4'd15;
    end
  end

  crs_tmr_word #(
      .WIDTH(FRAME_W),
      .RESET({1'b0, 1'b0, 4'd15, {CHANNELS{1'b0}}, {COUNT_W{1'b0}}})
  ) u_frame (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(in_valid | in_wd),
      .wr_data({open_next, closed_next, last_tag_next, present_next, frame_words_next}),
      .value(frame_word),
      .fix(frame_fix)
  );

  // Settings of the word's own frame, taken when the frame's first word is kept. After an apply the
  // trigger holds the old ones for frames that reached the port before the boundary or the commit.
  localparam SETTINGS_W = 4 + 4 + MS_W;
  localparam GAINS_W = CHANNELS * GAIN_W;

  wire [SETTINGS_W-1:0] frame_settings;
  wire [   GAINS_W-1:0] frame_gain;
  wire [           3:0] frame_hp_shift;
  wire [           3:0] frame_ms_shift;
  wire [      MS_W-1:0] frame_ms_min;
  wire                  frame_settings_fix;
  wire                  frame_gain_fix;

  // pending apply
  // An apply at a boundary made at the trigger's hit stage comes after the first words of the
  // frames behind the boundary word have left the input line, so every word of a frame that may
  // still be counted after an apply carries a main version, under its frame's settings, and an
  // alternative under the shadow set. Each word in flight keeps its frame's age, the cycles since
  // the frame's first word left the line, and is decided on its own: for the alternative by an
  // apply that counts its frame, for the main version by an apply that does not, by a shadow
  // write, or once its frame is too old for any apply to count it.
  //
  // The trigger counts a frame whose start is at the hit stage, 9 cycles behind the line, in the
  // apply cycle when no lag was open in that cycle or the one before, and else only from lag + 1
  // cycles after the apply. A frame of age a in the apply cycle is counted if a <= 9 in the first
  // case and a + lag <= 8 in the second.
  localparam AGE_W = 4;
  localparam [AGE_W-1:0] LAST_AGE = 4'd9;
  localparam STAGES = 9;
  localparam FLIGHT_W = STAGES * (1 + AGE_W);
  // the capture's stages hold the words of stages 5 to 9
  localparam OUT_STAGE = 4;
  localparam TAKE_W = STAGES - OUT_STAGE;
  localparam FRAME_PICK_W = 1 + AGE_W + 1;

  function counted;
    input [AGE_W-1:0] age;
    input [4:0] lag;
    input no_lag;
    begin
      counted = (age <= LAST_AGE - 4'd1 && lag <= {1'b0, LAST_AGE - 4'd1 - age}) ||
          (no_lag && age == LAST_AGE);
    end
  endfunction

  function [AGE_W-1:0] age_step;
    input [AGE_W-1:0] age;
    begin
      age_step = (age > LAST_AGE) ? age : age + 1'b1;
    end
  endfunction

  wire [          5:0] pick_word;
  wire [FRAME_PICK_W-1:0] frame_pick;
  wire [    FLIGHT_W-1:0] flight_word;
  wire [ 2*TAKE_W-2:0] take_word;
  wire                  pick_fix;
  wire                  frame_pick_fix;
  wire                  flight_fix;
  wire                  take_fix;
  wire                  stale_seen;
  wire [           4:0] lag_before;
  wire                  frame_alt;
  wire [     AGE_W-1:0] frame_age;
  wire                  frame_new_seen;
  wire [      TAKE_W-2:0] take_main;
  wire [      TAKE_W-1:0] take_alt;

  assign {stale_seen, lag_before} = pick_word;
  assign {frame_alt, frame_age, frame_new_seen} = frame_pick;
  assign {take_main, take_alt} = take_word;

  wire lag_none = settings_lag == 5'd0 && lag_before == 5'd0;
  wire frame_eligible = !settings_hold;

  // the open frame, with a frame start in this cycle
  wire frame_undecided = frame_start ? frame_eligible : (frame_alt && !stale_seen);
  wire [AGE_W-1:0] open_age = frame_start ? {AGE_W{1'b0}} : frame_age;
  wire open_new = cfg_apply && frame_undecided && counted(open_age, settings_lag, lag_none);
  wire open_main = frame_undecided && !open_new && (cfg_apply || open_age >= LAST_AGE);
  wire frame_alt_next = frame_undecided && !open_new && !open_main;

  // words in flight, stage 1 in bit 0
  wire [STAGES-1:0] flight_undecided;
  wire [AGE_W-1:0] flight_age[0:STAGES-1];
  wire [STAGES-1:0] flight_new;
  wire [STAGES-1:0] flight_main;
  wire [FLIGHT_W-1:0] flight_next;
  // verilator lint_off UNUSEDSIGNAL
  // a word leaves stage 9 with one version, so its main decision needs no register
  wire [STAGES-1:0] take_main_next;
  // verilator lint_on UNUSEDSIGNAL
  wire [STAGES-1:0] take_alt_next;

  genvar stage;
  generate
    for (stage = 0; stage < STAGES; stage = stage + 1) begin : g_flight
      assign {flight_undecided[stage], flight_age[stage]} =
          flight_word[stage*(1+AGE_W)+:1+AGE_W];
      assign flight_new[stage] = cfg_apply && flight_undecided[stage] &&
          counted(flight_age[stage], settings_lag, lag_none);
      assign flight_main[stage] = flight_undecided[stage] && !flight_new[stage] &&
          (cfg_apply || stale_seen || flight_age[stage] >= LAST_AGE);
      if (stage == 0) begin : g_first
        assign flight_next[0+:1+AGE_W] = {keep && frame_alt_next, age_step(open_age)};
        assign take_main_next[0] = keep && open_main;
        assign take_alt_next[0] = keep && open_new;
      end else begin : g_later
        assign flight_next[stage*(1+AGE_W)+:1+AGE_W] = {
          flight_undecided[stage-1] && !flight_new[stage-1] && !flight_main[stage-1],
          age_step(flight_age[stage-1])
        };
        assign take_main_next[stage] = flight_main[stage-1];
        assign take_alt_next[stage] = flight_new[stage-1];
      end
    end
  endgenerate

  // A word of the last stage writes its mean square and enters the capture's last open stage in
  // the apply cycle, so its alternative is taken from the apply itself.
  wire take_alt_now = flight_new[STAGES-1];

  crs_tmr_word #(
      .WIDTH(6),
      .RESET(6'd0)
  ) u_pick (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data({shadow_write, settings_lag}),
      .value(pick_word),
      .fix(pick_fix)
  );

  crs_tmr_word #(
      .WIDTH(FRAME_PICK_W),
      .RESET({FRAME_PICK_W{1'b0}})
  ) u_frame_pick (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data({frame_alt_next, age_step(open_age), open_new}),
      .value(frame_pick),
      .fix(frame_pick_fix)
  );

  crs_tmr_word #(
      .WIDTH(FLIGHT_W),
      .RESET({FLIGHT_W{1'b0}})
  ) u_flight (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data(flight_next),
      .value(flight_word),
      .fix(flight_fix)
  );

  crs_tmr_word #(
      .WIDTH(2 * TAKE_W - 1),
      .RESET({(2 * TAKE_W - 1) {1'b0}})
  ) u_take (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data({take_main_next[STAGES-2:OUT_STAGE], take_alt_next[STAGES-1:OUT_STAGE]}),
      .value(take_word),
      .fix(take_fix)
  );

  wire                  frame_take = frame_start && !settings_hold;
  // a frame counted by the last apply loads the new active set, which equals the shadow set then
  wire                  frame_load = frame_take || (frame_new_seen && !frame_start);

  assign {frame_hp_shift, frame_ms_shift, frame_ms_min} = frame_settings;

  // reset, because a first frame held after an apply keeps them
  crs_tmr_word #(
      .WIDTH(SETTINGS_W),
      .RESET({FILTER_RESET[3:0], FILTER_RESET[11:8], MS_MIN_RESET})
  ) u_frame_settings (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(frame_load),
      .wr_data({cfg_hp_shift, cfg_ms_shift, cfg_ms_min}),
      .value(frame_settings),
      .fix(frame_settings_fix)
  );

  crs_tmr_word #(
      .WIDTH(GAINS_W),
      .RESET({(CHANNELS / 2) {GAIN_RESET[27:16], GAIN_RESET[11:0]}})
  ) u_frame_gain (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(frame_load),
      .wr_data(cfg_gain),
      .value(frame_gain),
      .fix(frame_gain_fix)
  );

  wire [SET_W-1:0] cfg_set_word = {
    cfg_hp_shift, cfg_ms_shift, cfg_ms_min, cfg_gain[in_channel*GAIN_W+:GAIN_W]
  };
  wire [SET_W-1:0] frame_set_word = {
    frame_hp_shift, frame_ms_shift, frame_ms_min, frame_gain[in_channel*GAIN_W+:GAIN_W]
  };
  wire [SET_W-1:0] shadow_set_word = {
    shadow_hp_shift, shadow_ms_shift, shadow_ms_min, shadow_gain[in_channel*GAIN_W+:GAIN_W]
  };

  wire [SET_W-1:0] word_settings = (frame_take || (frame_new_seen && !frame_start)) ?
      cfg_set_word : frame_set_word;
  wire [SET_W-1:0] word_settings_alt = frame_undecided ? shadow_set_word : word_settings;

  // state arrays
  wire filter_init_busy;
  wire ms_init_busy;
  wire filter_wr_valid;
  wire [3:0] filter_wr_addr;
  wire [FILTER_W-1:0] filter_wr_data;
  wire [FILTER_W-1:0] filter_rsp_data;
  wire filter_rsp_ue;
  wire ms_wr_valid;
  wire [3:0] ms_wr_addr;
  wire [MS_WORD_W-1:0] ms_wr_data;
  wire [MS_WORD_W-1:0] ms_rsp_data;
  wire ms_rsp_ue;
  wire filter_err_valid;
  wire filter_err_ue;
  wire [3:0] filter_err_addr;
  wire ms_err_valid;
  wire filter_drop_valid;
  wire filter_drop_ue;
  wire ms_drop_valid;
  wire ms_drop_ue;
  wire ms_err_ue;
  wire [3:0] ms_err_addr;

  // verilator lint_off UNUSEDSIGNAL
  // correctable errors are fixed in the response and counted through the error port
  wire filter_rsp_ce;
  wire ms_rsp_ce;
  wire filter_scrub_wrap;
  wire ms_scrub_wrap;
  wire filter_rsp_valid;
  wire ms_rsp_valid;
  // verilator lint_on UNUSEDSIGNAL

  wire [1:0] state_mem_fix;

  crs_ram_secded #(
      .DATA_W (FILTER_W),
      .DEPTH  (CHANNELS),
      .ADDR_W (4),
      .BACKEND(0),
      .RECHECK(1),
      .MEM_ID (`CRS_MEM_FE_FILTER)
  ) u_filter_state (
      .clk(clk),
      .rst_n(rst_n),
      .init_start(1'b0),
      .init_busy(filter_init_busy),
      .rd_valid(keep),
      .rd_addr(in_channel),
      .wr_valid(filter_wr_valid),
      .wr_addr(filter_wr_addr),
      .wr_data(filter_wr_data),
      .rsp_valid(filter_rsp_valid),
      .rsp_data(filter_rsp_data),
      .rsp_ce(filter_rsp_ce),
      .rsp_ue(filter_rsp_ue),
      .scrub_en(scrub_en),
      .scrub_tick(scrub_tick),
      .scrub_wrap(filter_scrub_wrap),
      .err_valid(filter_err_valid),
      .err_ue(filter_err_ue),
      .err_addr(filter_err_addr),
      .err_drop(filter_drop_valid),
      .err_drop_ue(filter_drop_ue),
      .tmr_fix(state_mem_fix[0])
  );

  crs_ram_secded #(
      .DATA_W (MS_WORD_W),
      .DEPTH  (CHANNELS),
      .ADDR_W (4),
      .BACKEND(0),
      .RECHECK(1),
      .MEM_ID (`CRS_MEM_FE_MS)
  ) u_ms_state (
      .clk(clk),
      .rst_n(rst_n),
      .init_start(1'b0),
      .init_busy(ms_init_busy),
      .rd_valid(keep),
      .rd_addr(in_channel),
      .wr_valid(ms_wr_valid),
      .wr_addr(ms_wr_addr),
      .wr_data(ms_wr_data),
      .rsp_valid(ms_rsp_valid),
      .rsp_data(ms_rsp_data),
      .rsp_ce(ms_rsp_ce),
      .rsp_ue(ms_rsp_ue),
      .scrub_en(scrub_en),
      .scrub_tick(scrub_tick),
      .scrub_wrap(ms_scrub_wrap),
      .err_valid(ms_err_valid),
      .err_ue(ms_err_ue),
      .err_addr(ms_err_addr),
      .err_drop(ms_drop_valid),
      .err_drop_ue(ms_drop_ue),
      .tmr_fix(state_mem_fix[1])
  );

  assign fe_ready = ~filter_init_busy & ~ms_init_busy;

  // stage flags, valid, watchdog, frame start and frame error
  localparam FLAGS_W = 4;

  wire [FLAGS_W-1:0] r1_flags;
  wire [FLAGS_W-1:0] r2_flags;
  wire               r1_fix;
  wire               r2_fix;

  crs_tmr_word #(
      .WIDTH(FLAGS_W),
      .RESET({FLAGS_W{1'b0}})
  ) u_r1_flags (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data({keep, in_wd, frame_start, frame_error}),
      .value(r1_flags),
      .fix(r1_fix)
  );

  crs_tmr_word #(
      .WIDTH(FLAGS_W),
      .RESET({FLAGS_W{1'b0}})
  ) u_r2_flags (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data(r1_flags),
      .value(r2_flags),
      .fix(r2_fix)
  );

  wire r2_valid = r2_flags[3];

  wire restart = r2_valid && (filter_rsp_ue || ms_rsp_ue);

  // stage 3 and 4 flags, with the restart
  localparam RESTART_FLAGS_W = FLAGS_W + 1;

  wire [RESTART_FLAGS_W-1:0] r3_flags;
  wire [RESTART_FLAGS_W-1:0] r4_flags;
  wire                       r3_fix;
  wire                       r4_fix;

  crs_tmr_word #(
      .WIDTH(RESTART_FLAGS_W),
      .RESET({RESTART_FLAGS_W{1'b0}})
  ) u_r3_flags (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data({r2_flags, restart}),
      .value(r3_flags),
      .fix(r3_fix)
  );

  crs_tmr_word #(
      .WIDTH(RESTART_FLAGS_W),
      .RESET({RESTART_FLAGS_W{1'b0}})
  ) u_r4_flags (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data(r3_flags),
      .value(r4_flags),
      .fix(r4_fix)
  );

  wire r3_valid = r3_flags[4];
  wire r3_restart = r3_flags[0];
  wire r4_valid = r4_flags[4];
  wire r4_wd = r4_flags[3];
  wire r4_start = r4_flags[2];
  wire r4_error = r4_flags[1];
  wire r4_restart = r4_flags[0];

  // output flags, valid, watchdog, frame start, frame error and UE
  wire [RESTART_FLAGS_W-1:0] out_flags;
  wire out_fix;

  crs_tmr_word #(
      .WIDTH(RESTART_FLAGS_W),
      .RESET({RESTART_FLAGS_W{1'b0}})
  ) u_out_flags (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data({
        r4_valid, r4_wd, r4_valid & r4_start, (r4_valid | r4_wd) & r4_error, r4_valid & r4_restart
      }),
      .value(out_flags),
      .fix(out_fix)
  );

  wire out_valid = out_flags[4];

  // Frame sequence number, counted where the frame start leaves the front end. The first start
  // after reset gives 0. It is counted in 16-bit halves, the upper one carried by a registered
  // all-ones flag of the lower one, which changes only together with it.
  localparam HALF_W = SEQ_W / 2;

  wire [  HALF_W:0] seq_low_word;
  wire [  HALF_W:0] seq_high_word;
  wire              seq_low_fix;
  wire              seq_high_fix;
  wire              seq_low_ones = seq_low_word[HALF_W];
  wire              seq_open = seq_high_word[HALF_W];
  wire [ SEQ_W-1:0] seq = {seq_high_word[HALF_W-1:0], seq_low_word[HALF_W-1:0]};
  wire [HALF_W-1:0] seq_low_next = seq_open ? seq[HALF_W-1:0] + 1'b1 : {HALF_W{1'b0}};
  wire [HALF_W-1:0] seq_high_next = seq_open ? seq[SEQ_W-1:HALF_W] + seq_low_ones : {HALF_W{1'b0}};
  wire              seq_take = r4_valid & r4_start;
  wire              seq_fix = seq_low_fix | seq_high_fix;

  crs_tmr_word #(
      .WIDTH(HALF_W + 1),
      .RESET({(HALF_W + 1) {1'b0}})
  ) u_seq_low (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(seq_take),
      .wr_data({&seq_low_next, seq_low_next}),
      .value(seq_low_word),
      .fix(seq_low_fix)
  );

  crs_tmr_word #(
      .WIDTH(HALF_W + 1),
      .RESET({(HALF_W + 1) {1'b0}})
  ) u_seq_high (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(seq_take),
      .wr_data({1'b1, seq_high_next}),
      .value(seq_high_word),
      .fix(seq_high_fix)
  );

  // State pairs. A filter state written by an undecided word holds both versions, and the marks
  // say which one is the state once the word is decided. The age of the word's frame is kept
  // per channel, so that the pair is decided with the word. Each lane registers the marks of its
  // stage 1 channel from their next value, so they are the ones of the cycle the response is used
  // in.
  localparam PAIR_FLAGS_W = CHANNELS * (2 + AGE_W);

  wire [PAIR_FLAGS_W-1:0] pair_word;
  wire [PAIR_FLAGS_W-1:0] pair_next;
  wire [    CHANNELS-1:0] pair_pending_next;
  wire [    CHANNELS-1:0] pair_use_alt_next;
  wire                    pair_fix;

  // the word at stage 3 writes the state
  localparam WRITE_STAGE = 2;

  wire write_undecided = flight_undecided[WRITE_STAGE] && !flight_new[WRITE_STAGE] &&
      !flight_main[WRITE_STAGE];
  wire [AGE_W-1:0] write_age = age_step(flight_age[WRITE_STAGE]);

  genvar channel;
  generate
    for (channel = 0; channel < CHANNELS; channel = channel + 1) begin : g_pair
      wire pending;
      wire use_alt;
      wire [AGE_W-1:0] age;

      assign {pending, use_alt, age} = pair_word[channel*(2+AGE_W)+:2+AGE_W];

      wire pair_new = cfg_apply && pending && counted(age, settings_lag, lag_none);
      wire pair_main = pending && !pair_new && (cfg_apply || stale_seen || age >= LAST_AGE);
      wire written = filter_wr_valid && filter_wr_addr == channel;

      assign pair_pending_next[channel] = written ? write_undecided :
          (pending && !pair_new && !pair_main);
      assign pair_use_alt_next[channel] = written ? flight_new[WRITE_STAGE] :
          (use_alt || pair_new);
      assign pair_next[channel*(2+AGE_W)+:2+AGE_W] = {
        pair_pending_next[channel], pair_use_alt_next[channel], written ? write_age : age_step(age)
      };
    end
  endgenerate

  crs_tmr_word #(
      .WIDTH(PAIR_FLAGS_W),
      .RESET({PAIR_FLAGS_W{1'b0}})
  ) u_pair (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data(pair_next),
      .value(pair_word),
      .fix(pair_fix)
  );

  // The conditioning and the mean square run in three lanes of registers that are never
  // written back, each holding its own copy of the filter and mean-square results. The lanes
  // meet at a bitwise vote where they write the channel's state and leave the front end, so a
  // flip in one lane is outvoted there and reaches no later word.
  localparam LANES = 3;

  wire [          3:0] lane_filter_addr[0:LANES-1];
  wire [ FILTER_W-1:0] lane_filter_data[0:LANES-1];
  wire [          3:0] lane_ms_addr    [0:LANES-1];
  wire [MS_WORD_W-1:0] lane_ms_data    [0:LANES-1];
  wire [MS_WORD_W-1:0] lane_ms_data_alt[0:LANES-1];
  wire [          3:0] lane_channel    [0:LANES-1];
  wire [ SAMPLE_W-1:0] lane_sample     [0:LANES-1];
  wire [ SAMPLE_W-1:0] lane_sample_alt [0:LANES-1];
  wire                 lane_clip       [0:LANES-1];
  wire [     MS_W-1:0] lane_ms         [0:LANES-1];

  // mean-square valid of the four stages
  localparam MS_STAGES = 4;

  wire [MS_STAGES-1:0] ms_valid;
  wire                 ms_valid_fix;

  crs_tmr_word #(
      .WIDTH(MS_STAGES),
      .RESET({MS_STAGES{1'b0}})
  ) u_ms_valid (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data({ms_valid[MS_STAGES-2:0], out_valid}),
      .value(ms_valid),
      .fix(ms_valid_fix)
  );

  assign ms_wr_valid = ms_valid[MS_STAGES-1];

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      crs_front_end_lane u_lane (
          .clk(clk),
          .in_channel(in_channel),
          .in_data(in_data),
          .word_settings(word_settings),
          .word_settings_alt(word_settings_alt),
          .rst_n(rst_n),
          .take_main_next(take_main_next[STAGES-2:0]),
          .take_alt_next(take_alt_next),
          .r2_valid(r2_valid),
          .r3_valid(r3_valid),
          .r3_restart(r3_restart),
          .r4_restart(r4_restart),
          .restart(restart),
          .filter_rsp_data(filter_rsp_data),
          .pair_pending_next(pair_pending_next),
          .pair_use_alt_next(pair_use_alt_next),
          .ms_rsp_data(ms_rsp_data),
          .ms_wr_valid(ms_wr_valid),
          .ms_wr_addr(ms_wr_addr),
          .ms_wr_data(ms_wr_data[MS_W-1:0]),
          .freeze_mask(freeze_mask),
          .lane_filter_addr(lane_filter_addr[lane]),
          .lane_filter_data(lane_filter_data[lane]),
          .lane_ms_addr(lane_ms_addr[lane]),
          .lane_ms_data(lane_ms_data[lane]),
          .lane_ms_data_alt(lane_ms_data_alt[lane]),
          .out_channel(lane_channel[lane]),
          .out_sample(lane_sample[lane]),
          .out_sample_alt(lane_sample_alt[lane]),
          .out_clip(lane_clip[lane]),
          .out_ms(lane_ms[lane])
      );
    end
  endgenerate

  // votes
  wire [3:0] out_channel = (lane_channel[0] & lane_channel[1]) |
      (lane_channel[0] & lane_channel[2]) | (lane_channel[1] & lane_channel[2]);
  wire [SAMPLE_W-1:0] out_sample = (lane_sample[0] & lane_sample[1]) |
      (lane_sample[0] & lane_sample[2]) | (lane_sample[1] & lane_sample[2]);
  wire [SAMPLE_W-1:0] out_sample_alt = (lane_sample_alt[0] & lane_sample_alt[1]) |
      (lane_sample_alt[0] & lane_sample_alt[2]) | (lane_sample_alt[1] & lane_sample_alt[2]);
  wire out_clip = (lane_clip[0] & lane_clip[1]) | (lane_clip[0] & lane_clip[2]) |
      (lane_clip[1] & lane_clip[2]);
  wire [MS_W-1:0] out_ms = (lane_ms[0] & lane_ms[1]) | (lane_ms[0] & lane_ms[2]) |
      (lane_ms[1] & lane_ms[2]);

  assign filter_wr_valid = r3_valid;
  assign filter_wr_addr = (lane_filter_addr[0] & lane_filter_addr[1]) |
      (lane_filter_addr[0] & lane_filter_addr[2]) | (lane_filter_addr[1] & lane_filter_addr[2]);
  assign filter_wr_data = (lane_filter_data[0] & lane_filter_data[1]) |
      (lane_filter_data[0] & lane_filter_data[2]) | (lane_filter_data[1] & lane_filter_data[2]);
  assign ms_wr_addr = (lane_ms_addr[0] & lane_ms_addr[1]) | (lane_ms_addr[0] & lane_ms_addr[2]) |
      (lane_ms_addr[1] & lane_ms_addr[2]);
  wire [MS_WORD_W-1:0] ms_main_data = (lane_ms_data[0] & lane_ms_data[1]) |
      (lane_ms_data[0] & lane_ms_data[2]) | (lane_ms_data[1] & lane_ms_data[2]);
  wire [MS_WORD_W-1:0] ms_alt_data = (lane_ms_data_alt[0] & lane_ms_data_alt[1]) |
      (lane_ms_data_alt[0] & lane_ms_data_alt[2]) | (lane_ms_data_alt[1] & lane_ms_data_alt[2]);

  // the apply in the write's own cycle picks after the vote, so that it stays off the lanes
  assign ms_wr_data = take_alt_now ? ms_alt_data : ms_main_data;

  // The end mask only goes out with its word, so it is a plain pipeline register.
  reg [CHANNELS-1:0] r1_end_mask_reg;
  reg [CHANNELS-1:0] r2_end_mask_reg;
  reg [CHANNELS-1:0] r3_end_mask_reg;
  reg [CHANNELS-1:0] r4_end_mask_reg;
  reg [CHANNELS-1:0] out_end_mask_reg;

  always @(posedge clk) begin
    r1_end_mask_reg  <= end_mask;
    r2_end_mask_reg  <= r1_end_mask_reg;
    r3_end_mask_reg  <= r2_end_mask_reg;
    r4_end_mask_reg  <= r3_end_mask_reg;
    out_end_mask_reg <= r4_end_mask_reg;
  end

  assign fe_valid        = out_valid;
  assign fe_channel      = out_channel;
  assign fe_sample       = out_sample;
  assign fe_sample_alt   = out_sample_alt;
  // the last stage keeps only its alternative decision, because the capture's last stage holds one
  // version
  assign fe_take_main    = take_main;
  assign fe_take_alt     = take_alt;
  assign fe_take_alt_now = take_alt_now;
  assign fe_clip         = out_clip;
  assign fe_ms           = out_ms;
  assign fe_frame_start  = out_flags[2];
  assign fe_end_mask     = out_end_mask_reg;
  assign fe_seq          = seq;
  assign fe_ue_valid     = out_flags[0];
  assign fe_ue_channel   = out_channel;
  assign wd_fire         = out_flags[3];
  assign cnt_watchdog    = out_flags[3];
  assign cnt_frame_error = out_flags[1];

  // error reports
  wire errq_fix;

  crs_front_end_errq u_errq (
      .clk(clk),
      .rst_n(rst_n),
      .filter_err_valid(filter_err_valid),
      .filter_err_ue(filter_err_ue),
      .filter_err_addr(filter_err_addr),
      .filter_drop_valid(filter_drop_valid),
      .filter_drop_ue(filter_drop_ue),
      .ms_err_valid(ms_err_valid),
      .ms_err_ue(ms_err_ue),
      .ms_err_addr(ms_err_addr),
      .ms_drop_valid(ms_drop_valid),
      .ms_drop_ue(ms_drop_ue),
      .err_valid(err_valid),
      .err_ue(err_ue),
      .err_mem(err_mem),
      .err_addr(err_addr),
      .err_ce_count(err_ce_count),
      .err_ue_count(err_ue_count),
      .err_lost(err_lost),
      .tmr_fix(errq_fix)
  );

  assign tmr_fix = watch_fix | line_fix | frame_fix | frame_settings_fix | frame_gain_fix | pick_fix |
      frame_pick_fix | flight_fix | take_fix | pair_fix | r1_fix |
      r2_fix | r3_fix | r4_fix | out_fix | ms_valid_fix | seq_fix | errq_fix | (|state_mem_fix);

endmodule
