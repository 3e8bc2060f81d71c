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
    input      [                3:0] fill_channel,
    input      [      `CRS_MS_W-1:0] fill_ms,
    input      [     `CRS_SEQ_W-1:0] cap_first_seq,
    input      [               10:0] cfg_p,
    input      [               11:0] cfg_w,
    output                           hit_valid,
    output                           hit_fill,
    output reg [                3:0] hit_channel,
    output reg                       hit_over,
    output reg [     `CRS_THR_W-1:0] hit_thr,
    output                           hit_frame_start,
    output                           hit_frame_error,
    output reg [     `CRS_SEQ_W-1:0] hit_seq,
    output reg [    `CRS_TIME_W-1:0] hit_time,
    output                           hit_wd,
    output                           hit_ue,
    output reg [     `CRS_SEQ_W-1:0] hit_first_ws,
    output reg [               10:0] hit_first_p,
    output reg                       hit_first_clamped,
    output reg                       hit_first_capture,
    output reg                       hit_first_end,
    (* keep *) output reg            hit_first_capture_next,
    output reg                       hit_first_end_next,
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
  wire [`CRS_MS_W-1:0] ms = fe_valid ? fe_ms : fill_ms;
  wire [7:0] multiple = fe_valid ? cfg_thresh[fe_channel*8+:8] : fill_thresh[fill_channel*8+:8];
  wire signed [SAMPLE_W-1:0] z = fe_sample;
  wire [SQUARE_W-1:0] square = z * z;
  wire [HALF_W-1:0] multiple_square = multiple * multiple;
  // a watchdog close reports the closed frame's channels too
  wire frame_error = (fe_valid && fe_frame_start || wd_fire) && (fe_end_mask != {`CRS_CHANNELS{1'b1}});

  // The valid and flag bits of every stage are voted, one bit to a word, because they sequence
  // the stream: a flip would add or lose a word, a frame start or a watchdog close.
  localparam FLAGS_W = 6;
  localparam STAGES = 4;

  wire [      FLAGS_W-1:0] stage_flags[0:STAGES];
  wire [STAGES*FLAGS_W-1:0] flags_fix;

  assign stage_flags[0] = {fe_valid && fe_ue_valid, wd_fire, frame_error, fe_valid && fe_frame_start,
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

  // stage 1, squares
  reg [3:0] s1_channel_reg;
  reg [SQUARE_W-1:0] s1_square_reg;
  reg [HALF_W-1:0] s1_multiple_reg;
  reg [`CRS_MS_W-1:0] s1_ms_reg;
  reg [SEQ_W-1:0] s1_seq_reg;
  reg [TIME_W-1:0] s1_time_reg;

  always @(posedge clk) begin
    s1_channel_reg  <= channel;
    s1_square_reg   <= fe_valid ? square : {SQUARE_W{1'b0}};
    s1_multiple_reg <= multiple_square;
    s1_ms_reg       <= ms;
    s1_seq_reg      <= fe_seq;
    s1_time_reg     <= time_frame;
  end

  // stage 2, byte partial products of the threshold
  reg [         3:0] s2_channel_reg;
  reg [SQUARE_W-1:0] s2_square_reg;
  reg [  HALF_W+7:0] s2_part0_reg;
  reg [  HALF_W+7:0] s2_part1_reg;
  reg [  HALF_W+7:0] s2_part2_reg;
  reg [  HALF_W+7:0] s2_part3_reg;
  reg [   SEQ_W-1:0] s2_seq_reg;
  reg [  TIME_W-1:0] s2_time_reg;

  always @(posedge clk) begin
    s2_channel_reg <= s1_channel_reg;
    s2_square_reg  <= s1_square_reg;
    s2_part0_reg   <= s1_multiple_reg * s1_ms_reg[7:0];
    s2_part1_reg   <= s1_multiple_reg * s1_ms_reg[15:8];
    s2_part2_reg   <= s1_multiple_reg * s1_ms_reg[23:16];
    s2_part3_reg   <= s1_multiple_reg * s1_ms_reg[31:24];
    s2_seq_reg     <= s1_seq_reg;
    s2_time_reg    <= s1_time_reg;
  end

  // stage 3, threshold product
  reg [         3:0] s3_channel_reg;
  reg [SQUARE_W-1:0] s3_square_reg;
  reg [   THR_W-1:0] s3_thr_reg;
  reg [   SEQ_W-1:0] s3_seq_reg;
  reg [  TIME_W-1:0] s3_time_reg;

  always @(posedge clk) begin
    s3_channel_reg <= s2_channel_reg;
    s3_square_reg  <= s2_square_reg;
    s3_thr_reg     <= {s2_part3_reg, 24'd0} + {8'd0, s2_part2_reg, 16'd0} + {16'd0, s2_part1_reg, 8'd0} +
        {24'd0, s2_part0_reg};
    s3_seq_reg     <= s2_seq_reg;
    s3_time_reg    <= s2_time_reg;
  end

  // stage 4, compare
  wire [THR_W-1:0] energy = {{(THR_W - SQUARE_W - 12) {1'b0}}, s3_square_reg, 12'd0};

  // window of a trigger whose first hit would be this word, formed a cycle ahead of the decision
  wire [SEQ_W-1:0] first_age = s3_seq_reg - cap_first_seq;
  wire [SEQ_W-1:0] window_p = {{(SEQ_W - 11) {1'b0}}, cfg_p};
  wire [SEQ_W-1:0] window_w = {{(SEQ_W - 12) {1'b0}}, cfg_w};
  wire first_clamped = $signed(first_age) < $signed(window_p);
  wire [SEQ_W-1:0] first_ws = first_clamped ? cap_first_seq : s3_seq_reg - window_p;
  wire [10:0] first_p = !first_clamped ? cfg_p : first_age[SEQ_W-1] ? 11'd0 : first_age[10:0];
  wire first_capture = first_clamped ? (first_age < window_w) : (window_p < window_w);
  wire first_end = first_clamped ? ((first_age + 1'b1) >= window_w) : ((window_p + 1'b1) >= window_w);
  wire first_capture_next = first_clamped ? ((first_age + 1'b1) < window_w) : ((window_p + 1'b1) < window_w);
  wire first_end_next = first_clamped ? ((first_age + TWO_FRAMES) >= window_w) : ((window_p + TWO_FRAMES) >= window_w);

  assign {hit_ue, hit_wd, hit_frame_error, hit_frame_start, hit_fill, hit_valid} = stage_flags[STAGES];

  always @(posedge clk) begin
    if (!rst_n) begin
      hit_over <= 1'b0;
    end else begin
      hit_over <= stage_flags[3][0] && (energy > s3_thr_reg);
    end
  end

  always @(posedge clk) begin
    hit_channel            <= s3_channel_reg;
    hit_thr                <= s3_thr_reg;
    hit_seq                <= s3_seq_reg;
    hit_time               <= s3_time_reg;
    hit_first_ws           <= first_ws;
    hit_first_p            <= first_p;
    hit_first_clamped      <= first_clamped;
    hit_first_capture      <= first_capture;
    hit_first_end          <= first_end;
    hit_first_capture_next <= first_capture_next;
    hit_first_end_next     <= first_end_next;
  end

endmodule
