module crs_tmr_counter #(
    parameter WIDTH = 32,
    parameter INC_W = 8
) (
    input              clk,
    input              rst_n,
    input              clear,
    input  [INC_W-1:0] inc,
    output [WIDTH-1:0] value,
    output             fix,
    output             fix_held
);

  localparam LOW_W = INC_W + 2;

  wire [        WIDTH:0] copy_word        [0:2];
  wire [            2:0] copy_good;
  wire [      WIDTH-1:0] majority;
  wire [        WIDTH:0] voted_word;
  wire                   mismatch;
  wire                   lone_copy;
  wire [        INC_W:0] inc_total;
  wire                   count_write;
  wire [        LOW_W:0] low_base;
  wire [        LOW_W:0] low_sum;
  wire [WIDTH-LOW_W-1:0] high;
  wire [WIDTH-LOW_W-1:0] high_next;
  wire                   high_parity;
  wire                   high_next_parity;
  wire [      WIDTH-1:0] count_next;
  wire                   count_parity;
  wire                   load;
  wire [        WIDTH:0] load_word;
  reg  [      WIDTH-1:0] voted;
  wire [        INC_W:0] pending;
  wire [        INC_W:0] pending_next;
  reg                    fix_reg;

  genvar i;

  // copies
  generate
    for (i = 0; i < 3; i = i + 1) begin : g_copy
      crs_tmr_copy #(
          .WIDTH(WIDTH),
          .RESET({WIDTH{1'b0}})
      ) u_copy (
          .clk(clk),
          .rst_n(rst_n),
          .load(load),
          .load_word(load_word),
          .word(copy_word[i])
      );

      assign copy_good[i] = ~^copy_word[i];
    end
  endgenerate

  // vote, as in crs_tmr_word
  assign majority = (copy_word[0][WIDTH-1:0] & copy_word[1][WIDTH-1:0]) |
      (copy_word[0][WIDTH-1:0] & copy_word[2][WIDTH-1:0]) |
      (copy_word[1][WIDTH-1:0] & copy_word[2][WIDTH-1:0]);

  always @(*) begin
    case (copy_good)
      3'b001:  voted = copy_word[0][WIDTH-1:0];
      3'b010:  voted = copy_word[1][WIDTH-1:0];
      3'b100:  voted = copy_word[2][WIDTH-1:0];
      default: voted = majority;
    endcase
  end

  assign voted_word = {^voted, voted};
  assign mismatch = (copy_word[0] != voted_word) | (copy_word[1] != voted_word) |
      (copy_word[2] != voted_word);

  // The increment adds to the bitwise majority, which leaves the parity checks off the carry
  // chain. The majority can differ from the vote only when a single copy passes its parity, and
  // then the increment waits a cycle for the refresh and is added with the next one.
  assign lone_copy = (copy_good == 3'b001) | (copy_good == 3'b010) | (copy_good == 3'b100);
  assign inc_total = {1'b0, inc} + pending;
  assign count_write = clear |
      (~lone_copy & ((inc != {INC_W{1'b0}}) | (pending != {(INC_W + 1) {1'b0}})));

  // Carry select, so that a late increment only passes the low bits and the parity of the high
  // bits is known before the carry. The held increment joins the low bits first, and the low
  // part is wide enough that the sum carries at most once.
  assign low_base = {1'b0, majority[LOW_W-1:0]} + {{(LOW_W - INC_W) {1'b0}}, pending};
  assign low_sum = low_base + {{(LOW_W - INC_W + 1) {1'b0}}, inc};
  assign high = majority[WIDTH-1:LOW_W];
  assign high_next = high + 1'b1;
  assign high_parity = ^high;
  assign high_next_parity = ^high_next;
  assign count_next = {low_sum[LOW_W] ? high_next : high, low_sum[LOW_W-1:0]};
  assign count_parity = ^low_sum[LOW_W-1:0] ^ (low_sum[LOW_W] ? high_next_parity : high_parity);

  // held increment
  assign pending_next = (clear | ~lone_copy) ? {(INC_W + 1) {1'b0}} : inc_total;

  crs_tmr_word #(
      .WIDTH(INC_W + 1),
      .RESET({(INC_W + 1) {1'b0}})
  ) u_pending (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data(pending_next),
      .value(pending),
      .fix(fix_held)
  );

  // clear first and then the increment of the same cycle, a waiting increment is cleared
  assign load = count_write | mismatch;
  assign load_word = clear ? {^inc, {(WIDTH - INC_W) {1'b0}}, inc} :
      count_write ? {count_parity, count_next} : voted_word;

  always @(posedge clk) begin
    if (!rst_n) begin
      fix_reg <= 1'b0;
    end else begin
      fix_reg <= mismatch;
    end
  end

  assign value = voted;
  assign fix   = fix_reg;

endmodule
