module crs_copy_reg #(
    parameter WIDTH = 32
) (
    input              clk,
    input  [WIDTH-1:0] load_word,
    output [WIDTH-1:0] word
);

  reg [WIDTH-1:0] word_reg;

  always @(posedge clk) begin
    word_reg <= load_word;
  end

  assign word = word_reg;

endmodule
