module crs_secded_formal #(
    parameter FLIP_LIMIT = 2
) (
    input [55:0] data,
    input [ 5:0] flip_a,
    input [ 5:0] flip_b,
    input [ 5:0] flip_c,
    input [ 2:0] flip_en
);

  localparam DATA_W = 56;
  localparam CODE_W = 64;

  wire [CODE_W-1:0] code;
  wire [CODE_W-1:0] error;
  wire [DATA_W-1:0] decoded;
  wire              ce;
  wire              ue;
  wire [       7:0] syndrome;
  wire [       1:0] flips;

  crs_secded_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .data(data),
      .code(code)
  );

  // up to three distinct flipped bits anywhere in the stored word
  assign error = ({{(CODE_W - 1) {1'b0}}, flip_en[0]} << flip_a) |
      ({{(CODE_W - 1) {1'b0}}, flip_en[1]} << flip_b) |
      ({{(CODE_W - 1) {1'b0}}, flip_en[2]} << flip_c);
  assign flips = 2'($countones(flip_en));

  crs_secded_dec #(
      .DATA_W(DATA_W)
  ) u_dec (
      .code(code ^ error),
      .data(decoded),
      .ce(ce),
      .ue(ue),
      .syndrome(syndrome)
  );

  always @(*) begin
    assume (!(flip_en[0] && flip_en[1]) || flip_a != flip_b);
    assume (!(flip_en[0] && flip_en[2]) || flip_a != flip_c);
    assume (!(flip_en[1] && flip_en[2]) || flip_b != flip_c);
    assume (flips <= FLIP_LIMIT);
  end

  always @(*) begin
    if (flips == 2'd0) assert (decoded == data && !ce && !ue);
    if (flips == 2'd1) assert (decoded == data && ce && !ue);
    if (flips == 2'd2) assert (ue && !ce);
    assert (ue || decoded == data);
  end

endmodule
