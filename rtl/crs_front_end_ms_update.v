`include "crs_defs.vh"

module crs_front_end_ms_update (
    // the two low bits of the shift are read with the difference
    // verilator lint_off UNUSEDSIGNAL
    input  [`CRS_MS_W+1+`CRS_MS_W*2+4-1:0] fields,
    // verilator lint_on UNUSEDSIGNAL
    output [             `CRS_MS_W*3-1:0] next
);

  localparam MS_W = `CRS_MS_W;
  localparam DIFF_W = MS_W + 2;
  localparam HELD_DIFF_W = DIFF_W - 1;

  wire [HELD_DIFF_W-1:0] diff_held = fields[HELD_DIFF_W+MS_W+4+MS_W-1-:HELD_DIFF_W];
  wire [MS_W-1:0] ms = fields[MS_W+4+MS_W-1-:MS_W];
  wire [1:0] ms_shift_high = fields[MS_W+2+:2];
  wire [MS_W-1:0] ms_min = fields[MS_W-1:0];

  // verilator lint_off UNUSEDSIGNAL
  // the updated mean square lies between the old value and the new square, so 32 bits hold the sum
  wire signed [DIFF_W-1:0] diff_step = $signed({diff_held[HELD_DIFF_W-1], diff_held}) >>>
      {ms_shift_high, 2'b00};
  // verilator lint_on UNUSEDSIGNAL

  assign next = {ms + diff_step[MS_W-1:0], ms, ms_min};

endmodule
