`include "crs_defs.vh"

module crs_front_end_ms_diff (
    input  [`CRS_SAMPLE_W*2-2+`CRS_MS_W*2+4-1:0] fields,
    output [          `CRS_MS_W+1+`CRS_MS_W*2+4-1:0] next
);

  localparam SAMPLE_W = `CRS_SAMPLE_W;
  localparam MS_W = `CRS_MS_W;
  localparam SQUARE_W = 2 * SAMPLE_W - 1;
  localparam HELD_SQUARE_W = SQUARE_W - 1;
  localparam DIFF_W = MS_W + 2;
  localparam HELD_DIFF_W = DIFF_W - 1;

  wire [HELD_SQUARE_W-1:0] square_held = fields[HELD_SQUARE_W+MS_W+4+MS_W-1-:HELD_SQUARE_W];
  wire [MS_W-1:0] ms = fields[MS_W+4+MS_W-1-:MS_W];
  wire [SQUARE_W-1:0] square = {square_held[HELD_SQUARE_W-1:1], 1'b0, square_held[0]};

  // verilator lint_off UNUSEDSIGNAL
  wire signed [DIFF_W-1:0] diff = $signed({3'b000, square, 4'd0}) - $signed({2'b00, ms});
  // verilator lint_on UNUSEDSIGNAL

  // The two low bits of the update's shift are taken here and the two high bits in the next
  // stage, which gives the same floor as one shift and keeps the update stage short.
  wire [1:0] ms_shift_low = fields[MS_W+:2];
  // verilator lint_off UNUSEDSIGNAL
  wire signed [DIFF_W-1:0] diff_part = diff >>> ms_shift_low;
  // verilator lint_on UNUSEDSIGNAL

  // the difference fits 33 bits, so its sign bit is held once
  assign next = {diff_part[HELD_DIFF_W-1:0], fields[MS_W+4+MS_W-1:0]};

endmodule
