module crs_dwt97_mult #(
    parameter IN_W = 27,
    parameter signed [15:0] FACTOR = 16'sd0
) (
    input                       clk,
    input  signed [   IN_W-1:0] value,
    output signed [IN_W+16-1:0] product
);

  localparam LOW_W = IN_W / 2;
  localparam HIGH_W = IN_W - LOW_W;
  localparam PROD_W = IN_W + 16;

  reg signed  [ LOW_W+16:0] low_part_reg;
  reg signed  [HIGH_W+15:0] high_part_reg;
  reg signed  [ PROD_W-1:0] product_reg;

  wire signed [    LOW_W:0] low_value;
  wire signed [ HIGH_W-1:0] high_value;

  // two partial products in the first stage, their sum in the second
  assign low_value  = $signed({1'b0, value[LOW_W-1:0]});
  assign high_value = value[IN_W-1:LOW_W];

  always @(posedge clk) begin
    low_part_reg <= low_value * FACTOR;
    high_part_reg <= high_value * FACTOR;
    product_reg <= ($signed(
        {{LOW_W{high_part_reg[HIGH_W+15]}}, high_part_reg}
    ) <<< LOW_W) + $signed(
        {{PROD_W - LOW_W - 17{low_part_reg[LOW_W+16]}}, low_part_reg}
    );
  end

  assign product = product_reg;

endmodule
