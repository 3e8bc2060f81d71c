module crs_dwt97_lift #(
    parameter signed [15:0] FACTOR = 16'sd0,
    parameter SHIFT = 14
) (
    input                clk,
    input  signed [25:0] left,
    input  signed [25:0] right,
    input  signed [25:0] base,
    output signed [26:0] sum_wide,
    output signed [42:0] result_wide,
    output signed [25:0] result
);

  localparam VAL_W = 26;
  localparam SUM_W = VAL_W + 1;
  localparam PROD_W = SUM_W + 16;
  localparam [PROD_W-1:0] HALF = {{PROD_W - 1{1'b0}}, 1'b1} << (SHIFT - 1);

  reg signed  [ SUM_W-1:0] sum_reg;
  reg signed  [ VAL_W-1:0] base1_reg;
  reg signed  [ VAL_W-1:0] base2_reg;
  reg signed  [ VAL_W-1:0] base3_reg;
  reg signed  [PROD_W-1:0] result_reg;

  wire signed [PROD_W-1:0] product;
  wire signed [PROD_W-1:0] rounded;

  // add
  always @(posedge clk) begin
    sum_reg   <= $signed({left[VAL_W-1], left}) + $signed({right[VAL_W-1], right});
    base1_reg <= base;
  end

  // multiply
  crs_dwt97_mult #(
      .IN_W  (SUM_W),
      .FACTOR(FACTOR)
  ) u_mult (
      .clk    (clk),
      .value  (sum_reg),
      .product(product)
  );

  always @(posedge clk) begin
    base2_reg <= base1_reg;
    base3_reg <= base2_reg;
  end

  // round and add at full width, so that the checker sees any bit the path drops
  assign rounded = (product + $signed(HALF)) >>> SHIFT;

  always @(posedge clk) begin
    result_reg <= $signed({{PROD_W - VAL_W{base3_reg[VAL_W-1]}}, base3_reg}) + rounded;
  end

  assign sum_wide = sum_reg;
  assign result_wide = result_reg;
  assign result = result_reg[VAL_W-1:0];

endmodule
