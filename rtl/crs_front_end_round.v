`include "crs_defs.vh"

module crs_front_end_round (
    input  [               19:0] product,
    output [`CRS_SAMPLE_W-1:0] gained
);

  localparam SAMPLE_W = `CRS_SAMPLE_W;
  localparam PRODUCT_W = 16 + 12 + 1;
  localparam HELD_PRODUCT_W = PRODUCT_W - 9;

  localparam signed [SAMPLE_W-1:0] RAIL_LOW = {1'b1, {(SAMPLE_W - 1) {1'b0}}};
  localparam signed [SAMPLE_W-1:0] RAIL_HIGH = {1'b0, {(SAMPLE_W - 1) {1'b1}}};

  wire [HELD_PRODUCT_W-1:0] held = product;

  // verilator lint_off UNUSEDSIGNAL
  // the ten bits below the rounding point are dropped
  wire signed [PRODUCT_W:0] rounded = {held[HELD_PRODUCT_W-1], held, 9'd0} + 512;
  // verilator lint_on UNUSEDSIGNAL
  wire signed [PRODUCT_W-10:0] scaled = rounded[PRODUCT_W:10];

  assign gained = (scaled > $signed(
      {{(PRODUCT_W - 9 - SAMPLE_W) {1'b0}}, RAIL_HIGH}
  )) ? RAIL_HIGH : (scaled < $signed(
      {{(PRODUCT_W - 9 - SAMPLE_W) {1'b1}}, RAIL_LOW}
  )) ? RAIL_LOW : scaled[SAMPLE_W-1:0];

endmodule
