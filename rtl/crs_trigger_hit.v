`include "crs_defs.vh"

module crs_trigger_hit (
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
    input                            wd_fire,
    input      [    `CRS_TIME_W-1:0] time_frame,
    input      [`CRS_CHANNELS*8-1:0] cfg_thresh,
    input      [`CRS_CHANNELS*8-1:0] fill_thresh,
    input                            fill_valid,
    input                            fill_held,
    input      [                3:0] fill_channel,
    input      [      `CRS_MS_W-1:0] fill_ms,
    input      [     `CRS_SEQ_W-1:0] cap_first_seq,
    input      [               10:0] cfg_p,
    input      [               11:0] cfg_w,
    output                           hit_valid,
    output                           hit_fill,
    output     [                3:0] hit_channel,
    output                           hit_over,
    output reg [     `CRS_THR_W-1:0] hit_thr,
    output                           hit_frame_start,
    output                           hit_frame_error,
    output     [     `CRS_SEQ_W-1:0] hit_seq,
    output reg [    `CRS_TIME_W-1:0] hit_time,
    output                           hit_wd,
    output                           hit_ue,
    output     [     `CRS_SEQ_W-1:0] hit_first_ws,
    output     [               10:0] hit_first_p,
    output                           hit_first_clamped,
    output                           hit_first_capture,
    output                           hit_first_end,
    output                           hit_first_capture_next,
    output                           hit_first_end_next,
    output                           fix
);

  localparam SAMPLE_W = `CRS_SAMPLE_W;
  localparam SQUARE_W = 2 * SAMPLE_W - 1;
  localparam THR_W = `CRS_THR_W;
  localparam SEQ_W = `CRS_SEQ_W;
  localparam TIME_W = `CRS_TIME_W;
  localparam HALF_W = 16;
  localparam [`CRS_SEQ_W-1:0] TWO_FRAMES = 2;

  // injected fill words use the idle cycles of the stream only
  wire take_fill = fill_valid && !fe_valid;
  wire [3:0] channel = fe_valid ? fe_channel : fill_channel;
  // After an apply during a fill a word's product is formed from the fill's settings, so that it
  // completes its channel's snapshot as the fill would, and the word makes no hit.
  wire word_own = fe_valid && !fill_held;
  wire [`CRS_MS_W-1:0] ms = word_own ? fe_ms : fill_ms;
  wire [7:0] multiple = word_own ? cfg_thresh[fe_channel*8+:8] : fill_thresh[channel*8+:8];
  wire signed [SAMPLE_W-1:0] z = fe_sample;
  wire [SQUARE_W-1:0] square = z * z;
  wire [HALF_W-1:0] multiple_square = multiple * multiple;
  // a watchdog close reports the closed frame's channels too
  wire frame_error = (fe_valid && fe_frame_start || wd_fire) && (fe_end_mask != {`CRS_CHANNELS{1'b1}});

  // The valid and flag bits of every stage are voted, one bit to a word, because they sequence
  // the stream: a flip would add or lose a word, a frame start or a watchdog close.
  localparam FLAGS_W = 7;
  localparam STAGES = 4;

  wire [      FLAGS_W-1:0] stage_flags[0:STAGES];
  wire [STAGES*FLAGS_W-1:0] flags_fix;

  assign stage_flags[0] = {fe_valid && fill_held, fe_valid && fe_ue_valid, wd_fire, frame_error, fe_valid && fe_frame_start,
                           take_fill, fe_valid};

  genvar stage;
  genvar flag;
  generate
    for (stage = 0; stage < STAGES; stage = stage + 1) begin : g_stage
      for (flag = 0; flag < FLAGS_W; flag = flag + 1) begin : g_flag
        crs_tmr_word #(
            .WIDTH(1),
            .RESET(1'b0)
        ) u_word (
            .clk(clk),
            .rst_n(rst_n),
            .wr_en(1'b1),
            .wr_data(stage_flags[stage][flag]),
            .value(stage_flags[stage+1][flag]),
            .fix(flags_fix[stage*FLAGS_W+flag])
        );
      end
    end
  endgenerate

  assign fix = |flags_fix;

  wire hit_held;

  assign {hit_held, hit_ue, hit_wd, hit_frame_error, hit_frame_start, hit_fill, hit_valid} =
      stage_flags[STAGES];

  // The stages run in three lanes of kept copies, loaded every cycle and never written back, and
  // each lane computes its products and its window bits from its own registers. The lanes meet only
  // at a bitwise majority at the outputs, so a flip in one lane is outvoted and every later word is
  // exact. Time and the snapshot's product only reach the record and stay single.
  localparam S1_W = 4 + SQUARE_W - 1 + HALF_W - 1 + `CRS_MS_W + SEQ_W;
  localparam S2_W = 4 + SQUARE_W - 1 + 4 * (HALF_W + 8) + SEQ_W;
  localparam S3_W = 4 + SQUARE_W - 1 + THR_W + 3 * SEQ_W;
  localparam OUT_W = 4 + 1 + SEQ_W + SEQ_W + 11 + 5;

  // bit 1 of a square is always zero and is not stored
  // verilator lint_off UNUSEDSIGNAL
  wire [SQUARE_W-1:0] square_word = fe_valid ? square : {SQUARE_W{1'b0}};
  wire [HALF_W-1:0] multiple_word = multiple_square;
  // verilator lint_on UNUSEDSIGNAL
  wire [S1_W-1:0] s1_next = {channel, square_word[SQUARE_W-1:2], square_word[0], multiple_word[HALF_W-1:2],
                             multiple_word[0], ms, fe_seq};
  wire [OUT_W-1:0] lane_out[0:2];
  wire [THR_W-1:0] lane_thr[0:2];

  genvar lane;
  generate
    for (lane = 0; lane < 3; lane = lane + 1) begin : g_lane
      wire [S1_W-1:0] s1_word;
      wire [S2_W-1:0] s2_word;
      wire [S3_W-1:0] s3_word;
      wire [OUT_W-1:0] out_word;

      // stage 1, squares
      crs_copy_reg #(
          .WIDTH(S1_W)
      ) u_s1 (
          .clk(clk),
          .load_word(s1_next),
          .word(s1_word)
      );

      wire [3:0] s1_channel;
      wire [SQUARE_W-3:0] s1_square_high;
      wire s1_square_low;
      wire [HALF_W-3:0] s1_multiple_high;
      wire s1_multiple_low;
      wire [`CRS_MS_W-1:0] s1_ms;
      wire [SEQ_W-1:0] s1_seq;

      assign {s1_channel, s1_square_high, s1_square_low, s1_multiple_high, s1_multiple_low, s1_ms, s1_seq} =
          s1_word;

      wire [HALF_W-1:0] s1_multiple = {s1_multiple_high, 1'b0, s1_multiple_low};

      // stage 2, byte partial products of the threshold
      wire [HALF_W+7:0] part0 = s1_multiple * s1_ms[7:0];
      wire [HALF_W+7:0] part1 = s1_multiple * s1_ms[15:8];
      wire [HALF_W+7:0] part2 = s1_multiple * s1_ms[23:16];
      wire [HALF_W+7:0] part3 = s1_multiple * s1_ms[31:24];

      crs_copy_reg #(
          .WIDTH(S2_W)
      ) u_s2 (
          .clk(clk),
          .load_word({s1_channel, s1_square_high, s1_square_low, part3, part2, part1, part0, s1_seq}),
          .word(s2_word)
      );

      wire [3:0] s2_channel;
      wire [SQUARE_W-2:0] s2_square;
      wire [HALF_W+7:0] s2_part0;
      wire [HALF_W+7:0] s2_part1;
      wire [HALF_W+7:0] s2_part2;
      wire [HALF_W+7:0] s2_part3;
      wire [SEQ_W-1:0] s2_seq;

      assign {s2_channel, s2_square, s2_part3, s2_part2, s2_part1, s2_part0, s2_seq} = s2_word;

      // stage 3, threshold product
      wire [THR_W-1:0] thr = {s2_part3, 24'd0} + {8'd0, s2_part2, 16'd0} + {16'd0, s2_part1, 8'd0} +
          {24'd0, s2_part0};

      // the first frame's age is taken a stage early, because the first captured frame comes from the
      // capture and the window fields leave no time for the subtraction
      wire [SEQ_W-1:0] age = s2_seq - cap_first_seq;

      crs_copy_reg #(
          .WIDTH(S3_W)
      ) u_s3 (
          .clk(clk),
          .load_word({s2_channel, s2_square, thr, s2_seq, age, cap_first_seq}),
          .word(s3_word)
      );

      wire [3:0] s3_channel;
      wire [SQUARE_W-2:0] s3_square;
      wire [THR_W-1:0] s3_thr;
      wire [SEQ_W-1:0] s3_seq;
      wire [SEQ_W-1:0] first_age;
      wire [SEQ_W-1:0] first_seq;

      assign {s3_channel, s3_square, s3_thr, s3_seq, first_age, first_seq} = s3_word;

      // stage 4, compare
      wire [THR_W-1:0] energy = {{(THR_W - SQUARE_W - 12) {1'b0}}, s3_square[SQUARE_W-2:1], 1'b0, s3_square[0],
                                 12'd0};

      // window of a trigger whose first hit would be this word, formed a cycle ahead of the decision
      wire [SEQ_W-1:0] window_p = {{(SEQ_W - 11) {1'b0}}, cfg_p};
      wire [SEQ_W-1:0] window_w = {{(SEQ_W - 12) {1'b0}}, cfg_w};
      wire first_clamped = $signed(first_age) < $signed(window_p);
      wire [SEQ_W-1:0] first_ws = first_clamped ? first_seq : s3_seq - window_p;
      wire [10:0] first_p = !first_clamped ? cfg_p : first_age[SEQ_W-1] ? 11'd0 : first_age[10:0];
      wire first_capture = first_clamped ? (first_age < window_w) : (window_p < window_w);
      wire first_end = first_clamped ? ((first_age + 1'b1) >= window_w) : ((window_p + 1'b1) >= window_w);
      wire first_capture_next = first_clamped ? ((first_age + 1'b1) < window_w) :
          ((window_p + 1'b1) < window_w);
      wire first_end_next = first_clamped ? ((first_age + TWO_FRAMES) >= window_w) :
          ((window_p + TWO_FRAMES) >= window_w);
      wire over = rst_n && stage_flags[3][0] && (energy > s3_thr);

      crs_copy_reg #(
          .WIDTH(OUT_W)
      ) u_out (
          .clk(clk),
          .load_word({s3_channel, over, s3_seq, first_ws, first_p, first_clamped, first_capture, first_end,
                      first_capture_next, first_end_next}),
          .word(out_word)
      );

      assign lane_out[lane] = out_word;
      assign lane_thr[lane] = s3_thr;
    end
  endgenerate

  // lanes' vote
  wire [OUT_W-1:0] out_voted = (lane_out[0] & lane_out[1]) | (lane_out[0] & lane_out[2]) |
      (lane_out[1] & lane_out[2]);
  wire [THR_W-1:0] thr_voted = (lane_thr[0] & lane_thr[1]) | (lane_thr[0] & lane_thr[2]) |
      (lane_thr[1] & lane_thr[2]);

  wire hit_over_voted;

  assign {hit_channel, hit_over_voted, hit_seq, hit_first_ws, hit_first_p, hit_first_clamped, hit_first_capture,
          hit_first_end, hit_first_capture_next, hit_first_end_next} = out_voted;

  // a word thresholded with the fill's settings is no hit
  assign hit_over = hit_over_voted && !hit_held;

  // time and threshold for the record
  reg [TIME_W-1:0] s1_time_reg;
  reg [TIME_W-1:0] s2_time_reg;
  reg [TIME_W-1:0] s3_time_reg;

  always @(posedge clk) begin
    s1_time_reg <= time_frame;
    s2_time_reg <= s1_time_reg;
    s3_time_reg <= s2_time_reg;
    hit_time    <= s3_time_reg;
    hit_thr     <= thr_voted;
  end

endmodule
