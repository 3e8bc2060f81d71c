`include "crs_defs.vh"

module crs_front_end_lane (
    input                           clk,
    input  [                   3:0] in_channel,
    input  [     `CRS_SAMPLE_W-1:0] in_data,
    input  [    `CRS_FE_SET_W-1:0] word_settings,
    input  [    `CRS_FE_SET_W-1:0] word_settings_alt,
    input                           rst_n,
    input  [                   7:0] take_main_next,
    input  [                   8:0] take_alt_next,
    input                           r2_valid,
    input                           r3_valid,
    input                           r3_restart,
    input                           r4_restart,
    input                           restart,
    input  [`CRS_SAMPLE_W+48-1:0] filter_rsp_data,
    input  [     `CRS_CHANNELS-1:0] pair_pending_next,
    input  [     `CRS_CHANNELS-1:0] pair_use_alt_next,
    input  [           `CRS_MS_W:0] ms_rsp_data,
    input                           ms_wr_valid,
    input  [                   3:0] ms_wr_addr,
    input  [         `CRS_MS_W-1:0] ms_wr_data,
    input  [     `CRS_CHANNELS-1:0] freeze_mask,
    output [                   3:0] lane_filter_addr,
    output [`CRS_SAMPLE_W+48-1:0] lane_filter_data,
    output [                   3:0] lane_ms_addr,
    output [           `CRS_MS_W:0] lane_ms_data,
    output [           `CRS_MS_W:0] lane_ms_data_alt,
    output [                   3:0] out_channel,
    output [     `CRS_SAMPLE_W-1:0] out_sample,
    output [     `CRS_SAMPLE_W-1:0] out_sample_alt,
    output                          out_clip,
    output [         `CRS_MS_W-1:0] out_ms
);

  localparam SAMPLE_W = `CRS_SAMPLE_W;
  localparam MS_W = `CRS_MS_W;
  localparam SET_W = `CRS_FE_SET_W;
  localparam ACC_W = 24;
  localparam Y_W = ACC_W - 8;
  localparam GAIN_W = 12;
  localparam PRODUCT_W = Y_W + GAIN_W + 1;
  localparam PAIR_W = SAMPLE_W + 2 * ACC_W;

  localparam signed [SAMPLE_W-1:0] RAIL_LOW = {1'b1, {(SAMPLE_W - 1) {1'b0}}};
  localparam signed [SAMPLE_W-1:0] RAIL_HIGH = {1'b0, {(SAMPLE_W - 1) {1'b1}}};

  // Every word carries a main and an alternative version of the fields that depend on the
  // front-end settings. They differ only while a pending apply is undecided, and the take
  // strobes make both equal to the chosen one wherever they are read in that cycle.
  localparam G12_W = ACC_W + SET_W;
  localparam G3_W = ACC_W + MS_W + SET_W - 4;
  // the product bits below the rounding point change no output, so they are not held
  localparam HELD_PRODUCT_W = PRODUCT_W - 9;
  localparam G4_W = HELD_PRODUCT_W + MS_W + 4 + MS_W;
  localparam GOUT_W = SAMPLE_W + MS_W + 4 + MS_W;
  localparam S1_W = 4 + SAMPLE_W + 1 + SAMPLE_W + 1 + MS_W + 2 * G12_W;
  localparam S3_W = 4 + SAMPLE_W + 2 * G3_W;
  localparam S4_W = 4 + SAMPLE_W + 2 * G4_W;
  localparam OUT_W = 4 + 1 + 2 * GOUT_W;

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

  // stage 1 and 2 fields
  // The lane holds its own copy of the decisions of the words of stages 1 to 9 (the last stage
  // only takes an alternative), loaded from their next value, so that the vote stays off the
  // conditioning and the sample port.
  wire [7:0] take_main;
  wire [8:0] take_alt;

  crs_copy_reg #(
      .WIDTH(17)
  ) u_take (
      .clk(clk),
      .load_word({take_main_next, take_alt_next} & {17{rst_n}}),
      .word({take_main, take_alt})
  );

  wire [3:0] r1_channel;
  wire [SAMPLE_W-1:0] r1_data;
  wire r1_filter_hit;
  wire [SAMPLE_W-1:0] r1_filter_x;
  wire r1_ms_hit;
  wire [MS_W-1:0] r1_ms;
  wire [G12_W-1:0] r1_main_held;
  wire [G12_W-1:0] r1_alt_held;
  wire [3:0] r2_channel;
  wire [SAMPLE_W-1:0] r2_data;
  // the hit flag of stage 2 is only read through the source picks, formed from its next value
  // verilator lint_off UNUSEDSIGNAL
  wire r2_filter_hit;
  // verilator lint_on UNUSEDSIGNAL
  wire [SAMPLE_W-1:0] r2_filter_x;
  wire r2_ms_hit;
  wire [MS_W-1:0] r2_ms;
  wire [G12_W-1:0] r2_main_held;
  wire [G12_W-1:0] r2_alt_held;

  assign {r1_channel, r1_data, r1_filter_hit, r1_filter_x, r1_ms_hit, r1_ms, r1_main_held,
          r1_alt_held} = s1_word;
  assign {r2_channel, r2_data, r2_filter_hit, r2_filter_x, r2_ms_hit, r2_ms, r2_main_held,
          r2_alt_held} = s2_word;

  wire [G12_W-1:0] r1_main = take_alt[0] ? r1_alt_held : r1_main_held;
  wire [G12_W-1:0] r1_alt = take_main[0] ? r1_main_held : r1_alt_held;

  // the lane's own write, so that a flip in one lane stays in that lane
  wire [3:0] r3_channel;
  wire [SAMPLE_W-1:0] r3_data;
  wire [G3_W-1:0] r3_main_held;
  wire [G3_W-1:0] r3_alt_held;

  assign {r3_channel, r3_data, r3_main_held, r3_alt_held} = s3_word;

  wire [ACC_W-1:0] r3_acc = take_alt[2] ? r3_alt_held[G3_W-1-:ACC_W] :
                                          r3_main_held[G3_W-1-:ACC_W];
  wire [ACC_W-1:0] r3_acc_alt = take_main[2] ? r3_main_held[G3_W-1-:ACC_W] :
                                            r3_alt_held[G3_W-1-:ACC_W];

  wire filter_wr_valid = r3_valid;
  wire [3:0] filter_wr_addr = r3_channel;
  wire [PAIR_W-1:0] filter_wr_data = {r3_acc_alt, r3_acc, r3_data};

  // a write that lands after the read was taken is picked up on the way
  wire s1_filter_snoop = filter_wr_valid && filter_wr_addr == in_channel;
  wire s1_ms_snoop = ms_wr_valid && ms_wr_addr == in_channel;
  wire r1_filter_snoop = filter_wr_valid && filter_wr_addr == r1_channel;
  wire r1_ms_snoop = ms_wr_valid && ms_wr_addr == r1_channel;

  assign s1_next = {
    in_channel,
    in_data,
    s1_filter_snoop,
    r3_data,
    s1_ms_snoop,
    ms_wr_data,
    r3_acc,
    word_settings,
    r3_acc_alt,
    word_settings_alt
  };
  assign s2_next = {
    r1_channel,
    r1_data,
    r1_filter_hit | r1_filter_snoop,
    r1_filter_snoop ? r3_data : r1_filter_x,
    r1_ms_hit | r1_ms_snoop,
    r1_ms_snoop ? ms_wr_data : r1_ms,
    r1_filter_snoop ? r3_acc : r1_main[G12_W-1-:ACC_W],
    r1_main[SET_W-1:0],
    r1_filter_snoop ? r3_acc_alt : r1_alt[G12_W-1-:ACC_W],
    r1_alt[SET_W-1:0]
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
  // The source of the previous state (a stage 3 write of the same channel, the held hit, the
  // array's response) is decided a stage early and held one-hot, in one copy for the main version
  // and the sample and one for the alternative, so that the select is short and lightly loaded
  // where it meets the high-pass loop. The copies are loaded from the reset stage flags in every
  // cycle, so they are clear of a stage 3 write in the cycle after a reset.
  wire pick_snoop_next = r2_valid && r2_channel == r1_channel;
  wire pick_hit_next = r1_filter_hit | r1_filter_snoop;
  wire [2:0] pick_next = {
    pick_snoop_next, !pick_snoop_next && pick_hit_next, !pick_snoop_next && !pick_hit_next
  };
  wire pick_snoop;
  wire pick_hit;
  wire pick_rsp;
  wire pick_snoop_alt;
  wire pick_hit_alt;
  wire pick_rsp_alt;

  crs_copy_reg #(
      .WIDTH(3)
  ) u_snoop (
      .clk(clk),
      .load_word(pick_next),
      .word({pick_snoop, pick_hit, pick_rsp})
  );

  crs_copy_reg #(
      .WIDTH(3)
  ) u_snoop_alt (
      .clk(clk),
      .load_word(pick_next),
      .word({pick_snoop_alt, pick_hit_alt, pick_rsp_alt})
  );

  // The marks of the state read for stage 2, from their next value at the stage 1 channel. The
  // lane's own copy keeps their vote off the filter path.
  wire rsp_pending;
  wire rsp_use_alt;

  crs_copy_reg #(
      .WIDTH(2)
  ) u_marks (
      .clk(clk),
      .load_word({pair_pending_next[r1_channel], pair_use_alt_next[r1_channel]}),
      .word({rsp_pending, rsp_use_alt})
  );

  // a stored pair still waiting for its apply keeps both halves, a decided one gives its own
  wire [ACC_W-1:0] rsp_acc = filter_rsp_data[SAMPLE_W+:ACC_W];
  wire [ACC_W-1:0] rsp_acc_alt = filter_rsp_data[SAMPLE_W+ACC_W+:ACC_W];
  wire [ACC_W-1:0] rsp_main = (rsp_use_alt && !rsp_pending) ? rsp_acc_alt : rsp_acc;
  wire [ACC_W-1:0] rsp_alt = (rsp_use_alt || rsp_pending) ? rsp_acc_alt : rsp_acc;

  wire [3:0] hp_shift = r2_main_held[SET_W-1-:4];
  wire [3:0] hp_shift_alt = r2_alt_held[SET_W-1-:4];
  wire [SET_W-5:0] r2_rest = r2_main_held[SET_W-5:0];
  wire [SET_W-5:0] r2_rest_alt = r2_alt_held[SET_W-5:0];
  wire [MS_W-1:0] r2_ms_min = r2_rest[GAIN_W+:MS_W];
  wire [MS_W-1:0] r2_ms_min_alt = r2_rest_alt[GAIN_W+:MS_W];

  wire r2_ms_snoop = ms_wr_valid && ms_wr_addr == r2_channel;
  wire ms_known = r2_ms_snoop || r2_ms_hit || ms_rsp_data[MS_W];
  wire [MS_W-1:0] ms_known_value = r2_ms_snoop ? ms_wr_data :
                                   r2_ms_hit ? r2_ms : ms_rsp_data[MS_W-1:0];
  wire [MS_W-1:0] ms_state = (ms_known && !restart) ? ms_known_value : r2_ms_min;
  wire [MS_W-1:0] ms_state_alt = (ms_known && !restart) ? ms_known_value : r2_ms_min_alt;

  // previous state by source
  wire [SAMPLE_W-1:0] x_prev = ({SAMPLE_W{pick_snoop}} & r3_data) |
                               ({SAMPLE_W{pick_hit}} & r2_filter_x) |
                               ({SAMPLE_W{pick_rsp}} & filter_rsp_data[SAMPLE_W-1:0]);
  wire [ACC_W-1:0] acc_prev = ({ACC_W{pick_snoop}} & r3_main_held[G3_W-1-:ACC_W]) |
                              ({ACC_W{pick_hit}} & r2_main_held[G12_W-1-:ACC_W]) |
                              ({ACC_W{pick_rsp}} & rsp_main);
  wire [ACC_W-1:0] acc_prev_alt = ({ACC_W{pick_snoop_alt}} & r3_alt_held[G3_W-1-:ACC_W]) |
                                  ({ACC_W{pick_hit_alt}} & r2_alt_held[G12_W-1-:ACC_W]) |
                                  ({ACC_W{pick_rsp_alt}} & rsp_alt);

  wire [ACC_W-1:0] acc_next;
  wire [ACC_W-1:0] acc_next_alt;

  crs_front_end_high_pass u_high_pass (
      .x_now(r2_data),
      .x_prev(x_prev),
      .acc(acc_prev),
      .hp_shift(hp_shift),
      .restart(restart),
      .acc_next(acc_next)
  );

  crs_front_end_high_pass u_high_pass_alt (
      .x_now(r2_data),
      .x_prev(x_prev),
      .acc(acc_prev_alt),
      .hp_shift(hp_shift_alt),
      .restart(restart),
      .acc_next(acc_next_alt)
  );

  wire [G3_W-1:0] g3_next = {acc_next, ms_state, r2_rest};
  wire [G3_W-1:0] g3_next_alt = {acc_next_alt, ms_state_alt, r2_rest_alt};

  assign s3_next = {
    r2_channel,
    r2_data,
    take_alt[1] ? g3_next_alt : g3_next,
    take_main[1] ? g3_next : g3_next_alt
  };

  crs_copy_reg #(
      .WIDTH(S3_W)
  ) u_s3 (
      .clk(clk),
      .load_word(s3_next),
      .word(s3_word)
  );

  // stage 4, gain
  wire [MS_W-1:0] r3_ms = r3_main_held[G3_W-ACC_W-1-:MS_W];
  wire [MS_W-1:0] r3_ms_alt = r3_alt_held[G3_W-ACC_W-1-:MS_W];
  wire [MS_W+4-1:0] r3_ms_settings = r3_main_held[MS_W+GAIN_W+4-1:GAIN_W];
  wire [MS_W+4-1:0] r3_ms_settings_alt = r3_alt_held[MS_W+GAIN_W+4-1:GAIN_W];
  wire [GAIN_W-1:0] r3_gain = r3_main_held[GAIN_W-1:0];
  wire [GAIN_W-1:0] r3_gain_alt = r3_alt_held[GAIN_W-1:0];

  wire signed [Y_W-1:0] y = r3_main_held[G3_W-1-:Y_W];
  wire signed [Y_W-1:0] y_alt = r3_alt_held[G3_W-1-:Y_W];
  // verilator lint_off UNUSEDSIGNAL
  wire signed [PRODUCT_W-1:0] product = y * $signed({1'b0, r3_gain});
  wire signed [PRODUCT_W-1:0] product_alt = y_alt * $signed({1'b0, r3_gain_alt});
  // verilator lint_on UNUSEDSIGNAL
  wire r3_ms_snoop = ms_wr_valid && ms_wr_addr == r3_channel && !r3_restart;

  wire [3:0] r4_channel;
  wire [SAMPLE_W-1:0] r4_data;
  wire [G4_W-1:0] r4_main_held;
  wire [G4_W-1:0] r4_alt_held;

  wire [G4_W-1:0] g4_next = {
    product[PRODUCT_W-1:9], r3_ms_snoop ? ms_wr_data : r3_ms, r3_ms_settings
  };
  wire [G4_W-1:0] g4_next_alt = {
    product_alt[PRODUCT_W-1:9], r3_ms_snoop ? ms_wr_data : r3_ms_alt, r3_ms_settings_alt
  };

  assign {r4_channel, r4_data, r4_main_held, r4_alt_held} = s4_word;
  assign s4_next = {
    r3_channel,
    r3_data,
    take_alt[2] ? g4_next_alt : g4_next,
    take_main[2] ? g4_next : g4_next_alt
  };

  crs_copy_reg #(
      .WIDTH(S4_W)
  ) u_s4 (
      .clk(clk),
      .load_word(s4_next),
      .word(s4_word)
  );

  // stage 5, rounding, saturation and rails
  wire at_rail = (r4_data == RAIL_LOW) || (r4_data == RAIL_HIGH);
  wire r4_ms_snoop = ms_wr_valid && ms_wr_addr == r4_channel && !r4_restart;
  wire [SAMPLE_W-1:0] gained;
  wire [SAMPLE_W-1:0] gained_alt;

  crs_front_end_round u_round (
      .product(r4_main_held[G4_W-1-:HELD_PRODUCT_W]),
      .gained (gained)
  );

  crs_front_end_round u_round_alt (
      .product(r4_alt_held[G4_W-1-:HELD_PRODUCT_W]),
      .gained (gained_alt)
  );

  wire [MS_W+4+MS_W-1:0] r4_ms_fields = r4_main_held[MS_W+4+MS_W-1:0];
  wire [MS_W+4+MS_W-1:0] r4_ms_fields_alt = r4_alt_held[MS_W+4+MS_W-1:0];

  wire [GOUT_W-1:0] gout_next = {
    at_rail ? r4_data : gained,
    r4_ms_snoop ? ms_wr_data : r4_ms_fields[MS_W+4+MS_W-1-:MS_W],
    r4_ms_fields[MS_W+4-1:0]
  };
  wire [GOUT_W-1:0] gout_next_alt = {
    at_rail ? r4_data : gained_alt,
    r4_ms_snoop ? ms_wr_data : r4_ms_fields_alt[MS_W+4+MS_W-1-:MS_W],
    r4_ms_fields_alt[MS_W+4-1:0]
  };

  wire [GOUT_W-1:0] out_main_held;
  wire [GOUT_W-1:0] out_alt_held;

  assign {out_channel, out_clip, out_main_held, out_alt_held} = out_word;
  assign out_next = {
    r4_channel,
    at_rail,
    take_alt[3] ? gout_next_alt : gout_next,
    take_main[3] ? gout_next : gout_next_alt
  };

  crs_copy_reg #(
      .WIDTH(OUT_W)
  ) u_out (
      .clk(clk),
      .load_word(out_next),
      .word(out_word)
  );

  wire [SAMPLE_W+MS_W-1:0] out_main = take_alt[4] ? out_alt_held[GOUT_W-1-:SAMPLE_W+MS_W] :
                                                  out_main_held[GOUT_W-1-:SAMPLE_W+MS_W];

  assign out_sample = out_main[SAMPLE_W+MS_W-1-:SAMPLE_W];
  assign out_sample_alt = take_main[4] ? out_main_held[GOUT_W-1-:SAMPLE_W] :
                                      out_alt_held[GOUT_W-1-:SAMPLE_W];
  assign out_ms = out_main[MS_W-1:0];

  assign lane_filter_addr = filter_wr_addr;
  assign lane_filter_data = filter_wr_data;

  // mean square, after the trigger has seen every earlier word
  crs_front_end_mean_square u_mean_square (
      .clk(clk),
      .s_channel(out_channel),
      .s_fields(out_main_held),
      .s_fields_alt(out_alt_held),
      .take_main(take_main[7:4]),
      .take_alt(take_alt[8:4]),
      .freeze_mask(freeze_mask),
      .wr_addr(lane_ms_addr),
      .wr_data(lane_ms_data),
      .wr_data_alt(lane_ms_data_alt)
  );

endmodule
