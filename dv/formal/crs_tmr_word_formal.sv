module crs_tmr_word_formal #(
    parameter FLIP_LIMIT = 2,
    parameter WIDTH      = 4
) (
    input             clk,
    input             rst_n,
    input             wr_en,
    input [WIDTH-1:0] wr_data,
    input       [2:0] upset
);

  localparam [WIDTH-1:0] RESET = WIDTH'(4'b1010);

  wire [WIDTH-1:0] value;
  wire             fix;
  wire             upset_0 = upset[0];
  wire             upset_1 = upset[1];
  wire             upset_2 = upset[2];

  crs_tmr_word #(
      .WIDTH(WIDTH),
      .RESET(RESET)
  ) u_word (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(wr_en),
      .wr_data(wr_data),
      .value(value),
      .fix(fix)
  );

  // the copies load a free value in a cycle with their upset bit set
  localparam COPY_W = WIDTH + 1;

  wire [3*COPY_W-1:0] copy_word;
  assign copy_word = {
    u_word.g_copy[2].u_copy.word_reg, u_word.g_copy[1].u_copy.word_reg, u_word.g_copy[0].u_copy.word_reg
  };

  reg                 first_reg = 1'b1;
  reg                 started_reg = 1'b0;
  reg                 write_reg = 1'b0;
  reg  [3*COPY_W-1:0] expected_reg;
  reg  [         4:0] flips_reg = 5'd0;
  reg  [   WIDTH-1:0] written_reg;

  wire [3*COPY_W-1:0] diff;
  wire [         4:0] flips_now;
  wire [         4:0] flips_total;

  // the word each copy would hold without an upset
  always @(posedge clk) begin
    expected_reg <= u_word.load ? {3{u_word.load_word}} : copy_word;
  end

  assign diff = copy_word ^ expected_reg;

  // flips since the last write, a flip in the write cycle lands on the new word
  assign flips_now = 5'($countones(diff));
  assign flips_total = write_reg ? flips_now : flips_reg + flips_now;

  always @(posedge clk) begin
    first_reg   <= 1'b0;
    write_reg   <= wr_en || !rst_n;
    flips_reg   <= rst_n ? flips_total : 5'd0;
    started_reg <= started_reg || !rst_n;
    if (!rst_n) written_reg <= RESET;
    else if (wr_en) written_reg <= wr_data;
  end

  // environment
  always @(*) begin
    if (first_reg) assume (!rst_n);
    if (!rst_n) assume (upset == 3'b000);
    if (started_reg) assume (flips_total <= FLIP_LIMIT);
  end

  // the vote gives the last written value
  always @(*) begin
    if (started_reg) assert (value == written_reg);
  end

  // reach two flips with a refresh in between
  always @(*) begin
    cover (started_reg && rst_n && flips_total == 2 && u_word.mismatch && !write_reg);
  end

endmodule
