`include "crs_defs.vh"

module crs_front_end_mean_square (
    input                                     clk,
    input  [                             3:0] s_channel,
    input  [`CRS_SAMPLE_W+`CRS_MS_W*2+4-1:0] s_fields,
    input  [`CRS_SAMPLE_W+`CRS_MS_W*2+4-1:0] s_fields_alt,
    input  [                             3:0] take_main,
    input  [                             4:0] take_alt,
    input  [               `CRS_CHANNELS-1:0] freeze_mask,
    output [                             3:0] wr_addr,
    output [                       `CRS_MS_W:0] wr_data,
    output [                       `CRS_MS_W:0] wr_data_alt
);

  localparam SAMPLE_W = `CRS_SAMPLE_W;
  localparam MS_W = `CRS_MS_W;
  localparam SQUARE_W = 2 * SAMPLE_W - 1;
  localparam DIFF_W = MS_W + 2;
  // bit 1 of a square is always zero, so it is not stored
  localparam HELD_SQUARE_W = SQUARE_W - 1;
  localparam G1_W = HELD_SQUARE_W + MS_W + 4 + MS_W;
  // the difference fits 33 bits, so its sign bit is held once
  localparam HELD_DIFF_W = DIFF_W - 1;
  localparam G2_W = HELD_DIFF_W + MS_W + 4 + MS_W;
  localparam G3_W = MS_W + MS_W + MS_W;
  localparam M1_W = 4 + 2 * G1_W;
  localparam M2_W = 4 + 2 * G2_W;
  localparam M3_W = 4 + 2 * G3_W;
  localparam G4_W = MS_W + MS_W;
  localparam M4_W = 4 + 2 * G4_W;

  wire [M1_W-1:0] m1_word;
  wire [M2_W-1:0] m2_word;
  wire [M3_W-1:0] m3_word;
  wire [M4_W-1:0] m4_word;
  wire [3:0] m1_channel;
  wire [G1_W-1:0] m1_main_held;
  wire [G1_W-1:0] m1_alt_held;
  wire [3:0] m2_channel;
  wire [G2_W-1:0] m2_main_held;
  wire [G2_W-1:0] m2_alt_held;
  wire [3:0] m3_channel;
  wire [G3_W-1:0] m3_main_held;
  wire [G3_W-1:0] m3_alt_held;
  wire [3:0] m4_channel;
  wire [G4_W-1:0] m4_main_held;
  wire [G4_W-1:0] m4_alt_held;

  assign {m1_channel, m1_main_held, m1_alt_held} = m1_word;
  assign {m2_channel, m2_main_held, m2_alt_held} = m2_word;
  assign {m3_channel, m3_main_held, m3_alt_held} = m3_word;
  assign {m4_channel, m4_main_held, m4_alt_held} = m4_word;

  wire [G4_W-1:0] m4_main = take_alt[4] ? m4_alt_held : m4_main_held;
  wire [MS_W-1:0] m4_update = m4_main[G4_W-1-:MS_W];
  wire [MS_W-1:0] m4_ms = m4_main[MS_W-1:0];

  // verilator lint_off UNUSEDSIGNAL
  // the old mean square rides along for a frozen channel
  function [MS_W-1:0] clamp;
    input [G3_W-1:0] fields;
    begin
      clamp = (fields[G3_W-1-:MS_W] < fields[MS_W-1:0]) ? fields[MS_W-1:0] : fields[G3_W-1-:MS_W];
    end
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // stage 1, square
  wire [G1_W-1:0] g1_next;
  wire [G1_W-1:0] g1_next_alt;

  crs_front_end_ms_square u_square (
      .fields(s_fields),
      .next(g1_next)
  );

  crs_front_end_ms_square u_square_alt (
      .fields(s_fields_alt),
      .next(g1_next_alt)
  );

  // stage 2, difference
  wire [G2_W-1:0] g2_next;
  wire [G2_W-1:0] g2_next_alt;

  crs_front_end_ms_diff u_diff (
      .fields(m1_main_held),
      .next(g2_next)
  );

  crs_front_end_ms_diff u_diff_alt (
      .fields(m1_alt_held),
      .next(g2_next_alt)
  );

  // stage 3, update
  wire [G3_W-1:0] g3_next;
  wire [G3_W-1:0] g3_next_alt;

  crs_front_end_ms_update u_update (
      .fields(m2_main_held),
      .next(g3_next)
  );

  crs_front_end_ms_update u_update_alt (
      .fields(m2_alt_held),
      .next(g3_next_alt)
  );

  // stage 4, clamp
  wire [MS_W-1:0] clamped = clamp(m3_main_held);
  wire [MS_W-1:0] clamped_alt = clamp(m3_alt_held);
  wire [G4_W-1:0] g4_next = {clamped, m3_main_held[MS_W+:MS_W]};
  wire [G4_W-1:0] g4_next_alt = {clamped_alt, m3_alt_held[MS_W+:MS_W]};

  crs_copy_reg #(
      .WIDTH(M1_W)
  ) u_m1 (
      .clk(clk),
      .load_word({
        s_channel, take_alt[0] ? g1_next_alt : g1_next, take_main[0] ? g1_next : g1_next_alt
      }),
      .word(m1_word)
  );

  crs_copy_reg #(
      .WIDTH(M2_W)
  ) u_m2 (
      .clk(clk),
      .load_word({
        m1_channel, take_alt[1] ? g2_next_alt : g2_next, take_main[1] ? g2_next : g2_next_alt
      }),
      .word(m2_word)
  );

  crs_copy_reg #(
      .WIDTH(M3_W)
  ) u_m3 (
      .clk(clk),
      .load_word({
        m2_channel, take_alt[2] ? g3_next_alt : g3_next, take_main[2] ? g3_next : g3_next_alt
      }),
      .word(m3_word)
  );

  crs_copy_reg #(
      .WIDTH(M4_W)
  ) u_m4 (
      .clk(clk),
      .load_word({
        m3_channel, take_alt[3] ? g4_next_alt : g4_next, take_main[3] ? g4_next : g4_next_alt
      }),
      .word(m4_word)
  );

  assign wr_addr = m4_channel;
  assign wr_data = {1'b1, freeze_mask[m4_channel] ? m4_ms : m4_update};
  // the word of the last stage can still be decided by an apply in its own cycle
  assign wr_data_alt = {
    1'b1, freeze_mask[m4_channel] ? m4_alt_held[MS_W-1:0] : m4_alt_held[G4_W-1-:MS_W]
  };

endmodule
