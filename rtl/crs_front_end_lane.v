`include "crs_defs.vh"

module crs_front_end_lane (
    input                         clk,
    input  [                 3:0] in_channel,
    input  [   `CRS_SAMPLE_W-1:0] in_data,
    input  [                 3:0] word_hp_shift,
    input  [                 3:0] word_ms_shift,
    input  [       `CRS_MS_W-1:0] word_ms_min,
    input  [                11:0] word_gain,
    input                         r2_valid,
    input                         r3_valid,
    input                         r3_restart,
    input                         r4_restart,
    input                         restart,
    input  [`CRS_SAMPLE_W+24-1:0] filter_rsp_data,
    input  [         `CRS_MS_W:0] ms_rsp_data,
    input                         ms_wr_valid,
    input  [                 3:0] ms_wr_addr,
    input  [       `CRS_MS_W-1:0] ms_wr_data,
    input  [   `CRS_CHANNELS-1:0] freeze_mask,
    output [                 3:0] lane_filter_addr,
    output [`CRS_SAMPLE_W+24-1:0] lane_filter_data,
    output [                 3:0] lane_ms_addr,
    output [         `CRS_MS_W:0] lane_ms_data,
    output [                 3:0] out_channel,
    output [   `CRS_SAMPLE_W-1:0] out_sample,
    output                        out_clip,
    output [       `CRS_MS_W-1:0] out_ms
);

  localparam SAMPLE_W = `CRS_SAMPLE_W;
  localparam MS_W = `CRS_MS_W;
  localparam ACC_W = 24;
  localparam Y_W = ACC_W - 8;
  localparam GAIN_W = 12;
  localparam PRODUCT_W = Y_W + GAIN_W + 1;
  localparam FILTER_W = SAMPLE_W + ACC_W;

  localparam signed [SAMPLE_W-1:0] RAIL_LOW = {1'b1, {(SAMPLE_W - 1) {1'b0}}};
  localparam signed [SAMPLE_W-1:0] RAIL_HIGH = {1'b0, {(SAMPLE_W - 1) {1'b1}}};
  localparam signed [ACC_W+1:0] ACC_MAX = {3'b000, {(ACC_W - 1) {1'b1}}};
  localparam signed [ACC_W+1:0] ACC_MIN = {3'b111, {(ACC_W - 1) {1'b0}}};

  localparam S1_W = 4 + SAMPLE_W + 1 + FILTER_W + 1 + MS_W + 4 + 4 + MS_W + GAIN_W;
  localparam S3_W = 4 + SAMPLE_W + ACC_W + MS_W + 4 + MS_W + GAIN_W;
  // the product bits below the rounding point change no output, so they are not held
  localparam HELD_PRODUCT_W = PRODUCT_W - 9;
  localparam S4_W = 4 + SAMPLE_W + HELD_PRODUCT_W + MS_W + 4 + MS_W;
  localparam OUT_W = 4 + SAMPLE_W + 1 + MS_W + 4 + MS_W;

  wire [S1_W-1:0] s1_word;
  wire [S1_W-1:0] s1_next;
  wire [S1_W-1:0] s2_word;
  wire [S1_W-1:0] s2_next;
  wire [S3_W-1:0] s3_word;
  wire [S3_W-1:0] s3_next;
  wire [S4_W-1:0] s4_word;
  wire [S4_W-1:0] s4_next;
  wire [OUT_W-1:0] out_word;
  wire [OUT_W-1:0] out_next;
  wire r2_filter_snoop;

  // stage 1 and 2 fields
  wire [3:0] r1_channel;
  wire [SAMPLE_W-1:0] r1_data;
  wire r1_filter_hit;
  wire [FILTER_W-1:0] r1_filter;
  wire r1_ms_hit;
  wire [MS_W-1:0] r1_ms;
  wire [3:0] r1_hp_shift;
  wire [3:0] r1_ms_shift;
  wire [MS_W-1:0] r1_ms_min;
  wire [GAIN_W-1:0] r1_gain;
  wire [3:0] r2_channel;
  wire [SAMPLE_W-1:0] r2_data;
  wire r2_filter_hit;
  wire [FILTER_W-1:0] r2_filter;
  wire r2_ms_hit;
  wire [MS_W-1:0] r2_ms;
  wire [3:0] r2_hp_shift;
  wire [3:0] r2_ms_shift;
  wire [MS_W-1:0] r2_ms_min;
  wire [GAIN_W-1:0] r2_gain;

  assign {r1_channel, r1_data, r1_filter_hit, r1_filter, r1_ms_hit, r1_ms, r1_hp_shift, r1_ms_shift,
          r1_ms_min, r1_gain} = s1_word;
  assign {r2_channel, r2_data, r2_filter_hit, r2_filter, r2_ms_hit, r2_ms, r2_hp_shift, r2_ms_shift,
          r2_ms_min, r2_gain} = s2_word;

  // the lane's own write, so that a flip in one lane stays in that lane
  wire [3:0] r3_channel;
  wire [SAMPLE_W-1:0] r3_data;
  wire [ACC_W-1:0] r3_acc;
  wire [MS_W-1:0] r3_ms;
  wire [3:0] r3_ms_shift;
  wire [MS_W-1:0] r3_ms_min;
  wire [GAIN_W-1:0] r3_gain;
  wire filter_wr_valid = r3_valid;
  wire [3:0] filter_wr_addr = r3_channel;
  wire [FILTER_W-1:0] filter_wr_data = {r3_acc, r3_data};

  assign {r3_channel, r3_data, r3_acc, r3_ms, r3_ms_shift, r3_ms_min, r3_gain} = s3_word;

  // a write that lands after the read was taken is picked up on the way
  wire s1_filter_snoop = filter_wr_valid && filter_wr_addr == in_channel;
  wire s1_ms_snoop = ms_wr_valid && ms_wr_addr == in_channel;
  wire r1_filter_snoop = filter_wr_valid && filter_wr_addr == r1_channel;
  wire r1_ms_snoop = ms_wr_valid && ms_wr_addr == r1_channel;

  assign s1_next = {
    in_channel,
    in_data,
    s1_filter_snoop,
    filter_wr_data,
    s1_ms_snoop,
    ms_wr_data,
    word_hp_shift,
    word_ms_shift,
    word_ms_min,
    word_gain
  };
  assign s2_next = {
    r1_channel,
    r1_data,
    r1_filter_hit | r1_filter_snoop,
    r1_filter_snoop ? filter_wr_data : r1_filter,
    r1_ms_hit | r1_ms_snoop,
    r1_ms_snoop ? ms_wr_data : r1_ms,
    r1_hp_shift,
    r1_ms_shift,
    r1_ms_min,
    r1_gain
  };

  crs_copy_reg #(
      .WIDTH(S1_W)
  ) u_s1 (
      .clk(clk),
      .load_word(s1_next),
      .word(s1_word)
  );

  crs_copy_reg #(
      .WIDTH(S1_W)
  ) u_s2 (
      .clk(clk),
      .load_word(s2_next),
      .word(s2_word)
  );

  // stage 3, high-pass
  // A stage 3 write of the same channel is found a cycle early, off the filter path. The flag is
  // loaded from the reset stage flags in every cycle, so it is clear in the cycle after a reset.
  crs_copy_reg #(
      .WIDTH(1)
  ) u_snoop (
      .clk(clk),
      .load_word(r2_valid && r2_channel == r1_channel),
      .word(r2_filter_snoop)
  );

  wire r2_ms_snoop = ms_wr_valid && ms_wr_addr == r2_channel;
  wire [FILTER_W-1:0] filter_state = r2_filter_snoop ? filter_wr_data :
                                     r2_filter_hit ? r2_filter : filter_rsp_data;
  wire [MS_W-1:0] ms_state = r2_ms_snoop ? ms_wr_data :
                             r2_ms_hit ? r2_ms :
                             ms_rsp_data[MS_W] ? ms_rsp_data[MS_W-1:0] : r2_ms_min;

  wire signed [SAMPLE_W-1:0] x_now = r2_data;
  // A restart gives a zero step from a zero accumulator, so its zero result is picked after the
  // sum and the state check is off the adder.
  wire signed [SAMPLE_W-1:0] x_prev = filter_state[SAMPLE_W-1:0];
  wire signed [ACC_W-1:0] acc = filter_state[FILTER_W-1:SAMPLE_W];
  wire signed [SAMPLE_W:0] x_step = {x_now[SAMPLE_W-1], x_now} - {x_prev[SAMPLE_W-1], x_prev};
  wire signed [ACC_W-1:0] acc_leak = acc >>> r2_hp_shift;
  wire signed [ACC_W+1:0] acc_sum = {{2{acc[ACC_W-1]}}, acc} - {{2{acc_leak[ACC_W-1]}}, acc_leak} +
                                    {{(ACC_W - SAMPLE_W - 7) {x_step[SAMPLE_W]}}, x_step, 8'd0};

  // saturation, the sum is out of range when its three top bits differ
  wire acc_high = !acc_sum[ACC_W+1] && (acc_sum[ACC_W:ACC_W-1] != 2'b00);
  wire acc_low = acc_sum[ACC_W+1] && (acc_sum[ACC_W:ACC_W-1] != 2'b11);
  wire signed [ACC_W-1:0] acc_next = restart ? {ACC_W{1'b0}} :
                                     acc_high ? ACC_MAX[ACC_W-1:0] :
                                     acc_low ? ACC_MIN[ACC_W-1:0] :
                                     acc_sum[ACC_W-1:0];

  assign s3_next = {
    r2_channel, r2_data, acc_next, restart ? r2_ms_min : ms_state, r2_ms_shift, r2_ms_min, r2_gain
  };

  crs_copy_reg #(
      .WIDTH(S3_W)
  ) u_s3 (
      .clk(clk),
      .load_word(s3_next),
      .word(s3_word)
  );

  // stage 4, gain
  wire signed [Y_W-1:0] y = r3_acc[ACC_W-1:8];
  // verilator lint_off UNUSEDSIGNAL
  wire signed [PRODUCT_W-1:0] product = y * $signed({1'b0, r3_gain});
  // verilator lint_on UNUSEDSIGNAL
  wire r3_ms_snoop = ms_wr_valid && ms_wr_addr == r3_channel && !r3_restart;

  wire [3:0] r4_channel;
  wire [SAMPLE_W-1:0] r4_data;
  wire [HELD_PRODUCT_W-1:0] r4_product;
  wire [MS_W-1:0] r4_ms;
  wire [3:0] r4_ms_shift;
  wire [MS_W-1:0] r4_ms_min;

  assign {r4_channel, r4_data, r4_product, r4_ms, r4_ms_shift, r4_ms_min} = s4_word;
  assign s4_next = {
    r3_channel,
    r3_data,
    product[PRODUCT_W-1:9],
    r3_ms_snoop ? ms_wr_data : r3_ms,
    r3_ms_shift,
    r3_ms_min
  };

  crs_copy_reg #(
      .WIDTH(S4_W)
  ) u_s4 (
      .clk(clk),
      .load_word(s4_next),
      .word(s4_word)
  );

  // stage 5, rounding, saturation and rails
  // verilator lint_off UNUSEDSIGNAL
  // the ten bits below the rounding point are dropped
  wire signed [PRODUCT_W:0] rounded = {r4_product[HELD_PRODUCT_W-1], r4_product, 9'd0} + 512;
  // verilator lint_on UNUSEDSIGNAL
  wire signed [PRODUCT_W-10:0] scaled = rounded[PRODUCT_W:10];
  wire signed [SAMPLE_W-1:0] gained = (scaled > $signed(
      {{(PRODUCT_W - 9 - SAMPLE_W) {1'b0}}, RAIL_HIGH}
  )) ? RAIL_HIGH : (scaled < $signed(
      {{(PRODUCT_W - 9 - SAMPLE_W) {1'b1}}, RAIL_LOW}
  )) ? RAIL_LOW : scaled[SAMPLE_W-1:0];
  wire at_rail = (r4_data == RAIL_LOW) || (r4_data == RAIL_HIGH);
  wire r4_ms_snoop = ms_wr_valid && ms_wr_addr == r4_channel && !r4_restart;

  wire [3:0] out_ms_shift;
  wire [MS_W-1:0] out_ms_min;

  assign {out_channel, out_sample, out_clip, out_ms, out_ms_shift, out_ms_min} = out_word;
  assign out_next = {
    r4_channel,
    at_rail ? r4_data : gained,
    at_rail,
    r4_ms_snoop ? ms_wr_data : r4_ms,
    r4_ms_shift,
    r4_ms_min
  };

  crs_copy_reg #(
      .WIDTH(OUT_W)
  ) u_out (
      .clk(clk),
      .load_word(out_next),
      .word(out_word)
  );

  assign lane_filter_addr = filter_wr_addr;
  assign lane_filter_data = filter_wr_data;

  // mean square, after the trigger has seen every earlier word
  crs_front_end_mean_square u_mean_square (
      .clk(clk),
      .s_channel(out_channel),
      .s_sample(out_sample),
      .s_ms(out_ms),
      .s_ms_shift(out_ms_shift),
      .s_ms_min(out_ms_min),
      .freeze_mask(freeze_mask),
      .wr_addr(lane_ms_addr),
      .wr_data(lane_ms_data)
  );

endmodule
