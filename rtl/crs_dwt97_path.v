module crs_dwt97_path (
    input                 clk,
    input  signed [ 25:0] x_even,
    input  signed [ 25:0] x_odd,
    input  signed [ 25:0] x_right,
    input  signed [ 25:0] a_prev,
    input  signed [ 25:0] b_prev,
    input  signed [ 25:0] d_prev,
    input                 a_edge,
    input                 b_edge,
    input                 d_edge,
    output signed [ 25:0] a_next,
    output signed [ 25:0] b_next,
    output signed [ 25:0] d_next,
    output signed [ 15:0] detail_coef,
    output signed [ 22:0] detail_fine,
    output signed [ 25:0] low,
    output signed [ 15:0] approx_coef,
    output signed [ 22:0] approx_fine,
    output        [107:0] sum_wide,
    output        [171:0] lift_wide,
    output        [ 41:0] detail_product,
    output        [ 41:0] low_product
);

  localparam VAL_W = 26;
  localparam SUM_W = VAL_W + 1;
  localparam WIDE_W = SUM_W + 16;
  localparam PROD_W = VAL_W + 16;

  // lifting constants, each with its own binary point
  localparam signed [15:0] ALPHA = -16'sd25987;
  localparam signed [15:0] BETA = -16'sd27777;
  localparam signed [15:0] GAMMA = 16'sd28931;
  localparam signed [15:0] DELTA = 16'sd29066;
  localparam signed [15:0] SCALE_K = 16'sd20155;
  localparam signed [15:0] SCALE_INV_K = 16'sd26637;
  localparam ALPHA_SHIFT = 14;
  localparam BETA_SHIFT = 19;
  localparam GAMMA_SHIFT = 15;
  localparam DELTA_SHIFT = 16;

  // outputs are rounded at the input LSB, fine values keep 7 (details) and 8 (A5) fraction bits
  localparam FINE_W = 23;
  localparam COEF_SHIFT_K = 9 + 14;
  localparam FINE_SHIFT_K = 2 + 14;
  localparam LOW_SHIFT = 15;
  localparam COEF_SHIFT_INV_K = 9 + 15;
  localparam FINE_SHIFT_INV_K = 1 + 15;

  wire signed [ VAL_W-1:0] a_value;
  wire signed [ VAL_W-1:0] b_value;
  wire signed [ VAL_W-1:0] d_value;
  wire signed [ VAL_W-1:0] s_value;
  wire signed [ SUM_W-1:0] sum1;
  wire signed [ SUM_W-1:0] sum2;
  wire signed [ SUM_W-1:0] sum3;
  wire signed [ SUM_W-1:0] sum4;
  wire signed [WIDE_W-1:0] wide1;
  wire signed [WIDE_W-1:0] wide2;
  wire signed [WIDE_W-1:0] wide3;
  wire signed [WIDE_W-1:0] wide4;

  wire signed [ VAL_W-1:0] even_at6;
  wire signed [ VAL_W-1:0] a_prev_at6;
  wire signed [ VAL_W-1:0] b_prev_at6;
  wire signed [ VAL_W-1:0] d_prev_at6;
  wire                     a_edge_at6;
  wire                     b_edge_at6;
  wire                     d_edge_at6;
  wire signed [ VAL_W-1:0] a_prev_at10;
  wire signed [ VAL_W-1:0] b_prev_at10;
  wire signed [ VAL_W-1:0] d_prev_at10;
  wire                     b_edge_at10;
  wire                     d_edge_at10;
  wire signed [ VAL_W-1:0] b_prev_at14;
  wire signed [ VAL_W-1:0] d_prev_at14;
  wire                     d_edge_at14;
  wire signed [ VAL_W-1:0] a_at14;
  wire signed [ VAL_W-1:0] b_at14;
  wire signed [ VAL_W-1:0] d_at18;

  wire signed [ VAL_W-1:0] left2;
  wire signed [ VAL_W-1:0] right3;
  wire signed [ VAL_W-1:0] left4;

  wire signed [PROD_W-1:0] k_product;
  wire signed [PROD_W-1:0] inv_k_product;
  // verilator lint_off UNUSEDSIGNAL
  // the bits outside each output are dropped, the bound checker watches them on the products
  wire signed [PROD_W-1:0] detail_coef_wide;
  wire signed [PROD_W-1:0] detail_fine_wide;
  wire signed [PROD_W-1:0] low_wide;
  wire signed [PROD_W-1:0] approx_coef_wide;
  wire signed [PROD_W-1:0] approx_fine_wide;
  // verilator lint_on UNUSEDSIGNAL

  reg signed  [      15:0] detail_coef_reg;
  reg signed  [FINE_W-1:0] detail_fine_reg;
  reg signed  [ VAL_W-1:0] low_reg;
  reg signed  [      15:0] approx_coef_reg;
  reg signed  [FINE_W-1:0] approx_fine_reg;

  // a = x_odd + P(x_even + x_right, alpha)
  crs_dwt97_lift #(
      .FACTOR(ALPHA),
      .SHIFT (ALPHA_SHIFT)
  ) u_lift_a (
      .clk(clk),
      .left(x_even),
      .right(x_right),
      .base(x_odd),
      .sum_wide(sum1),
      .result_wide(wide1),
      .result(a_value)
  );

  crs_dwt97_delay #(
      .WIDTH (4 * VAL_W + 3),
      .STAGES(4)
  ) u_delay_to6 (
      .clk(clk),
      .value({x_even, a_prev, b_prev, d_prev, a_edge, b_edge, d_edge}),
      .delayed({even_at6, a_prev_at6, b_prev_at6, d_prev_at6, a_edge_at6, b_edge_at6, d_edge_at6})
  );

  // b = x_even + P(a_left + a, beta), a_left mirrors a at the first pair
  assign left2 = a_edge_at6 ? a_value : a_prev_at6;

  crs_dwt97_lift #(
      .FACTOR(BETA),
      .SHIFT (BETA_SHIFT)
  ) u_lift_b (
      .clk(clk),
      .left(left2),
      .right(a_value),
      .base(even_at6),
      .sum_wide(sum2),
      .result_wide(wide2),
      .result(b_value)
  );

  crs_dwt97_delay #(
      .WIDTH (3 * VAL_W + 2),
      .STAGES(4)
  ) u_delay_to10 (
      .clk(clk),
      .value({a_prev_at6, b_prev_at6, d_prev_at6, b_edge_at6, d_edge_at6}),
      .delayed({a_prev_at10, b_prev_at10, d_prev_at10, b_edge_at10, d_edge_at10})
  );

  // d = a_prev + P(b_prev + b_right, gamma), b_right mirrors b_prev after the last pair
  assign right3 = b_edge_at10 ? b_prev_at10 : b_value;

  crs_dwt97_lift #(
      .FACTOR(GAMMA),
      .SHIFT (GAMMA_SHIFT)
  ) u_lift_d (
      .clk(clk),
      .left(b_prev_at10),
      .right(right3),
      .base(a_prev_at10),
      .sum_wide(sum3),
      .result_wide(wide3),
      .result(d_value)
  );

  crs_dwt97_delay #(
      .WIDTH (2 * VAL_W + 1),
      .STAGES(4)
  ) u_delay_to14 (
      .clk(clk),
      .value({b_prev_at10, d_prev_at10, d_edge_at10}),
      .delayed({b_prev_at14, d_prev_at14, d_edge_at14})
  );

  // new context values, all valid 12 cycles after the operands
  crs_dwt97_delay #(
      .WIDTH (VAL_W),
      .STAGES(8)
  ) u_delay_a (
      .clk(clk),
      .value(a_value),
      .delayed(a_at14)
  );

  crs_dwt97_delay #(
      .WIDTH (VAL_W),
      .STAGES(4)
  ) u_delay_b (
      .clk(clk),
      .value(b_value),
      .delayed(b_at14)
  );

  // s = b_prev + P(d_left + d, delta), d_left mirrors d at the first output pair
  assign left4 = d_edge_at14 ? d_value : d_prev_at14;

  crs_dwt97_lift #(
      .FACTOR(DELTA),
      .SHIFT (DELTA_SHIFT)
  ) u_lift_s (
      .clk(clk),
      .left(left4),
      .right(d_value),
      .base(b_prev_at14),
      .sum_wide(sum4),
      .result_wide(wide4),
      .result(s_value)
  );

  crs_dwt97_delay #(
      .WIDTH (VAL_W),
      .STAGES(4)
  ) u_delay_d (
      .clk(clk),
      .value(d_value),
      .delayed(d_at18)
  );

  // output scaling, K on the detail and 1/K on the low
  crs_dwt97_mult #(
      .IN_W  (VAL_W),
      .FACTOR(SCALE_K)
  ) u_scale_k (
      .clk    (clk),
      .value  (d_at18),
      .product(k_product)
  );

  crs_dwt97_mult #(
      .IN_W  (VAL_W),
      .FACTOR(SCALE_INV_K)
  ) u_scale_inv_k (
      .clk    (clk),
      .value  (s_value),
      .product(inv_k_product)
  );

  assign detail_coef_wide = (k_product + (42'sd1 <<< (COEF_SHIFT_K - 1))) >>> COEF_SHIFT_K;
  assign detail_fine_wide = (k_product + (42'sd1 <<< (FINE_SHIFT_K - 1))) >>> FINE_SHIFT_K;
  assign low_wide = (inv_k_product + (42'sd1 <<< (LOW_SHIFT - 1))) >>> LOW_SHIFT;
  assign approx_coef_wide = (inv_k_product + (42'sd1 <<< (COEF_SHIFT_INV_K - 1))) >>>
      COEF_SHIFT_INV_K;
  assign approx_fine_wide = (inv_k_product + (42'sd1 <<< (FINE_SHIFT_INV_K - 1))) >>>
      FINE_SHIFT_INV_K;

  always @(posedge clk) begin
    detail_coef_reg <= detail_coef_wide[15:0];
    detail_fine_reg <= detail_fine_wide[FINE_W-1:0];
    low_reg <= low_wide[VAL_W-1:0];
    approx_coef_reg <= approx_coef_wide[15:0];
    approx_fine_reg <= approx_fine_wide[FINE_W-1:0];
  end

  assign a_next = a_at14;
  assign b_next = b_at14;
  assign d_next = d_value;
  assign detail_coef = detail_coef_reg;
  assign detail_fine = detail_fine_reg;
  assign low = low_reg;
  assign approx_coef = approx_coef_reg;
  assign approx_fine = approx_fine_reg;

  assign sum_wide = {sum4, sum3, sum2, sum1};
  assign lift_wide = {wide4, wide3, wide2, wide1};
  assign detail_product = k_product;
  assign low_product = inv_k_product;

endmodule
