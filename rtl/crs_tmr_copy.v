module crs_tmr_copy #(
    parameter             WIDTH = 32,
    parameter [WIDTH-1:0] RESET = {WIDTH{1'b0}},
    parameter             ODD   = 0
) (
    input            clk,
    input            rst_n,
    input            load,
    input  [WIDTH:0] load_word,
    output [WIDTH:0] word
);

  localparam [WIDTH:0] RESET_WORD = {(^RESET) ^ (ODD != 0), RESET};

  (* keep *) reg [WIDTH:0] word_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      word_reg <= RESET_WORD;
    end else if (load) begin
      word_reg <= load_word;
    end
  end

  assign word = word_reg;

endmodule
