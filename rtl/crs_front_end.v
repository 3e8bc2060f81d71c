`include "crs_defs.vh"

module crs_front_end (
    input                             clk,
    input                             rst_n,
    input                             s_adc_valid,
    input      [                 3:0] s_adc_channel,
    input      [   `CRS_SAMPLE_W-1:0] s_adc_data,
    input      [                 3:0] cfg_hp_shift,
    input      [                 3:0] cfg_ms_shift,
    input      [       `CRS_MS_W-1:0] cfg_ms_min,
    input      [`CRS_CHANNELS*12-1:0] cfg_gain,
    input      [                23:0] cfg_watchdog,
    input      [   `CRS_CHANNELS-1:0] freeze_mask,
    input                             settings_hold,
    input                             scrub_en,
    input                             scrub_tick,
    output                            fe_valid,
    output     [                 3:0] fe_channel,
    output     [   `CRS_SAMPLE_W-1:0] fe_sample,
    output                            fe_clip,
    output     [       `CRS_MS_W-1:0] fe_ms,
    output                            fe_frame_start,
    output     [   `CRS_CHANNELS-1:0] fe_end_mask,
    output     [      `CRS_SEQ_W-1:0] fe_seq,
    output                            fe_ue_valid,
    output     [                 3:0] fe_ue_channel,
    output                            wd_fire,
    output                            fe_ready,
    output                            cnt_frame_error,
    output                            cnt_watchdog,
    output reg                        err_valid,
    output reg                        err_ue,
    output reg [                 5:0] err_mem,
    output reg [                15:0] err_addr,
    output     [                 2:0] err_ce_count,
    output     [                 2:0] err_ue_count,
    output reg                        err_lost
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
  reg        adc_valid_reg;
  reg [23:0] wd_limit_reg;
  // the gap is counted with the current cycle in it, so that the compare needs no increment
  reg [24:0] gap_ahead_reg;
  reg        wd_armed_reg;
  reg        wd_hit;

  always @(posedge clk) begin
    if (!rst_n) adc_valid_reg <= 1'b1;
    else adc_valid_reg <= s_adc_valid;
  end

  always @(posedge clk) begin
    wd_limit_reg <= cfg_watchdog;
  end

  always @(*) begin
    wd_hit = 1'b0;
    if (!adc_valid_reg && wd_armed_reg && wd_limit_reg != 24'd0)
      wd_hit = gap_ahead_reg >= {1'b0, wd_limit_reg};
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      gap_ahead_reg <= 25'd1;
      wd_armed_reg  <= 1'b1;
    end else if (adc_valid_reg) begin
      gap_ahead_reg <= 25'd1;
      wd_armed_reg  <= 1'b1;
    end else if (wd_hit) begin
      wd_armed_reg <= 1'b0;
    end else if (wd_armed_reg && gap_ahead_reg != 25'h1000000) begin
      gap_ahead_reg <= gap_ahead_reg + 25'd1;
    end
  end

  // input line
  reg [DELAY-1:0] line_valid_reg;
  reg [DELAY-2:0] line_wd_reg;
  reg [DELAY*WORD_W-1:0] line_word_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      line_valid_reg <= {DELAY{1'b0}};
      line_wd_reg    <= {(DELAY - 1) {1'b0}};
    end else begin
      line_valid_reg <= {line_valid_reg[DELAY-2:0], s_adc_valid};
      line_wd_reg    <= {line_wd_reg[DELAY-3:0], wd_hit};
    end
  end

  always @(posedge clk) begin
    line_word_reg <= {line_word_reg[(DELAY-1)*WORD_W-1:0], s_adc_channel, s_adc_data};
  end

  wire in_valid = line_valid_reg[DELAY-1];
  wire in_wd = line_wd_reg[DELAY-2];
  wire [3:0] in_channel = line_word_reg[DELAY*WORD_W-1-:4];
  wire [SAMPLE_W-1:0] in_data = line_word_reg[(DELAY-1)*WORD_W+:SAMPLE_W];

  // frame tracking
  reg frame_open_reg;
  reg frame_closed_reg;
  reg [3:0] last_tag_reg;
  reg [CHANNELS-1:0] present_reg;
  reg [SEQ_W-1:0] seq_reg;
  reg [COUNT_W-1:0] frame_words_reg;

  // discarded words count too, so the word after the sixteenth opens a frame whatever its tag
  wire frame_full = (frame_words_reg == CHANNELS[COUNT_W-1:0]);
  wire new_frame = (in_channel == 4'd0) || (last_tag_reg == 4'd15) || frame_full;
  wire keep = in_valid && (new_frame || in_channel > last_tag_reg);
  wire frame_start = keep && new_frame;
  wire [CHANNELS-1:0] channel_bit = {{(CHANNELS - 1) {1'b0}}, 1'b1} << in_channel;
  wire frame_live = frame_open_reg && !frame_closed_reg;
  wire [CHANNELS-1:0] end_mask = frame_live ? present_reg : {CHANNELS{1'b1}};
  wire frame_error = (frame_start || in_wd) && frame_live && (present_reg != {CHANNELS{1'b1}});
  wire [   SEQ_W-1:0] word_seq = !frame_start ? seq_reg : frame_open_reg ? seq_reg + 1'b1 : {SEQ_W{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      frame_words_reg <= {COUNT_W{1'b0}};
    end else if (in_valid) begin
      frame_words_reg <= new_frame ? {{(COUNT_W - 1) {1'b0}}, 1'b1} : frame_words_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      frame_open_reg   <= 1'b0;
      frame_closed_reg <= 1'b0;
      last_tag_reg     <= 4'd15;
      present_reg      <= {CHANNELS{1'b0}};
      seq_reg          <= {SEQ_W{1'b0}};
    end else if (keep) begin
      frame_open_reg   <= 1'b1;
      frame_closed_reg <= 1'b0;
      last_tag_reg     <= in_channel;
      present_reg      <= new_frame ? channel_bit : (present_reg | channel_bit);
      seq_reg          <= word_seq;
    end else if (in_wd) begin
      // the watchdog closes the frame, so the next word opens a new one whatever its tag
      frame_closed_reg <= 1'b1;
      last_tag_reg     <= 4'd15;
    end
  end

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
      .err_drop_ue(filter_drop_ue)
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
      .err_drop_ue(ms_drop_ue)
  );

  assign fe_ready = ~filter_init_busy & ~ms_init_busy;

  // stage 1 and 2, waiting for the state
  reg                 r1_valid_reg;
  reg                 r1_wd_reg;
  reg  [         3:0] r1_channel_reg;
  reg  [SAMPLE_W-1:0] r1_data_reg;
  reg                 r1_start_reg;
  reg                 r1_error_reg;
  reg  [CHANNELS-1:0] r1_end_mask_reg;
  reg  [   SEQ_W-1:0] r1_seq_reg;
  reg                 r1_filter_hit_reg;
  reg  [FILTER_W-1:0] r1_filter_reg;
  reg                 r1_ms_hit_reg;
  reg  [    MS_W-1:0] r1_ms_reg;
  reg  [         3:0] r1_hp_shift_reg;
  reg  [         3:0] r1_ms_shift_reg;
  reg  [    MS_W-1:0] r1_ms_min_reg;
  reg  [  GAIN_W-1:0] r1_gain_reg;

  reg                 r2_valid_reg;
  reg                 r2_wd_reg;
  reg  [         3:0] r2_channel_reg;
  reg  [SAMPLE_W-1:0] r2_data_reg;
  reg                 r2_start_reg;
  reg                 r2_error_reg;
  reg  [CHANNELS-1:0] r2_end_mask_reg;
  reg  [   SEQ_W-1:0] r2_seq_reg;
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

  always @(posedge clk) begin
    if (!rst_n) begin
      r1_valid_reg <= 1'b0;
      r1_wd_reg    <= 1'b0;
      r2_valid_reg <= 1'b0;
      r2_wd_reg    <= 1'b0;
    end else begin
      r1_valid_reg <= keep;
      r1_wd_reg    <= in_wd;
      r2_valid_reg <= r1_valid_reg;
      r2_wd_reg    <= r1_wd_reg;
    end
  end

  always @(posedge clk) begin
    r1_channel_reg    <= in_channel;
    r1_data_reg       <= in_data;
    r1_start_reg      <= frame_start;
    r1_error_reg      <= frame_error;
    r1_end_mask_reg   <= end_mask;
    r1_seq_reg        <= word_seq;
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
    r2_start_reg      <= r1_start_reg;
    r2_error_reg      <= r1_error_reg;
    r2_end_mask_reg   <= r1_end_mask_reg;
    r2_seq_reg        <= r1_seq_reg;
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
    else r2_filter_snoop_reg <= r2_valid_reg && r2_channel_reg == r1_channel_reg;
  end

  wire r2_filter_snoop = r2_filter_snoop_reg;
  wire r2_ms_snoop = ms_wr_valid && ms_wr_addr == r2_channel_reg;
  wire restart = r2_valid_reg && (filter_rsp_ue || ms_rsp_ue);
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

  reg r3_valid_reg;
  reg r3_wd_reg;
  reg [3:0] r3_channel_reg;
  reg [SAMPLE_W-1:0] r3_data_reg;
  reg [ACC_W-1:0] r3_acc_reg;
  reg r3_start_reg;
  reg r3_error_reg;
  reg [CHANNELS-1:0] r3_end_mask_reg;
  reg [SEQ_W-1:0] r3_seq_reg;
  reg r3_restart_reg;
  reg [MS_W-1:0] r3_ms_reg;
  reg [3:0] r3_ms_shift_reg;
  reg [MS_W-1:0] r3_ms_min_reg;
  reg [GAIN_W-1:0] r3_gain_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      r3_valid_reg <= 1'b0;
      r3_wd_reg    <= 1'b0;
    end else begin
      r3_valid_reg <= r2_valid_reg;
      r3_wd_reg    <= r2_wd_reg;
    end
  end

  always @(posedge clk) begin
    r3_channel_reg  <= r2_channel_reg;
    r3_data_reg     <= r2_data_reg;
    r3_acc_reg      <= acc_next;
    r3_start_reg    <= r2_start_reg;
    r3_error_reg    <= r2_error_reg;
    r3_end_mask_reg <= r2_end_mask_reg;
    r3_seq_reg      <= r2_seq_reg;
    r3_restart_reg  <= restart;
    r3_ms_reg       <= restart ? r2_ms_min_reg : ms_state;
    r3_ms_shift_reg <= r2_ms_shift_reg;
    r3_ms_min_reg   <= r2_ms_min_reg;
    r3_gain_reg     <= r2_gain_reg;
  end

  assign filter_wr_valid = r3_valid_reg;
  assign filter_wr_addr  = r3_channel_reg;
  assign filter_wr_data  = {r3_acc_reg, r3_data_reg};

  // stage 4, gain
  wire signed [Y_W-1:0] y = r3_acc_reg[ACC_W-1:8];
  wire signed [PRODUCT_W-1:0] product = y * $signed({1'b0, r3_gain_reg});
  wire r3_ms_snoop = ms_wr_valid && ms_wr_addr == r3_channel_reg && !r3_restart_reg;

  reg r4_valid_reg;
  reg r4_wd_reg;
  reg [3:0] r4_channel_reg;
  reg [SAMPLE_W-1:0] r4_data_reg;
  reg [PRODUCT_W-1:0] r4_product_reg;
  reg r4_start_reg;
  reg r4_error_reg;
  reg [CHANNELS-1:0] r4_end_mask_reg;
  reg [SEQ_W-1:0] r4_seq_reg;
  reg r4_restart_reg;
  reg [MS_W-1:0] r4_ms_reg;
  reg [3:0] r4_ms_shift_reg;
  reg [MS_W-1:0] r4_ms_min_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      r4_valid_reg <= 1'b0;
      r4_wd_reg    <= 1'b0;
    end else begin
      r4_valid_reg <= r3_valid_reg;
      r4_wd_reg    <= r3_wd_reg;
    end
  end

  always @(posedge clk) begin
    r4_channel_reg  <= r3_channel_reg;
    r4_data_reg     <= r3_data_reg;
    r4_product_reg  <= product;
    r4_start_reg    <= r3_start_reg;
    r4_error_reg    <= r3_error_reg;
    r4_end_mask_reg <= r3_end_mask_reg;
    r4_seq_reg      <= r3_seq_reg;
    r4_restart_reg  <= r3_restart_reg;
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
  wire r4_ms_snoop = ms_wr_valid && ms_wr_addr == r4_channel_reg && !r4_restart_reg;

  reg out_valid_reg;
  reg out_wd_reg;
  reg [3:0] out_channel_reg;
  reg [SAMPLE_W-1:0] out_sample_reg;
  reg out_clip_reg;
  reg [MS_W-1:0] out_ms_reg;
  reg out_start_reg;
  reg out_error_reg;
  reg [CHANNELS-1:0] out_end_mask_reg;
  reg [SEQ_W-1:0] out_seq_reg;
  reg out_ue_reg;
  reg [3:0] out_ms_shift_reg;
  reg [MS_W-1:0] out_ms_min_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg <= 1'b0;
      out_wd_reg    <= 1'b0;
      out_start_reg <= 1'b0;
      out_error_reg <= 1'b0;
      out_ue_reg    <= 1'b0;
    end else begin
      out_valid_reg <= r4_valid_reg;
      out_wd_reg    <= r4_wd_reg;
      out_start_reg <= r4_valid_reg & r4_start_reg;
      out_error_reg <= (r4_valid_reg | r4_wd_reg) & r4_error_reg;
      out_ue_reg    <= r4_valid_reg & r4_restart_reg;
    end
  end

  always @(posedge clk) begin
    out_channel_reg  <= r4_channel_reg;
    out_sample_reg   <= at_rail ? r4_data_reg : gained;
    out_clip_reg     <= at_rail;
    out_ms_reg       <= r4_ms_snoop ? ms_wr_data[MS_W-1:0] : r4_ms_reg;
    out_end_mask_reg <= r4_end_mask_reg;
    out_seq_reg      <= r4_seq_reg;
    out_ms_shift_reg <= r4_ms_shift_reg;
    out_ms_min_reg   <= r4_ms_min_reg;
  end

  assign fe_valid        = out_valid_reg;
  assign fe_channel      = out_channel_reg;
  assign fe_sample       = out_sample_reg;
  assign fe_clip         = out_clip_reg;
  assign fe_ms           = out_ms_reg;
  assign fe_frame_start  = out_start_reg;
  assign fe_end_mask     = out_end_mask_reg;
  assign fe_seq          = out_seq_reg;
  assign fe_ue_valid     = out_ue_reg;
  assign fe_ue_channel   = out_channel_reg;
  assign wd_fire         = out_wd_reg;
  assign cnt_watchdog    = out_wd_reg;
  assign cnt_frame_error = out_error_reg;

  // mean square, after the trigger has seen every earlier word
  crs_front_end_mean_square u_mean_square (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(out_valid_reg),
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

  // error reports, two memories into one port through a two-entry queue
  reg     [1:0] queue_valid_reg;
  reg     [5:0] queue_entry_reg [0:1];
  reg     [5:0] entry           [0:3];
  reg     [3:0] entry_valid;
  reg     [5:0] pick            [0:2];
  reg     [2:0] pick_valid;
  integer       index;
  integer       slot;

  always @(*) begin
    entry[0]    = queue_entry_reg[0];
    entry[1]    = queue_entry_reg[1];
    entry[2]    = {filter_err_ue, 1'b0, filter_err_addr};
    entry[3]    = {ms_err_ue, 1'b1, ms_err_addr};
    entry_valid = {ms_err_valid, filter_err_valid, queue_valid_reg};
    pick[0]     = 6'd0;
    pick[1]     = 6'd0;
    pick[2]     = 6'd0;
    pick_valid  = 3'd0;
    slot        = 0;
    for (index = 0; index < 4; index = index + 1) begin
      if (entry_valid[index] && slot < 3) begin
        pick[slot]       = entry[index];
        pick_valid[slot] = 1'b1;
        slot             = slot + 1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      err_valid       <= 1'b0;
      err_lost        <= 1'b0;
      queue_valid_reg <= 2'b00;
    end else begin
      err_valid       <= pick_valid[0];
      err_lost        <= (&entry_valid) | filter_drop_valid | ms_drop_valid;
      queue_valid_reg <= pick_valid[2:1];
    end
  end

  crs_err_count #(
      .SOURCES(4)
  ) u_err_count (
      .clk(clk),
      .rst_n(rst_n),
      .found_valid({ms_drop_valid, filter_drop_valid, ms_err_valid, filter_err_valid}),
      .found_ue({ms_drop_ue, filter_drop_ue, ms_err_ue, filter_err_ue}),
      .ce_count(err_ce_count),
      .ue_count(err_ue_count)
  );

  always @(posedge clk) begin
    err_ue             <= pick[0][5];
    err_mem            <= pick[0][4] ? `CRS_MEM_FE_MS : `CRS_MEM_FE_FILTER;
    err_addr           <= {12'd0, pick[0][3:0]};
    queue_entry_reg[0] <= pick[1];
    queue_entry_reg[1] <= pick[2];
  end

endmodule
