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
    input  [                23:0] cfg_watchdog,
    input  [   `CRS_CHANNELS-1:0] freeze_mask,
    input                         settings_hold,
    input                         scrub_en,
    input                         scrub_tick,
    output                        fe_valid,
    output [                 3:0] fe_channel,
    output [   `CRS_SAMPLE_W-1:0] fe_sample,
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
  localparam Y_W = ACC_W - 8;
  localparam GAIN_W = 12;
  localparam PRODUCT_W = Y_W + GAIN_W + 1;
  localparam FILTER_W = SAMPLE_W + ACC_W;
  localparam MS_WORD_W = MS_W + 1;
  localparam WORD_W = 4 + SAMPLE_W;
  localparam COUNT_W = 5;
  // words wait in the input line until the state arrays have swept, one cycle per entry
  localparam DELAY = CHANNELS;
  localparam [31:0] FILTER_RESET = `CRS_FILTER_RESET;
  localparam [MS_W-1:0] MS_MIN_RESET = `CRS_MS_MIN_RESET;
  localparam [31:0] GAIN_RESET = `CRS_GAIN_RESET;

  localparam signed [SAMPLE_W-1:0] RAIL_LOW = {1'b1, {(SAMPLE_W - 1) {1'b0}}};
  localparam signed [SAMPLE_W-1:0] RAIL_HIGH = {1'b0, {(SAMPLE_W - 1) {1'b1}}};
  localparam signed [ACC_W+1:0] ACC_MAX = {3'b000, {(ACC_W - 1) {1'b1}}};
  localparam signed [ACC_W+1:0] ACC_MIN = {3'b111, {(ACC_W - 1) {1'b0}}};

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

  wire [      LINE_W-1:0] line_word;
  wire                    line_fix;
  wire [       DELAY-1:0] line_valid;
  wire [       DELAY-2:0] line_wd;
  reg  [       DELAY-1:0] line_tag_parity_reg;
  reg  [DELAY*WORD_W-1:0] line_word_reg;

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

  always @(posedge clk) begin
    line_word_reg       <= {line_word_reg[(DELAY-1)*WORD_W-1:0], s_adc_channel, s_adc_data};
    line_tag_parity_reg <= {line_tag_parity_reg[DELAY-2:0], ^s_adc_channel};
  end

  wire [3:0] in_channel = line_word_reg[DELAY*WORD_W-1-:4];
  wire [SAMPLE_W-1:0] in_data = line_word_reg[(DELAY-1)*WORD_W+:SAMPLE_W];
  // a word whose tag fails its parity is dropped, as a word lost at the port would be
  wire in_valid = line_valid[DELAY-1] && (^in_channel == line_tag_parity_reg[DELAY-1]);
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
  reg [3:0] frame_hp_shift_reg;
  reg [3:0] frame_ms_shift_reg;
  reg [MS_W-1:0] frame_ms_min_reg;
  reg [CHANNELS*GAIN_W-1:0] frame_gain_reg;

  wire frame_take = frame_start && !settings_hold;

  // reset, because a first frame held after an apply keeps them
  always @(posedge clk) begin
    if (!rst_n) begin
      frame_hp_shift_reg <= FILTER_RESET[3:0];
      frame_ms_shift_reg <= FILTER_RESET[11:8];
      frame_ms_min_reg   <= MS_MIN_RESET;
      frame_gain_reg     <= {(CHANNELS / 2) {GAIN_RESET[27:16], GAIN_RESET[11:0]}};
    end else if (frame_take) begin
      frame_hp_shift_reg <= cfg_hp_shift;
      frame_ms_shift_reg <= cfg_ms_shift;
      frame_ms_min_reg   <= cfg_ms_min;
      frame_gain_reg     <= cfg_gain;
    end
  end

  wire [3:0] word_hp_shift = frame_take ? cfg_hp_shift : frame_hp_shift_reg;
  wire [3:0] word_ms_shift = frame_take ? cfg_ms_shift : frame_ms_shift_reg;
  wire [MS_W-1:0] word_ms_min = frame_take ? cfg_ms_min : frame_ms_min_reg;
  wire [GAIN_W-1:0] word_gain = frame_take ? cfg_gain[in_channel*GAIN_W+:GAIN_W] :
                                             frame_gain_reg[in_channel*GAIN_W+:GAIN_W];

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

  // stage 1 and 2, waiting for the state
  reg  [         3:0] r1_channel_reg;
  reg  [SAMPLE_W-1:0] r1_data_reg;
  reg  [CHANNELS-1:0] r1_end_mask_reg;
  reg                 r1_filter_hit_reg;
  reg  [FILTER_W-1:0] r1_filter_reg;
  reg                 r1_ms_hit_reg;
  reg  [    MS_W-1:0] r1_ms_reg;
  reg  [         3:0] r1_hp_shift_reg;
  reg  [         3:0] r1_ms_shift_reg;
  reg  [    MS_W-1:0] r1_ms_min_reg;
  reg  [  GAIN_W-1:0] r1_gain_reg;

  reg  [         3:0] r2_channel_reg;
  reg  [SAMPLE_W-1:0] r2_data_reg;
  reg  [CHANNELS-1:0] r2_end_mask_reg;
  reg                 r2_filter_hit_reg;
  reg  [FILTER_W-1:0] r2_filter_reg;
  reg                 r2_ms_hit_reg;
  reg  [    MS_W-1:0] r2_ms_reg;
  reg  [         3:0] r2_hp_shift_reg;
  reg  [         3:0] r2_ms_shift_reg;
  reg  [    MS_W-1:0] r2_ms_min_reg;
  reg  [  GAIN_W-1:0] r2_gain_reg;

  // a write that lands after the read was taken is picked up on the way
  wire                s1_filter_snoop = filter_wr_valid && filter_wr_addr == in_channel;
  wire                s1_ms_snoop = ms_wr_valid && ms_wr_addr == in_channel;
  wire                r1_filter_snoop = filter_wr_valid && filter_wr_addr == r1_channel_reg;
  wire                r1_ms_snoop = ms_wr_valid && ms_wr_addr == r1_channel_reg;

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

  always @(posedge clk) begin
    r1_channel_reg    <= in_channel;
    r1_data_reg       <= in_data;
    r1_end_mask_reg   <= end_mask;
    r1_filter_hit_reg <= s1_filter_snoop;
    r1_filter_reg     <= filter_wr_data;
    r1_ms_hit_reg     <= s1_ms_snoop;
    r1_ms_reg         <= ms_wr_data[MS_W-1:0];
    r1_hp_shift_reg   <= word_hp_shift;
    r1_ms_shift_reg   <= word_ms_shift;
    r1_ms_min_reg     <= word_ms_min;
    r1_gain_reg       <= word_gain;

    r2_channel_reg    <= r1_channel_reg;
    r2_data_reg       <= r1_data_reg;
    r2_end_mask_reg   <= r1_end_mask_reg;
    r2_filter_hit_reg <= r1_filter_hit_reg | r1_filter_snoop;
    r2_filter_reg     <= r1_filter_snoop ? filter_wr_data : r1_filter_reg;
    r2_ms_hit_reg     <= r1_ms_hit_reg | r1_ms_snoop;
    r2_ms_reg         <= r1_ms_snoop ? ms_wr_data[MS_W-1:0] : r1_ms_reg;
    r2_hp_shift_reg   <= r1_hp_shift_reg;
    r2_ms_shift_reg   <= r1_ms_shift_reg;
    r2_ms_min_reg     <= r1_ms_min_reg;
    r2_gain_reg       <= r1_gain_reg;
  end

  // stage 3, high-pass
  // a stage 3 write of the same channel is found a cycle early, off the filter path
  reg r2_filter_snoop_reg;

  always @(posedge clk) begin
    if (!rst_n) r2_filter_snoop_reg <= 1'b0;
    else r2_filter_snoop_reg <= r2_valid && r2_channel_reg == r1_channel_reg;
  end

  wire r2_filter_snoop = r2_filter_snoop_reg;
  wire r2_ms_snoop = ms_wr_valid && ms_wr_addr == r2_channel_reg;
  wire restart = r2_valid && (filter_rsp_ue || ms_rsp_ue);
  wire [ FILTER_W-1:0] filter_state = r2_filter_snoop ? filter_wr_data :
                                      r2_filter_hit_reg ? r2_filter_reg : filter_rsp_data;
  wire [    MS_W-1:0] ms_state = r2_ms_snoop ? ms_wr_data[MS_W-1:0] :
                                 r2_ms_hit_reg ? r2_ms_reg :
                                 ms_rsp_data[MS_W] ? ms_rsp_data[MS_W-1:0] : r2_ms_min_reg;

  wire signed [SAMPLE_W-1:0] x_now = r2_data_reg;
  // A restart gives a zero step from a zero accumulator, so its zero result is picked after the
  // sum and the state check is off the adder.
  wire signed [SAMPLE_W-1:0] x_prev = filter_state[SAMPLE_W-1:0];
  wire signed [ACC_W-1:0] acc = filter_state[FILTER_W-1:SAMPLE_W];
  wire signed [SAMPLE_W:0] x_step = {x_now[SAMPLE_W-1], x_now} - {x_prev[SAMPLE_W-1], x_prev};
  wire signed [ACC_W-1:0] acc_leak = acc >>> r2_hp_shift_reg;
  wire signed [  ACC_W+1:0] acc_sum = {{2{acc[ACC_W-1]}}, acc} - {{2{acc_leak[ACC_W-1]}}, acc_leak} +
                                       {{(ACC_W - SAMPLE_W - 7) {x_step[SAMPLE_W]}}, x_step, 8'd0};

  // saturation, the sum is out of range when its three top bits differ
  wire acc_high = !acc_sum[ACC_W+1] && (acc_sum[ACC_W:ACC_W-1] != 2'b00);
  wire acc_low = acc_sum[ACC_W+1] && (acc_sum[ACC_W:ACC_W-1] != 2'b11);
  wire signed [   ACC_W-1:0] acc_next = restart ? {ACC_W{1'b0}} :
                                         acc_high ? ACC_MAX[ACC_W-1:0] :
                                         acc_low ? ACC_MIN[ACC_W-1:0] :
                                         acc_sum[ACC_W-1:0];

  reg [3:0] r3_channel_reg;
  reg [SAMPLE_W-1:0] r3_data_reg;
  reg [ACC_W-1:0] r3_acc_reg;
  reg [CHANNELS-1:0] r3_end_mask_reg;
  reg [MS_W-1:0] r3_ms_reg;
  reg [3:0] r3_ms_shift_reg;
  reg [MS_W-1:0] r3_ms_min_reg;
  reg [GAIN_W-1:0] r3_gain_reg;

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

  always @(posedge clk) begin
    r3_channel_reg  <= r2_channel_reg;
    r3_data_reg     <= r2_data_reg;
    r3_acc_reg      <= acc_next;
    r3_end_mask_reg <= r2_end_mask_reg;
    r3_ms_reg       <= restart ? r2_ms_min_reg : ms_state;
    r3_ms_shift_reg <= r2_ms_shift_reg;
    r3_ms_min_reg   <= r2_ms_min_reg;
    r3_gain_reg     <= r2_gain_reg;
  end

  assign filter_wr_valid = r3_valid;
  assign filter_wr_addr  = r3_channel_reg;
  assign filter_wr_data  = {r3_acc_reg, r3_data_reg};

  // stage 4, gain
  wire signed [Y_W-1:0] y = r3_acc_reg[ACC_W-1:8];
  wire signed [PRODUCT_W-1:0] product = y * $signed({1'b0, r3_gain_reg});
  wire r3_ms_snoop = ms_wr_valid && ms_wr_addr == r3_channel_reg && !r3_restart;

  reg [3:0] r4_channel_reg;
  reg [SAMPLE_W-1:0] r4_data_reg;
  reg [PRODUCT_W-1:0] r4_product_reg;
  reg [CHANNELS-1:0] r4_end_mask_reg;
  reg [MS_W-1:0] r4_ms_reg;
  reg [3:0] r4_ms_shift_reg;
  reg [MS_W-1:0] r4_ms_min_reg;

  always @(posedge clk) begin
    r4_channel_reg  <= r3_channel_reg;
    r4_data_reg     <= r3_data_reg;
    r4_product_reg  <= product;
    r4_end_mask_reg <= r3_end_mask_reg;
    r4_ms_reg       <= r3_ms_snoop ? ms_wr_data[MS_W-1:0] : r3_ms_reg;
    r4_ms_shift_reg <= r3_ms_shift_reg;
    r4_ms_min_reg   <= r3_ms_min_reg;
  end

  // stage 5, rounding, saturation and rails
  // verilator lint_off UNUSEDSIGNAL
  // the ten bits below the rounding point are dropped
  wire signed [PRODUCT_W:0] rounded = {r4_product_reg[PRODUCT_W-1], r4_product_reg} + 512;
  // verilator lint_on UNUSEDSIGNAL
  wire signed [PRODUCT_W-10:0] scaled = rounded[PRODUCT_W:10];
  wire signed [SAMPLE_W-1:0] gained = (scaled > $signed(
      {{(PRODUCT_W - 9 - SAMPLE_W) {1'b0}}, RAIL_HIGH}
  )) ? RAIL_HIGH : (scaled < $signed(
      {{(PRODUCT_W - 9 - SAMPLE_W) {1'b1}}, RAIL_LOW}
  )) ? RAIL_LOW : scaled[SAMPLE_W-1:0];
  wire at_rail = (r4_data_reg == RAIL_LOW) || (r4_data_reg == RAIL_HIGH);
  wire r4_ms_snoop = ms_wr_valid && ms_wr_addr == r4_channel_reg && !r4_restart;

  reg [3:0] out_channel_reg;
  reg [SAMPLE_W-1:0] out_sample_reg;
  reg out_clip_reg;
  reg [MS_W-1:0] out_ms_reg;
  reg [CHANNELS-1:0] out_end_mask_reg;
  reg [3:0] out_ms_shift_reg;
  reg [MS_W-1:0] out_ms_min_reg;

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

  always @(posedge clk) begin
    out_channel_reg  <= r4_channel_reg;
    out_sample_reg   <= at_rail ? r4_data_reg : gained;
    out_clip_reg     <= at_rail;
    out_ms_reg       <= r4_ms_snoop ? ms_wr_data[MS_W-1:0] : r4_ms_reg;
    out_end_mask_reg <= r4_end_mask_reg;
    out_ms_shift_reg <= r4_ms_shift_reg;
    out_ms_min_reg   <= r4_ms_min_reg;
  end

  assign fe_valid        = out_valid;
  assign fe_channel      = out_channel_reg;
  assign fe_sample       = out_sample_reg;
  assign fe_clip         = out_clip_reg;
  assign fe_ms           = out_ms_reg;
  assign fe_frame_start  = out_flags[2];
  assign fe_end_mask     = out_end_mask_reg;
  assign fe_seq          = seq;
  assign fe_ue_valid     = out_flags[0];
  assign fe_ue_channel   = out_channel_reg;
  assign wd_fire         = out_flags[3];
  assign cnt_watchdog    = out_flags[3];
  assign cnt_frame_error = out_flags[1];

  // mean square, after the trigger has seen every earlier word
  crs_front_end_mean_square u_mean_square (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(out_valid),
      .s_channel(out_channel_reg),
      .s_sample(out_sample_reg),
      .s_ms(out_ms_reg),
      .s_ms_shift(out_ms_shift_reg),
      .s_ms_min(out_ms_min_reg),
      .freeze_mask(freeze_mask),
      .wr_valid(ms_wr_valid),
      .wr_addr(ms_wr_addr),
      .wr_data(ms_wr_data)
  );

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

  assign tmr_fix = watch_fix | line_fix | frame_fix | r1_fix | r2_fix | r3_fix | r4_fix | out_fix |
      seq_fix | errq_fix | (|state_mem_fix);

endmodule
