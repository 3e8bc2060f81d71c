`include "crs_defs.vh"

module crs_front_end_mean_square (
    input                      clk,
    input  [              3:0] s_channel,
    input  [`CRS_SAMPLE_W-1:0] s_sample,
    input  [    `CRS_MS_W-1:0] s_ms,
    input  [              3:0] s_ms_shift,
    input  [    `CRS_MS_W-1:0] s_ms_min,
    input  [`CRS_CHANNELS-1:0] freeze_mask,
    output [              3:0] wr_addr,
    output [      `CRS_MS_W:0] wr_data
);

  localparam SAMPLE_W = `CRS_SAMPLE_W;
  localparam MS_W = `CRS_MS_W;
  localparam SQUARE_W = 2 * SAMPLE_W - 1;
  localparam DIFF_W = MS_W + 2;
  // bit 1 of a square is always zero, so it is not stored
  localparam HELD_SQUARE_W = SQUARE_W - 1;
  localparam M1_W = 4 + HELD_SQUARE_W + MS_W + 4 + MS_W;
  // the difference fits 33 bits, so its sign bit is held once
  localparam HELD_DIFF_W = DIFF_W - 1;
  localparam M2_W = 4 + HELD_DIFF_W + MS_W + 4 + MS_W;
  localparam M3_W = 4 + MS_W + MS_W + MS_W;
  localparam M4_W = 4 + MS_W + MS_W;

  wire signed [SAMPLE_W-1:0] z_out = s_sample;

  wire [M1_W-1:0] m1_word;
  wire [M2_W-1:0] m2_word;
  wire [M3_W-1:0] m3_word;
  wire [M4_W-1:0] m4_word;
  wire [3:0] m1_channel;
  wire [HELD_SQUARE_W-1:0] m1_square_held;
  wire [MS_W-1:0] m1_ms;
  wire [3:0] m1_ms_shift;
  wire [MS_W-1:0] m1_ms_min;
  wire [3:0] m2_channel;
  wire [HELD_DIFF_W-1:0] m2_diff_held;
  wire [MS_W-1:0] m2_ms;
  wire [3:0] m2_ms_shift;
  wire [MS_W-1:0] m2_ms_min;
  wire [3:0] m3_channel;
  wire [MS_W-1:0] m3_update;
  wire [MS_W-1:0] m3_ms;
  wire [MS_W-1:0] m3_ms_min;
  wire [3:0] m4_channel;
  wire [MS_W-1:0] m4_update;
  wire [MS_W-1:0] m4_ms;

  assign {m1_channel, m1_square_held, m1_ms, m1_ms_shift, m1_ms_min} = m1_word;
  assign {m2_channel, m2_diff_held, m2_ms, m2_ms_shift, m2_ms_min} = m2_word;
  assign {m3_channel, m3_update, m3_ms, m3_ms_min} = m3_word;
  assign {m4_channel, m4_update, m4_ms} = m4_word;

  // verilator lint_off UNUSEDSIGNAL
  wire [SQUARE_W-1:0] square = z_out * z_out;
  // verilator lint_on UNUSEDSIGNAL
  wire [SQUARE_W-1:0] m1_square = {m1_square_held[HELD_SQUARE_W-1:1], 1'b0, m1_square_held[0]};
  // verilator lint_off UNUSEDSIGNAL
  wire signed [DIFF_W-1:0] diff = $signed({3'b000, m1_square, 4'd0}) - $signed({2'b00, m1_ms});
  // verilator lint_on UNUSEDSIGNAL
  // verilator lint_off UNUSEDSIGNAL
  // the updated mean square lies between the old value and the new square, so 32 bits hold the sum
  wire signed [DIFF_W-1:0] diff_step = $signed(
      {m2_diff_held[HELD_DIFF_W-1], m2_diff_held}
  ) >>> m2_ms_shift;
  // verilator lint_on UNUSEDSIGNAL
  wire [MS_W-1:0] update_sum = m2_ms + diff_step[MS_W-1:0];
  wire [MS_W-1:0] clamped = (m3_update < m3_ms_min) ? m3_ms_min : m3_update;

  crs_copy_reg #(
      .WIDTH(M1_W)
  ) u_m1 (
      .clk(clk),
      .load_word({s_channel, square[SQUARE_W-1:2], square[0], s_ms, s_ms_shift, s_ms_min}),
      .word(m1_word)
  );

  crs_copy_reg #(
      .WIDTH(M2_W)
  ) u_m2 (
      .clk(clk),
      .load_word({m1_channel, diff[HELD_DIFF_W-1:0], m1_ms, m1_ms_shift, m1_ms_min}),
      .word(m2_word)
  );

  crs_copy_reg #(
      .WIDTH(M3_W)
  ) u_m3 (
      .clk(clk),
      .load_word({m2_channel, update_sum, m2_ms, m2_ms_min}),
      .word(m3_word)
  );

  crs_copy_reg #(
      .WIDTH(M4_W)
  ) u_m4 (
      .clk(clk),
      .load_word({m3_channel, clamped, m3_ms}),
      .word(m4_word)
  );

  assign wr_addr = m4_channel;
  assign wr_data = {1'b1, freeze_mask[m4_channel] ? m4_ms : m4_update};

endmodule
