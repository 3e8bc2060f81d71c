`include "crs_defs.vh"

module crs_front_end_ms_square (
    input  [`CRS_SAMPLE_W+`CRS_MS_W*2+4-1:0] fields,
    output [`CRS_SAMPLE_W*2-2+`CRS_MS_W*2+4-1:0] next
);

  localparam SAMPLE_W = `CRS_SAMPLE_W;
  localparam MS_W = `CRS_MS_W;
  localparam SQUARE_W = 2 * SAMPLE_W - 1;

  wire signed [SAMPLE_W-1:0] z_out = fields[SAMPLE_W+MS_W+4+MS_W-1-:SAMPLE_W];

  // verilator lint_off UNUSEDSIGNAL
  wire [SQUARE_W-1:0] square = z_out * z_out;
  // verilator lint_on UNUSEDSIGNAL

  // bit 1 of a square is always zero, so it is not stored
  assign next = {square[SQUARE_W-1:2], square[0], fields[MS_W+4+MS_W-1:0]};

endmodule
