module crs_tmr_word_sva #(
    parameter             WIDTH = 32,
    parameter [WIDTH-1:0] RESET = {WIDTH{1'b0}}
) (
    input             clk,
    input             rst_n,
    input             wr_en,
    input [WIDTH-1:0] wr_data,
    input [WIDTH-1:0] value
);

  int checks = 0;
  int errors = 0;

  reg [WIDTH-1:0] written_reg;
  reg             started_reg = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      written_reg <= RESET;
      started_reg <= 1'b1;
    end else if (wr_en) begin
      written_reg <= wr_data;
    end
  end

  // up to two flipped bits between writes never reach the voted value
  a_value :
  assert property (@(posedge clk) disable iff (!rst_n) started_reg |-> value == written_reg) checks++;
  else begin
    errors++;
    $error("tmr word %m: value %h, last written %h", value, written_reg);
  end

endmodule

bind crs_tmr_word crs_tmr_word_sva #(
    .WIDTH(WIDTH),
    .RESET(RESET)
) u_sva (
    .clk(clk),
    .rst_n(rst_n),
    .wr_en(wr_en),
    .wr_data(wr_data),
    .value(value)
);
